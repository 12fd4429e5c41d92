"""Per-slice views of the flattened bll_top port vectors.

cocotbext-axi drives one bus per object, while bll_top packs every slice into
one vector per signal. A SliceSignal stands for the W bits of one slice. Inputs
keep a Python copy of every slice and always write the whole vector from it,
because in cocotb a value written in this step cannot be read back until the
next one.
"""

import logging

from cocotb.triggers import ValueChange
from cocotbext.axi import axi_channels, stream


class SharedVector:
    def __init__(self, handle, width, count, idle_value=0):
        self.handle = handle
        self.width = width
        self.count = count
        self.mask = (1 << width) - 1
        self.slots = [idle_value & self.mask] * count
        self.handle.value = self.composed()

    def composed(self):
        value = 0
        for index in reversed(range(self.count)):
            value = (value << self.width) | self.slots[index]
        return value

    def set(self, index, value):
        self.slots[index] = int(value) & self.mask
        self.handle.value = self.composed()


class SliceSignal:
    def __init__(self, handle, index, width, shared=None):
        self.handle = handle
        self.index = index
        self.width = width
        self.shared = shared
        self._name = f"{handle._name}[{index}]"

    def __len__(self):
        return self.width

    @property
    def value(self):
        return (int(self.handle.value) >> (self.index * self.width)) & ((1 << self.width) - 1)

    @value.setter
    def value(self, new):
        if self.shared is None:
            raise RuntimeError(f"{self._name} is a design output")
        self.shared.set(self.index, new)

    def setimmediatevalue(self, new):
        self.value = new

    def change(self):
        return ValueChange(self.handle)


class SliceEntity:
    """Looks like a design handle that holds only one slice's ports."""

    def __init__(self, name):
        self._name = name
        self._log = logging.getLogger(f"cocotb.{name}")


# Channel names with their fields; widths are per slice, resolved at build time.
def field_widths(variant, prefix):
    memory = prefix == "m_axi"
    id_w = 6 if memory else 8
    data_w = variant.data_w
    fields = {}
    for channel in ("aw", "ar"):
        fields.update({
            f"{channel}id": id_w, f"{channel}addr": 40, f"{channel}len": 8, f"{channel}size": 3,
            f"{channel}burst": 2, f"{channel}lock": 1, f"{channel}cache": 4, f"{channel}prot": 3,
            f"{channel}qos": 4, f"{channel}user": 8, f"{channel}valid": 1, f"{channel}ready": 1,
        })
    fields.update({"wdata": data_w, "wstrb": data_w // 8, "wlast": 1, "wvalid": 1, "wready": 1,
                   "bid": id_w, "bresp": 2, "bvalid": 1, "bready": 1,
                   "rid": id_w, "rdata": data_w, "rresp": 2, "rlast": 1, "rvalid": 1,
                   "rready": 1})
    if memory:
        fields["wuser"] = data_w // 64
        fields["ruser"] = data_w // 64
    return fields


# Signals the testbench drives; the rest are design outputs.
UPSTREAM_INPUTS = {
    "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos",
    "awuser", "awvalid", "wdata", "wstrb", "wlast", "wvalid", "bready",
    "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos",
    "aruser", "arvalid", "rready",
}
MEMORY_INPUTS = {"awready", "wready", "bid", "bresp", "bvalid", "arready", "rid", "rdata",
                 "rresp", "rlast", "rvalid", "ruser"}
IDLE_HIGH = {"bready", "rready", "awready", "wready", "arready"}


class PortVectors:
    """Every flattened vector of one side (s_axi or m_axi), shared by the slices."""

    def __init__(self, dut, variant, prefix):
        self.dut = dut
        self.variant = variant
        self.prefix = prefix
        self.widths = field_widths(variant, prefix)
        inputs = UPSTREAM_INPUTS if prefix == "s_axi" else MEMORY_INPUTS
        self.handles = {}
        self.shared = {}
        for name, width in self.widths.items():
            handle = getattr(dut, f"{prefix}_{name}")
            self.handles[name] = handle
            if name in inputs:
                idle = 1 if name in IDLE_HIGH else 0
                self.shared[name] = SharedVector(handle, width, variant.num_slices, idle)

    def entity(self, index):
        entity = SliceEntity(f"{self.prefix}{index}")
        for name, width in self.widths.items():
            signal = SliceSignal(self.handles[name], index, width, self.shared.get(name))
            setattr(entity, f"{self.prefix}_{name}", signal)
        return entity

    def drive_idle(self, index):
        for name, vector in self.shared.items():
            vector.set(index, 1 if name in IDLE_HIGH else 0)


# cocotbext-axi adjustments for SliceSignal
def _patch_streams():
    if getattr(stream, "_bll_patched", False):
        return

    original_valid = stream.StreamMonitor._run_valid_monitor
    original_ready = stream.StreamMonitor._run_ready_monitor

    async def run_valid_monitor(self):
        if isinstance(self.valid, SliceSignal):
            while True:
                await self.valid.change()
                self.wake_event.set()
        else:
            await original_valid(self)

    async def run_ready_monitor(self):
        if isinstance(self.ready, SliceSignal):
            while True:
                await self.ready.change()
                self.wake_event.set()
        else:
            await original_ready(self)

    stream.StreamMonitor._run_valid_monitor = run_valid_monitor
    stream.StreamMonitor._run_ready_monitor = run_ready_monitor

    # Verilator is two-state, and a SliceSignal has no X to drive.
    for name in dir(axi_channels):
        item = getattr(axi_channels, name)
        if isinstance(item, type) and issubclass(item, stream.StreamBase):
            item._init_x = False
    stream._bll_patched = True


_patch_streams()
