"""Drivers, monitors and checks around bll_regs_harness."""

import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge
from cocotbext.apb import ApbBus, ApbMaster

from regs_model import ACT_WIDTHS, RegsModel, Variant, mask

CLOCK_NS = 10
NUM_CNT_INPUTS = 16
ERR_SOURCES = 3
LINE_W = 34
ERR_TYPE_W = 4
WAY_W = 4


def watchdog(cycles):
    """Keyword arguments of cocotb.test for a time-out of so many cycles."""
    return {"timeout_time": cycles * CLOCK_NS, "timeout_unit": "ns"}


class Checker:
    """Collects mismatches so that one test reports all of them."""

    def __init__(self, log, limit=25):
        self.log = log
        self.limit = limit
        self.failures = []

    def equal(self, what, seen, expected):
        if seen != expected:
            self.fail(what, expected, seen)
        return seen == expected

    def true(self, what, condition, expected="true", seen="false"):
        if not condition:
            self.fail(what, expected, seen)
        return condition

    def fail(self, what, expected, seen):
        if isinstance(expected, int) and not isinstance(expected, bool):
            expected = hex(expected)
        if isinstance(seen, int) and not isinstance(seen, bool):
            seen = hex(seen)
        self.failures.append((what, expected, seen))
        if len(self.failures) <= self.limit:
            self.log.error("MISMATCH %s: expected %s, seen %s", what, expected, seen)

    def finish(self):
        assert not self.failures, "%d mismatches, first: %s: expected %s, seen %s" % (
            len(self.failures), *self.failures[0])


class Transfer:
    def __init__(self, write, addr, wdata, strobe, start):
        self.write = write
        self.addr = addr
        self.wdata = wdata
        self.strobe = strobe
        self.start = start
        self.issued = start
        self.end = None
        self.rdata = None
        self.error = None


