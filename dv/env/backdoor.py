"""Direct access to the tag and data RAM models of every slice.

Used only for error injection and for the quiet-point ownership check. The
tag entry is taken from bits [30:0] of each 38-bit way codeword.
"""

from ..model.llc_model import TagEntry
from ..model.variant import BANKS, TAG_CODE_W, TAG_ENTRY_W, WAYS, WORD_CODE_W

TAG_ENTRY_LSB = 0


class Backdoor:
    def __init__(self, dut, variant):
        self.dut = dut
        self.variant = variant
        self.tag_arrays = {}

    def _slice(self, slice_index):
        return self.dut.g_slice[slice_index].u_slice

    @staticmethod
    def _array(instance):
        # The RAM wrapper keeps its simulation array in a g_flops block, one
        # level below the path the error-injection table gives.
        try:
            return instance.mem
        except AttributeError:
            return instance.g_flops.mem

    def tag_ram(self, slice_index, bank):
        return self._array(self._slice(slice_index).u_tagpipe.g_bank[bank].u_tag_ram)

    def data_ram(self, slice_index, bank):
        return self._array(self._slice(slice_index).u_data.g_bank[bank].u_ram)

    # Tags
    def decode(self, slice_index, set_index, way, codeword):
        v = self.variant
        entry = (codeword >> TAG_ENTRY_LSB) & ((1 << TAG_ENTRY_W) - 1)
        return TagEntry(slice_index=slice_index, set_index=set_index, way=way,
                        valid=bool((entry >> 30) & 1), dirty=bool((entry >> 29) & 1),
                        stashed=bool((entry >> 28) & 1),
                        owner=(entry >> v.tag_w) & ((1 << v.owner_w) - 1),
                        tag=entry & ((1 << v.tag_w) - 1))

    def tag_row(self, slice_index, set_index):
        # The watcher reads rows every cycle, so the array handles are kept
        key = (slice_index, set_index % BANKS)
        ram = self.tag_arrays.get(key)
        if ram is None:
            ram = self.tag_arrays[key] = self.tag_ram(*key)
        return int(ram[set_index // BANKS].value)

    def set_entries(self, slice_index, set_index):
        row = self.tag_row(slice_index, set_index)
        mask = (1 << TAG_CODE_W) - 1
        return [self.decode(slice_index, set_index, way, (row >> (way * TAG_CODE_W)) & mask)
                for way in range(WAYS)]

    def slice_entries(self, slice_index):
        v = self.variant
        mask = (1 << TAG_CODE_W) - 1
        entries = []
        for bank in range(BANKS):
            ram = self.tag_ram(slice_index, bank)
            for row_index in range(v.sets // BANKS):
                row = int(ram[row_index].value)
                if not row:
                    continue
                set_index = row_index * BANKS + bank
                for way in range(WAYS):
                    codeword = (row >> (way * TAG_CODE_W)) & mask
                    entry = self.decode(slice_index, set_index, way, codeword)
                    if entry.valid:
                        entries.append(entry)
        return entries

    def find(self, addr):
        """The valid tag entry holding addr, or None."""
        v = self.variant
        slice_index = v.slice_of(addr)
        for entry in self.set_entries(slice_index, v.set_of(addr)):
            if entry.valid and entry.tag == v.tag_of(addr):
                return entry
        return None

    def require(self, addr):
        """The valid entry holding addr; a test that needs the line fails without it."""
        entry = self.find(addr)
        if entry is None:
            raise AssertionError(f"line {addr:#x} is not in the cache, so nothing can be injected")
        return entry

    def flip_tag(self, addr, bits):
        """Flip codeword bits of the way holding addr; returns its entry."""
        v = self.variant
        entry = self.require(addr)
        set_index = v.set_of(addr)
        ram = self.tag_ram(entry.slice_index, set_index % BANKS)
        row = int(ram[set_index // BANKS].value)
        for bit in bits:
            row ^= 1 << (entry.way * TAG_CODE_W + bit)
        ram[set_index // BANKS].value = row
        return entry

    def tag_codeword(self, addr):
        """Codeword of the way holding addr, as it stands in the tag RAM."""
        v = self.variant
        entry = self.require(addr)
        row = self.tag_row(v.slice_of(addr), v.set_of(addr))
        return (row >> (entry.way * TAG_CODE_W)) & ((1 << TAG_CODE_W) - 1)

    # Data
    def data_row_index(self, set_index, way, beat):
        v = self.variant
        return (((set_index >> 2) << 4 | way) << v.beat_w) | beat

    def flip_data(self, addr, bits, word=None):
        """Flip bits of the 72-bit codeword of the 64-bit word holding addr (or of
        word index `word` of its line). Returns the line's entry."""
        v = self.variant
        entry = self.require(addr)
        set_index = v.set_of(addr)
        if word is None:
            word = (addr % 64) // 8
        beat = word // v.words_per_beat
        position = word % v.words_per_beat
        ram = self.data_ram(entry.slice_index, set_index % BANKS)
        row_index = self.data_row_index(set_index, entry.way, beat)
        row = int(ram[row_index].value)
        for bit in bits:
            row ^= 1 << (position * WORD_CODE_W + bit)
        ram[row_index].value = row
        return entry

    def data_codeword(self, addr, word):
        """72-bit codeword of word index `word` of the line holding addr."""
        v = self.variant
        entry = self.require(addr)
        set_index = v.set_of(addr)
        ram = self.data_ram(v.slice_of(addr), set_index % BANKS)
        row = int(ram[self.data_row_index(set_index, entry.way, word // v.words_per_beat)].value)
        return (row >> ((word % v.words_per_beat) * WORD_CODE_W)) & ((1 << WORD_CODE_W) - 1)
