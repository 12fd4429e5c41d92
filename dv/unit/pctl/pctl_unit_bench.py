"""Cycle bench for the bll_pctl harness: register port, snapshot table, update port and epochs."""

import re
from dataclasses import dataclass, field
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from model import pctl_model as pctl

ROOT = Path(__file__).resolve().parents[3]
DEFS = ROOT / "rtl" / "include" / "bll_defs.vh"
CLOCK_NS = 10
CHECK_CYCLES = 34


def read_define(name):
    pattern = re.compile(r"`define\s+%s\s+(\d+)" % name)
    for line in DEFS.read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            return int(match.group(1))
    raise RuntimeError("%s is not defined in %s" % (name, DEFS.name))


@dataclass
class Update:
    words: list = field(default_factory=list)
    grant_cycle: int = 0
    word_cycles: list = field(default_factory=list)
    go_cycle: int = None


class PctlBench:
    """Drives every input just after a falling edge and samples every output there.

    Cycle n ends at the rising edge that samples what was driven in it, so a
    registered output seen in cycle n was produced by the edge that ended
    cycle n - 1.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.slices = read_define("BLL_SRV_NUM_SLICES")
        self.partids = len(dut.inst_count) // 32
        self.errors = []

        # inputs
        self.counters = [[[0] * pctl.MONITOR_ENTRIES for _ in range(self.slices)] for _ in range(pctl.NUM_MONITORS)]
        self.requests = []
        self.boundary_cycles = []
        self.apply_cycles = []
        self.done_cycles = []

        # update port
        self.granted = False
        self.release_grant = False
        self.update = None
        self.updates = []
        self.commit_pending = False
        self.check_left = 0
        self.reject_next = False
        self.rejected_level = False
        self.pulses = {}

    async def start(self):
        dut = self.dut
        for name in ("rst_n", "pctl_reg_valid", "pctl_reg_write", "pctl_reg_addr", "pctl_reg_wdata",
                     "pctl_reg_strb", "epoch_boundary", "inst_count", "part_weight", "umon_bind_active",
                     "tbl_wr_valid", "tbl_wr_slice", "tbl_wr_monitor", "tbl_wr_entry", "tbl_wr_data",
                     "div_start", "div_dividend", "div_divisor", "upd_grant", "commit_pending",
                     "commit_rejected", "cfg_apply"):
            getattr(dut, name).value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await self.reset()

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        self.granted = False
        self.release_grant = False
        self.update = None
        self.commit_pending = False
        self.check_left = 0
        self.rejected_level = False
        for _ in range(cycles):
            await self.step()
        self.dut.rst_n.value = 1
        self.requests = []
        self.updates = []
        self.boundary_cycles = []
        self.apply_cycles = []
        self.done_cycles = []
        await self.step()

    def error(self, text):
        self.errors.append("cycle %d: %s" % (self.cycle, text))

    # Static inputs

    async def set_inputs(self, bindings, instructions, weights, counters):
        """Sideband inputs, and the harness's snapshot table one word a cycle."""
        dut = self.dut
        dut.inst_count.value = sum((instructions[p] & pctl.WORD_MAX) << (32 * p) for p in range(self.partids))
        dut.part_weight.value = sum((weights[p] & 0xFF) << (8 * p) for p in range(self.partids))
        dut.umon_bind_active.value = sum(((enable << 5) | (partid & 0x1F)) << (6 * m)
                                         for m, (enable, partid) in enumerate(bindings))
        self.counters = counters
        for monitor in range(pctl.NUM_MONITORS):
            for index in range(self.slices):
                for entry in range(pctl.MONITOR_ENTRIES):
                    dut.tbl_wr_valid.value = 1
                    dut.tbl_wr_slice.value = index
                    dut.tbl_wr_monitor.value = monitor
                    dut.tbl_wr_entry.value = entry
                    dut.tbl_wr_data.value = counters[monitor][index][entry] & pctl.WORD_MAX
                    self.pulses["tbl_wr_valid"] = True
                    await self.step()

    # One cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        for name in list(self.pulses):
            getattr(dut, name).value = 0
        self.pulses.clear()
        if not int(dut.rst_n.value):
            return

        self._read_out()
        self._update_port()
        if int(dut.pctl_done.value):
            self.done_cycles.append(self.cycle)

    def pulse(self, name, value=1):
        getattr(self.dut, name).value = value
        self.pulses[name] = True

    def _read_out(self):
        dut = self.dut
        if int(dut.umon_rd_valid.value):
            self.requests.append((self.cycle, int(dut.umon_rd_monitor.value), int(dut.umon_rd_entry.value)))

    def _update_port(self):
        dut = self.dut
        # the grant stays up through the GO cycle and falls in the next one
        if self.release_grant:
            self.release_grant = False
            dut.upd_grant.value = 0
        request = int(dut.upd_req.value)
        write = int(dut.upd_wr_valid.value)
        go = int(dut.upd_go.value)

        # words and GO of a granted update
        if (write or go) and not (self.granted and self.update is not None):
            self.error("update write or GO without a grant")
        if self.granted and self.update is not None:
            if write:
                self.update.words.append((int(dut.upd_wr_addr.value), int(dut.upd_wr_data.value)))
                self.update.word_cycles.append(self.cycle)
            if go:
                self.update.go_cycle = self.cycle
                self.rejected_level = False
                dut.commit_rejected.value = 0
                if request:
                    self.error("upd_req still high with upd_go")
                self.updates.append(self.update)
                self.update = None
                self.granted = False
                self.release_grant = True
                self.check_left = CHECK_CYCLES
                return

        # commit check, then apply at the next boundary
        if self.check_left:
            self.check_left -= 1
            if self.check_left == CHECK_CYCLES - 1:
                self.commit_pending = True
                dut.commit_pending.value = 1
            if self.check_left == 0 and self.reject_next:
                self.reject_next = False
                self.commit_pending = False
                self.rejected_level = True
                dut.commit_pending.value = 0
                dut.commit_rejected.value = 1

        # grant while no COMMIT is pending
        if request and not self.granted and not self.commit_pending and not self.check_left:
            self.granted = True
            self.update = Update(grant_cycle=self.cycle)
            dut.upd_grant.value = 1

    async def boundary(self):
        """Epoch boundary in this cycle, and the apply of a checked COMMIT in the next."""
        self.pulse("epoch_boundary")
        self.boundary_cycles.append(self.cycle)
        applying = self.commit_pending and self.check_left == 0
        await self.step()
        if applying:
            self.pulse("cfg_apply")
            self.commit_pending = False
            self.dut.commit_pending.value = 0
            if self.rejected_level:
                self.rejected_level = False
                self.dut.commit_rejected.value = 0
            self.apply_cycles.append(self.cycle)
        await self.step()

    async def steps(self, count):
        for _ in range(count):
            await self.step()

    # Register port

    async def access(self, address, write=False, data=0, strobe=0xF):
        dut = self.dut
        dut.pctl_reg_valid.value = 1
        dut.pctl_reg_write.value = int(write)
        dut.pctl_reg_addr.value = (address >> 2) & 0xFF
        dut.pctl_reg_wdata.value = data
        dut.pctl_reg_strb.value = strobe
        self.pulses["pctl_reg_valid"] = True
        await self.step()
        result = int(dut.pctl_reg_rdata.value), int(dut.pctl_reg_err.value)
        await self.step()
        return result

    async def write(self, address, data, strobe=0xF):
        _, error = await self.access(address, True, data, strobe)
        if error:
            self.error("write of 0x%05x got an error" % address)

    async def read(self, address):
        data, error = await self.access(address)
        if error:
            self.error("read of 0x%05x got an error" % address)
        return data