class RegsBench:
    """Clock, reset, APB master and the per-slice inputs of the harness."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = logging.getLogger("cocotb.regs")
        self.variant = Variant(
            int(dut.param_num_slices.value),
            int(dut.param_set_w.value),
            int(dut.param_data_w.value),
            int(dut.param_partid_w.value),
            int(dut.param_has_pctl.value),
        )
        self.model = RegsModel(self.variant)
        self.h = self.model.h
        self.check = Checker(self.log)
        self.random = random.Random(seed)
        self.cycle = 0
        self.all_init_done = False
        self._tick = Event()
        self._done = Event()
        self._current = None
        self._completed = deque()
        self.transfers = []

        self.ns = self.variant.num_slices
        self.np = self.variant.num_partids
        self.pw = self.variant.partid_w

        self.inputs = {
            name: 0
            for name in (
                "init_done", "slice_idle", "slice_partid_err", "occ_inc_valid", "occ_inc_partid", "occ_dec_valid",
                "occ_dec_partid", "ev_valid", "ev_partid", "src_err_valid", "src_err_type", "src_err_line",
                "src_err_partid", "src_err_way", "src_err_syndrome", "s_inst_valid", "s_inst_partid",
                "s_inst_count", "slice_mt_done", "slice_mt_reclaim", "upd_req", "upd_wr_valid", "upd_wr_addr",
                "upd_wr_data", "upd_go", "pctl_enable",
            )
        }
        self.pulses = set()

    async def start(self, init_done=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        self.drive_all()
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, timeout_max=20000)
        self.apb.log.setLevel(logging.WARNING)
        # PSLVERR is compared against the model here, not raised by the master
        self.apb.pslverr_present = False
        cocotb.start_soon(self._monitor())
        await self.reset(init_done)

    async def reset(self, init_done=True, cycles=4):
        self.dut.rst_n.value = 0
        self.all_init_done = False
        for _ in range(cycles):
            await self.next_cycle()
            self.check.equal("s_apb_pready during reset", int(self.dut.s_apb_pready.value), 0)
            self.check.equal("s_apb_pslverr during reset", int(self.dut.s_apb_pslverr.value), 0)
            self.check.equal("irq during reset", int(self.dut.irq.value), 0)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.reset_cycle = self.cycle
        self.set_init_done(mask(self.ns) if init_done else 0)
        await self.next_cycle()

    # Cycle bookkeeping. Every input is driven and every output sampled just
    # after a falling edge, so cycle n ends at the rising edge that samples
    # what was driven in it.
    async def _monitor(self):
        dut = self.dut
        psel_cycle = None
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            for name in self.pulses:
                self.inputs[name] = 0
                getattr(dut, name).value = 0
            self.pulses.clear()

            psel = int(dut.s_apb_psel.value)
            if psel and psel_cycle is None:
                psel_cycle = self.cycle
            if psel and int(dut.s_apb_penable.value) and int(dut.s_apb_pready.value):
                transfer = self._current
                if transfer is not None:
                    transfer.start = psel_cycle
                    transfer.end = self.cycle
                    transfer.rdata = dut.s_apb_prdata.value.to_unsigned()
                    transfer.error = int(dut.s_apb_pslverr.value)
                    self._completed.append(transfer)
                    self._done.set()
                psel_cycle = None
            if not psel:
                psel_cycle = None

            old, self._tick = self._tick, Event()
            old.set()

    async def next_cycle(self, count=1):
        for _ in range(count):
            await self._tick.wait()
        self.drive_all()

    def drive_all(self):
        for name, value in self.inputs.items():
            getattr(self.dut, name).value = value

    def pulse(self, name, value):
        """Drives an input for the current cycle only."""
        self.inputs[name] = value
        self.pulses.add(name)
        getattr(self.dut, name).value = value

    def set_level(self, name, value):
        self.inputs[name] = value
        getattr(self.dut, name).value = value
        if name in ("init_done", "slice_idle"):
            for slice_index in range(self.ns):
                done = self.inputs["init_done"] >> slice_index & 1
                idle = self.inputs["slice_idle"] >> slice_index & 1
                self.model.slice_status[slice_index] = (
                    (self.h.SLICE_STATUS_INIT_DONE if done else 0) | (self.h.SLICE_STATUS_IDLE if idle else 0)
                    | (self.model.slice_status[slice_index] & self.h.SLICE_STATUS_RECLAIM))
        if name == "slice_mt_reclaim":
            for slice_index in range(self.ns):
                bit = value >> slice_index & 1
                self.model.maint_reclaim[slice_index] = bit
                status = self.model.slice_status[slice_index] & ~self.h.SLICE_STATUS_RECLAIM
                self.model.slice_status[slice_index] = status | (self.h.SLICE_STATUS_RECLAIM if bit else 0)

    def set_init_done(self, bits):
        self.set_level("init_done", bits)
        self.all_init_done = bits == mask(self.ns)

    # APB
    async def access(self, write, addr, wdata=0, strobe=0xF, prot=None):
        transfer = Transfer(write, addr, wdata, strobe, self.cycle)
        bounded = self.all_init_done
        self._current = transfer
        self._done.clear()
        kwargs = {} if prot is None else {"prot": prot}
        if write:
            await self.apb.write(addr, wdata, strb=strobe, **kwargs)
        else:
            await self.apb.read(addr, **kwargs)
        while transfer.end is None:
            await self._done.wait()
        self._current = None
        latency = transfer.end - transfer.start + 1
        if bounded and self.all_init_done:
            self.check.true(
                "access at 0x%05x completes within 64 cycles of PSEL" % addr, latency <= 64, "<= 64", latency)
        self.transfers.append(transfer)
        return transfer

    async def read(self, addr, **kwargs):
        """Read data and PSLVERR, PSLVERR checked against the model."""
        transfer = await self.access(False, addr, **kwargs)
        self.check.equal("PSLVERR of read 0x%05x" % addr, transfer.error, int(self.model.read_error(addr)))
        return transfer.rdata

    async def read_check(self, addr, what=None):
        expected = self.model.read(addr)
        data = await self.read(addr)
        if expected is not None:
            self.check.equal(what or "read 0x%05x" % addr, data, expected)
        return data

    async def write(self, addr, data, strobe=0xF, check_error=True, **kwargs):
        """Write, with PSLVERR checked against the model, and the model updated."""
        expected = self.model.write_error(addr, data, strobe)
        transfer = await self.access(True, addr, data, strobe, **kwargs)
        if check_error and expected is not None:
            self.check.equal(
                "PSLVERR of write 0x%05x data 0x%08x strobe 0x%x" % (addr, data, strobe), transfer.error, int(expected))
        self.model.write(addr, data, strobe)
        return transfer

    # Per-slice vectors
    def field(self, name, slice_index, index, width, per_slice):
        value = getattr(self.dut, name).value.to_unsigned()
        return value >> (slice_index * per_slice + index * width) & mask(width)

    def act_snapshot(self):
        """Every stop's active configuration as one comparable tuple per stop."""
        stops = []
        values = {name: getattr(self.dut, name).value.to_unsigned() for name in ACT_WIDTHS}
        umon = self.dut.act_umon_bind.value.to_unsigned()
        for slice_index in range(self.ns):
            fields = {}
            for name, width in ACT_WIDTHS.items():
                chunk = values[name] >> (slice_index * self.np * width) & mask(self.np * width)
                fields[name] = tuple(chunk >> (p * width) & mask(width) for p in range(self.np))
            fields["act_umon_bind"] = umon >> (slice_index * 48) & mask(48)
            stops.append(fields)
        return stops

    def expected_act(self, active):
        fields = {name: [] for name in ACT_WIDTHS}
        for cfg in active:
            for name, value in self.model.act_fields(cfg).items():
                fields[name].append(value)
        return {name: tuple(values) for name, values in fields.items()}

    def check_act(self, what, stops, active):
        expected = self.expected_act(active)
        for slice_index, fields in enumerate(stops):
            for name in ACT_WIDTHS:
                if fields[name] != expected[name]:
                    diffs = [p for p in range(self.np) if fields[name][p] != expected[name][p]]
                    p = diffs[0]
                    self.check.fail("%s: slice %d %s[%d] (%d PARTIDs differ)" % (what, slice_index, name, p, len(diffs)),
                                    expected[name][p], fields[name][p])

    def occupancy(self, slice_index, partid):
        return self.field("occupancy", slice_index, partid, 16, self.np * 16)

    # Event inputs of the stops
    def count_events(self, slice_index, events):
        """Pulses ev_valid[k] with ev_partid[k] in one stop, events as {counter: partid}."""
        valid = self.inputs["ev_valid"] if "ev_valid" in self.pulses else 0
        partids = self.inputs["ev_partid"] if "ev_partid" in self.pulses else 0
        for counter, partid in events.items():
            bit = slice_index * NUM_CNT_INPUTS + counter
            valid |= 1 << bit
            partids &= ~(mask(self.pw) << bit * self.pw)
            partids |= partid << bit * self.pw
            self.model.counters[slice_index][partid][counter] += 1
            self.model.counters[slice_index][partid][counter] &= mask(32)
        self.pulse("ev_valid", valid)
        self.pulse("ev_partid", partids)

    def occupancy_events(self, slice_index, inc=None, dec=None):
        for name, partid, step in (("occ_inc", inc, 1), ("occ_dec", dec, -1)):
            if partid is None:
                continue
            valid = self.inputs[name + "_valid"] if name + "_valid" in self.pulses else 0
            partids = self.inputs[name + "_partid"] if name + "_partid" in self.pulses else 0
            valid |= 1 << slice_index
            partids &= ~(mask(self.pw) << slice_index * self.pw)
            partids |= partid << slice_index * self.pw
            self.pulse(name + "_valid", valid)
            self.pulse(name + "_partid", partids)
            counters = self.model.counters[slice_index][partid]
            counters[0] = (counters[0] + step) & mask(32)

    def error_events(self, slice_index, entries):
        """Drives up to three error sources of one stop, entries as {source: fields}."""
        names = ("src_err_valid", "src_err_type", "src_err_line", "src_err_partid", "src_err_way", "src_err_syndrome")
        values = {name: (self.inputs[name] if name in self.pulses else 0) for name in names}
        widths = {"type": ERR_TYPE_W, "line": LINE_W, "partid": self.pw, "way": WAY_W, "syndrome": 8}
        for source, entry in entries.items():
            position = slice_index * ERR_SOURCES + source
            values["src_err_valid"] |= 1 << position
            for key, width in widths.items():
                name = "src_err_" + key
                values[name] &= ~(mask(width) << position * width)
                values[name] |= entry[key] << position * width
        for name, value in values.items():
            self.pulse(name, value)

    def inst_record(self, partid, count):
        self.pulse("s_inst_valid", 1)
        self.pulse("s_inst_partid", partid)
        self.pulse("s_inst_count", count)

    def random_entry(self, slice_index, kind=None):
        kind = kind or self.random.randint(1, 9)
        tag = kind in (1, 2)
        memory = kind in (7, 8, 9)
        return {
            "type": kind,
            "slice": slice_index,
            "line": self.random.getrandbits(LINE_W),
            "partid": self.random.randrange(self.np),
            "way": 0 if memory else self.random.randrange(16),
            "syndrome": 0 if memory else self.random.getrandbits(7 if tag else 8),
        }
