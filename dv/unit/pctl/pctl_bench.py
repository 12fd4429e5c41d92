"""Drivers for the partition controller harness.

The bench plays the register block's side of the controller: the register
port, the epoch boundary, INST_COUNT, the weights, the active bindings, the
snapshot table and a small COMMIT model that grants the configuration bus,
records the controller's shadow writes and applies a GO at the next boundary.
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NUM_SLICES = 8
NUM_PARTIDS = 32
NUM_MONITORS = 8
ENTRIES = 18

# Word addresses of the controller registers (APB address bits [9:2])
PCTL_CTRL = 0x80
PCTL_MARGIN = 0x81
PCTL_BASE_CPI = 0x82
PCTL_MISS_PENALTY = 0x83
PCTL_STATUS = 0x84
PCTL_FAIR_SPEEDUP = 0x85
PCTL_QOS = 0x86
PCTL_SCHEDULE = 0x87
PCTL_CYCLES = 0x88
PCTL_QOS_LIMIT = 0x89


def pctl_tenant(monitor):
    return 0x90 + monitor


def pctl_alloc(position, monitor):
    return 0xC0 + 8 * position + monitor


PART_CFG_BASE = 0x01000
TOTAL_LINES = 262144


class PctlBench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.inst = [0] * NUM_PARTIDS
        self.weight = [1] * NUM_PARTIDS
        self.bind = [(0, 0)] * NUM_MONITORS
        # COMMIT model
        self.shadow = {}
        self.pending = False
        self.rejected = False
        self.reject_next = False
        self.updates = []
        self.current_update = []
        self.grant_enabled = True
        self.apb_busy = False
        self.boundaries = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.pctl_reg_valid.value = 0
        dut.pctl_reg_write.value = 0
        dut.pctl_reg_addr.value = 0
        dut.pctl_reg_wdata.value = 0
        dut.pctl_reg_strb.value = 0
        dut.epoch_boundary.value = 0
        dut.tbl_wr_valid.value = 0
        dut.tbl_wr_slice.value = 0
        dut.tbl_wr_monitor.value = 0
        dut.tbl_wr_entry.value = 0
        dut.tbl_wr_data.value = 0
        dut.upd_grant.value = 0
        dut.commit_pending.value = 0
        dut.commit_rejected.value = 0
        dut.cfg_apply.value = 0
        dut.div_start.value = 0
        dut.div_short.value = 0
        dut.div_dividend.value = 0
        dut.div_divisor.value = 0
        self.drive_inputs()
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.commit_model())

    def drive_inputs(self):
        inst = 0
        weight = 0
        for partid in range(NUM_PARTIDS):
            inst |= (self.inst[partid] & 0xFFFFFFFF) << (32 * partid)
            weight |= (self.weight[partid] & 0xFF) << (8 * partid)
        bind = 0
        for monitor, (enable, partid) in enumerate(self.bind):
            bind |= ((enable << 5) | partid) << (6 * monitor)
        self.dut.inst_count.value = inst
        self.dut.part_weight.value = weight
        self.dut.umon_bind_active.value = bind

    async def reg_access(self, addr, write, data=0, strb=0xF):
        dut = self.dut
        dut.pctl_reg_valid.value = 1
        dut.pctl_reg_write.value = int(write)
        dut.pctl_reg_addr.value = addr
        dut.pctl_reg_wdata.value = data
        dut.pctl_reg_strb.value = strb
        await RisingEdge(dut.clk)
        dut.pctl_reg_valid.value = 0
        dut.pctl_reg_write.value = 0
        await ReadOnly()
        value = int(dut.pctl_reg_rdata.value)
        error = int(dut.pctl_reg_err.value)
        await RisingEdge(dut.clk)
        return value, error

    async def read(self, addr):
        value, _ = await self.reg_access(addr, False)
        return value

    async def write(self, addr, data, strb=0xF):
        _, error = await self.reg_access(addr, True, data, strb)
        return error

    async def load_table(self, slice_index, monitor, entry, value):
        dut = self.dut
        dut.tbl_wr_valid.value = 1
        dut.tbl_wr_slice.value = slice_index
        dut.tbl_wr_monitor.value = monitor
        dut.tbl_wr_entry.value = entry
        dut.tbl_wr_data.value = value
        await RisingEdge(dut.clk)
        dut.tbl_wr_valid.value = 0

    async def load_curve(self, monitor, sums):
        """Spread each of the 18 summed entries over the slices."""
        for entry in range(ENTRIES):
            total = sums[entry] if entry < len(sums) else 0
            share = total // NUM_SLICES
            for slice_index in range(NUM_SLICES):
                part = share + (total - share * NUM_SLICES if slice_index == 0 else 0)
                await self.load_table(slice_index, monitor, entry, part)

    async def boundary(self):
        """One epoch boundary pulse, with the apply of a pending COMMIT."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.epoch_boundary.value = 1
        self.boundaries += 1
        apply_now = self.pending
        await RisingEdge(dut.clk)
        dut.epoch_boundary.value = 0
        if apply_now:
            self.pending = False
            dut.commit_pending.value = 0
            dut.cfg_apply.value = 1
            await RisingEdge(dut.clk)
            dut.cfg_apply.value = 0

    async def commit_model(self):
        """Grants the bus, records the update words and checks a GO.

        Like the register block, the model answers from registers: what it
        samples in one cycle is driven for the next.
        """
        dut = self.dut
        granted = False
        drive_pending = None
        while True:
            await RisingEdge(dut.clk)
            dut.upd_grant.value = int(granted)
            if drive_pending is not None:
                dut.commit_pending.value = drive_pending
                drive_pending = None
            await ReadOnly()
            req = int(dut.upd_req.value)
            wr_valid = int(dut.upd_wr_valid.value)
            go = int(dut.upd_go.value)
            if wr_valid:
                assert granted, "update write without a grant"
                addr = int(dut.upd_wr_addr.value)
                data = int(dut.upd_wr_data.value)
                self.shadow[addr] = data
                self.current_update.append((addr, data))
            if go:
                assert granted, "update GO without a grant"
                self.updates.append(list(self.current_update))
                self.current_update = []
                granted = False
                if self.reject_next:
                    self.reject_next = False
                    self.rejected = True
                    drive_pending = 1
                    cocotb.start_soon(self.reject_later())
                else:
                    self.rejected = False
                    self.pending = True
                    drive_pending = 1
            elif granted and not req:
                granted = False
            elif req and not granted and not self.pending and self.grant_enabled and not self.apb_busy:
                granted = True

    async def reject_later(self):
        dut = self.dut
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.commit_rejected.value = 1
        dut.commit_pending.value = 0

    async def divide(self, dividend, divisor, short=False):
        """Runs one division on the probe divider, returns (quotient, cycles)."""
        dut = self.dut
        dut.div_start.value = 1
        dut.div_short.value = int(short)
        dut.div_dividend.value = dividend
        dut.div_divisor.value = divisor
        await RisingEdge(dut.clk)
        dut.div_start.value = 0
        dut.div_short.value = 0
        cycles = 1
        while True:
            await ReadOnly()
            if int(dut.div_done.value):
                quotient = int(dut.div_quotient.value)
                await RisingEdge(dut.clk)
                return quotient, cycles
            await RisingEdge(dut.clk)
            cycles += 1
            assert cycles < 100, "divider never finished"
