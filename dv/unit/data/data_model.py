"""Reference model of the data unit, written from its interface description.

A line is kept as eight stored 72-bit codewords {check, data}. Every
operation returns the results the unit must produce and updates the stored
words the way the unit must leave them.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "lib"))

from secded_model import decode, encode  # noqa: E402

WORD_W = 64
WORDS = 8
WORD_MASK = (1 << WORD_W) - 1

ERR_DATA_CORR = 3
ERR_DATA_CLEAN = 4
ERR_DATA_DIRTY = 5
ERR_VICTIM = 6


def codeword(data):
    return (encode(data, WORD_W) << WORD_W) | data


def check_word(stored):
    """(corrected data, syndrome, single, double) of a stored codeword."""
    return decode(stored & WORD_MASK, stored >> WORD_W, WORD_W)


class Results:
    def __init__(self):
        self.read = None  # (handle, [beat data], err)
        self.iop = None  # (line, way, handle)
        self.log = None  # (type, line, partid, way, syndrome)
        self.rmw = None  # (set, way, bad)
        self.wdone = None  # (handle, err)
        self.victim = None  # [(beat, data, poison, last)]
        self.fill_done = None  # lb


class DataModel:
    def __init__(self, data_w):
        self.data_w = data_w
        self.beats = 512 // data_w
        self.words_beat = data_w // WORD_W
        self.lines = {}

    def install(self, set_index, way, words):
        self.lines[(set_index, way)] = [codeword(word) for word in words]

    def beat_data(self, words, beat):
        value = 0
        for lane in range(self.words_beat):
            value |= words[beat * self.words_beat + lane] << (lane * WORD_W)
        return value

    @staticmethod
    def first_failure(checks, checked):
        for index in range(WORDS):
            if checked[index] and (checks[index][2] or checks[index][3]):
                return checks[index][1]
        return 0

    def _verdict(self, checks, checked):
        single = any(checks[i][2] for i in range(WORDS) if checked[i])
        double = any(checks[i][3] for i in range(WORDS) if checked[i])
        return single, double, self.first_failure(checks, checked)

    def _fix_rows(self, stored, checks):
        # Rows holding a corrected word are written back corrected, and an
        # uncorrectable word in them keeps its stored bits.
        for beat in range(self.beats):
            lanes = range(beat * self.words_beat, (beat + 1) * self.words_beat)
            if any(checks[i][2] for i in lanes):
                for i in lanes:
                    if not checks[i][3]:
                        stored[i] = codeword(checks[i][0])

    def read(self, set_index, way, line, partid, handle, clean, scrub=False):
        out = Results()
        stored = self.lines[(set_index, way)]
        checks = [check_word(word) for word in stored]
        single, double, syndrome = self._verdict(checks, [True] * WORDS)
        data = [check[0] for check in checks]
        if double:
            kind = ERR_DATA_CLEAN if clean else ERR_DATA_DIRTY
            out.log = (kind, line, partid, way, syndrome)
        elif single:
            out.log = (ERR_DATA_CORR, line, partid, way, syndrome)
        if scrub:
            # a scrub answers nothing, and a clean line with a bad word is
            # handed to the tagpipe for invalidation
            if double and clean:
                out.iop = ("SCRUB", line, way, None)
        else:
            if double and clean:
                out.iop = ("ECC_INVAL", line, way, handle)
            else:
                out.read = (handle, [self.beat_data(data, b) for b in range(self.beats)], double)
        self._fix_rows(stored, checks)
        return out

    def write(self, set_index, way, line, partid, handle, mask, wdata, clean):
        out = Results()
        stored = self.lines[(set_index, way)]
        checks = [check_word(word) for word in stored]
        byte_masks = [(mask >> (8 * i)) & 0xFF for i in range(WORDS)]
        partial = [m not in (0, 0xFF) for m in byte_masks]
        has_partial = any(partial)
        single, double, syndrome = self._verdict(checks, partial)
        if double:
            kind = ERR_DATA_CLEAN if clean else ERR_DATA_DIRTY
            out.log = (kind, line, partid, way, syndrome)
        elif single:
            out.log = (ERR_DATA_CORR, line, partid, way, syndrome)
        if has_partial:
            if clean:
                out.rmw = (set_index, way, double)
                if not double:
                    out.wdone = (handle, False)
            else:
                out.wdone = (handle, double)
        if clean and double:
            return out

        for beat in range(self.beats):
            lanes = list(range(beat * self.words_beat, (beat + 1) * self.words_beat))
            if not any(byte_masks[i] for i in lanes):
                continue
            for i in lanes:
                new = (wdata >> (WORD_W * i)) & WORD_MASK
                m = byte_masks[i]
                if m == 0xFF:
                    stored[i] = codeword(new)
                elif checks[i][3]:
                    continue
                else:
                    merged = checks[i][0]
                    for byte in range(8):
                        if (m >> byte) & 1:
                            merged &= ~(0xFF << (8 * byte))
                            merged |= new & (0xFF << (8 * byte))
                    stored[i] = codeword(merged)
        return out

    def _victim(self, out, set_index, way, victim_line, victim_partid):
        stored = self.lines[(set_index, way)]
        checks = [check_word(word) for word in stored]
        single, double, syndrome = self._verdict(checks, [True] * WORDS)
        if double:
            out.log = (ERR_VICTIM, victim_line, victim_partid, way, syndrome)
        elif single:
            out.log = (ERR_DATA_CORR, victim_line, victim_partid, way, syndrome)
        rows = []
        for beat in range(self.beats):
            lanes = range(beat * self.words_beat, (beat + 1) * self.words_beat)
            data = 0
            poison = 0
            for lane, i in enumerate(lanes):
                data |= checks[i][0] << (lane * WORD_W)
                poison |= int(checks[i][3]) << lane
            rows.append((beat, data, poison, beat == self.beats - 1))
        out.victim = rows

    def fill(self, set_index, way, lb, new_words, victim_dirty, victim_line, victim_partid):
        out = Results()
        if victim_dirty:
            self._victim(out, set_index, way, victim_line, victim_partid)
        self.lines[(set_index, way)] = [codeword(word) for word in new_words]
        out.fill_done = lb
        return out

    def evict(self, set_index, way, victim_line, victim_partid):
        out = Results()
        self._victim(out, set_index, way, victim_line, victim_partid)
        return out
