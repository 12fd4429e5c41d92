"""APB4 register access by the names of sw/bll_regs.h."""

from cocotbext.apb import ApbBus, ApbMaster


class RegisterAgent:
    def __init__(self, dut, regs):
        self.regs = regs
        self.dut = dut
        bus = ApbBus.from_prefix(dut, "s_apb")
        self.apb = ApbMaster(bus, dut.clk, timeout_max=20000)
        self.apb.return_int = True
        self.log = []

    async def read(self, addr, error_expected=False):
        value = await self.apb.read(addr, error_expected=error_expected)
        return int(value)

    async def read_or_error(self, addr):
        """(value, PSLVERR) of a read that may or may not be answered with an error.
        The host samples the completing transfer at a falling edge and returns in
        that same step, so PSLVERR is still the answer of this read."""
        self.apb.pslverr_present = False
        try:
            value = await self.read(addr)
            error = bool(int(self.dut.s_apb_pslverr.value))
        finally:
            self.apb.pslverr_present = True
        return value, error

    async def write(self, addr, value, strobe=-1, error_expected=False):
        await self.apb.write(addr, value & 0xFFFFFFFF, strb=strobe, error_expected=error_expected)

    async def read_name(self, name):
        return await self.read(getattr(self.regs, name))

    async def write_name(self, name, value):
        await self.write(getattr(self.regs, name), value)

    async def counter(self, slice_index, partid, counter="OCCUPANCY"):
        return await self.read(self.regs.counter(slice_index, partid, counter))

    async def part_cfg(self, partid, field, active=False):
        return await self.read(self.regs.part_cfg(partid, field, active))

    async def set_part_cfg(self, partid, field, value):
        await self.write(self.regs.part_cfg(partid, field), value)

    async def commit(self):
        await self.write(self.regs.COMMIT, self.regs.COMMIT_GO)
