"""Variant geometry as seen from the ports."""

import logging
import os
from dataclasses import dataclass

LINE_BYTES = 64
WORD_BYTES = 8
ADDR_W = 40
WAYS = 16
BANKS = 4
TAG_ENTRY_W = 31
TAG_CODE_W = 38
WORD_CODE_W = 72


@dataclass(frozen=True)
class Variant:
    name: str
    num_slices: int
    set_w: int
    data_w: int
    partid_w: int
    has_pctl: bool

    @property
    def num_partids(self):
        return 1 << self.partid_w

    @property
    def sets(self):
        return 1 << self.set_w

    @property
    def beat_bytes(self):
        return self.data_w // 8

    @property
    def beats(self):
        return LINE_BYTES // self.beat_bytes

    @property
    def beat_w(self):
        return (self.beats - 1).bit_length()

    @property
    def size_full(self):
        return (self.beat_bytes - 1).bit_length()

    @property
    def words_per_beat(self):
        return self.beat_bytes // WORD_BYTES

    @property
    def init_cycles(self):
        # one set of each of the four tag banks a cycle
        return self.sets // 4

    @property
    def tag_w(self):
        return ADDR_W - 6 - self.set_w

    @property
    def owner_w(self):
        return TAG_ENTRY_W - 3 - self.tag_w

    @property
    def lines_per_slice(self):
        return self.sets * WAYS

    @property
    def total_lines(self):
        return self.lines_per_slice * self.num_slices

    # Testbench interconnect hash. The set index takes the bits above the line
    # offset, so the slice is chosen from the low tag bits to keep every set and
    # bank of a slice in use.
    def slice_of(self, addr):
        return (addr >> (6 + self.set_w)) % self.num_slices

    def set_of(self, addr):
        return (addr >> 6) & (self.sets - 1)

    def tag_of(self, addr):
        return addr >> (6 + self.set_w)

    def address(self, slice_index, set_index, tag_index=0, offset=0):
        """Byte address of the tag_index-th line of a set that hashes to slice_index."""
        tag = tag_index * self.num_slices + slice_index
        return (tag << (6 + self.set_w)) | (set_index << 6) | offset

    def line_address(self, slice_index, set_index, tag):
        return (tag << (6 + self.set_w)) | (set_index << 6)


VARIANTS = {
    "srv": Variant("srv", 8, 11, 256, 5, True),
    "edge": Variant("edge", 4, 10, 128, 4, False),
}


def current(dut=None):
    name = os.environ.get("BLL_VARIANT")
    if name is None and dut is not None:
        name = "srv" if len(dut.s_axi_arvalid) == 8 else "edge"
        logging.getLogger("cocotb").warning("BLL_VARIANT not set, taking %s from the port widths", name)
    name = name or "srv"
    if name not in VARIANTS:
        raise ValueError(f"BLL_VARIANT must be srv or edge, not {name!r}")
    return VARIANTS[name]
