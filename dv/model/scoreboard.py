"""Byte-level read checking under the ordering rules of the slave ports.

For each byte a read may return the value of a write that no completed or
already observed write is known to follow, or the value memory held before
any of them. A write is "known to follow" another when it started after the
other's B, or when both share an AWID and it came later in AW order. A write
counts as completed for a read once its B precedes the read's AR, and as
observed once an earlier read (finished before this read's AR) returned data
that only that write could have supplied.
"""

from dataclasses import dataclass


@dataclass(eq=False)
class WriteRecord:
    uid: int
    port: int
    awid: int
    seq: int
    start: int
    data: dict
    b_cycle: int = None
    definite: bool = False
    seen_cycle: int = None

    def before(self, other):
        """True when self is serialized before other for every observer."""
        if self.b_cycle is not None and self.b_cycle < other.start:
            return True
        return self.port == other.port and self.awid == other.awid and self.seq < other.seq

    def settled_before(self, cycle):
        if self.definite and self.b_cycle is not None and self.b_cycle < cycle:
            return True
        return self.seen_cycle is not None and self.seen_cycle < cycle


class OrderingScoreboard:
    PRUNE_AT = 12

    def __init__(self, initial):
        self.base = initial
        self.rebased = {}
        self.history = {}
        self.ever = {}
        self.loss_windows = {}
        self.next_uid = 1
        self.reads_checked = 0
        self.reads_checked_by_partid = {}
        self.reads_waived = 0
        self.bytes_checked = 0

    def initial(self, addr):
        line = self.rebased.get(addr // 64)
        if line is not None:
            return line[addr % 64]
        return self.base(addr)

    # Writes
    def add_write(self, port, awid, seq, start, data):
        record = WriteRecord(self.next_uid, port, awid, seq, start, dict(data))
        self.next_uid += 1
        for line in {addr // 64 for addr in data}:
            self.history.setdefault(line, []).append(record)
        for addr, value in data.items():
            self.ever.setdefault(addr, set()).add(value)
        return record

    def complete_write(self, record, b_cycle, definite, oldest_live_ar):
        record.b_cycle = b_cycle
        record.definite = definite
        for line in {addr // 64 for addr in record.data}:
            if len(self.history.get(line, ())) > self.PRUNE_AT:
                self._prune(line, oldest_live_ar)

    def _prune(self, line, cycle):
        writes = self.history[line]
        settled = [w for w in writes if w.settled_before(cycle)]
        keep = []
        for w in writes:
            dead = all(any(w2 is not w and w.before(w2) and addr in w2.data for w2 in settled)
                       for addr in w.data if addr // 64 == line)
            if not dead:
                keep.append(w)
        self.history[line] = keep

    # Reads
    def candidates(self, addr, ar_cycle, end_cycle):
        """Writes that may supply addr, and whether the initial value still may."""
        writes = [w for w in self.history.get(addr // 64, ()) if addr in w.data and w.start <= end_cycle]
        settled = [w for w in writes if w.settled_before(ar_cycle)]
        live = [w for w in writes if not any(w2 is not w and w.before(w2) for w2 in settled)]
        return live, not settled

    def allowed(self, addr, ar_cycle, end_cycle):
        live, initial_ok = self.candidates(addr, ar_cycle, end_cycle)
        values = {w.data[addr] for w in live}
        if initial_ok:
            values.add(self.initial(addr))
        return values

    def check(self, byte_values, ar_cycle, end_cycle, partid=None):
        """byte_values: list of (address, value). Returns (address, seen, allowed) problems."""
        problems = []
        if byte_values and self.in_loss_window(byte_values[0][0] // 64, ar_cycle, end_cycle):
            self.reads_waived += 1
            return problems
        self.reads_checked += 1
        self.reads_checked_by_partid[partid] = self.reads_checked_by_partid.get(partid, 0) + 1
        sources = {}
        for addr, value in byte_values:
            self.bytes_checked += 1
            live, initial_ok = self.candidates(addr, ar_cycle, end_cycle)
            allowed = {w.data[addr] for w in live}
            if initial_ok:
                allowed.add(self.initial(addr))
            if value not in allowed:
                problems.append((addr, value, sorted(allowed)))
                continue
            suppliers = [w for w in live if w.data[addr] == value]
            if initial_ok and self.initial(addr) == value:
                suppliers.append(None)
            sources[addr] = (value, live, suppliers)

        # A burst is atomic, so once one byte shows write w, no byte w covers
        # may show data older than w.
        unique = {s[2][0] for s in sources.values() if len(s[2]) == 1 and s[2][0] is not None}
        for w in unique:
            for addr, (value, live, suppliers) in sources.items():
                if addr not in w.data:
                    continue
                if not any(s is not None and (s is w or not s.before(w)) for s in suppliers):
                    problems.append((addr, value, [w.data[addr]]))
            if w.seen_cycle is None or end_cycle < w.seen_cycle:
                w.seen_cycle = end_cycle
        return problems

    def plausible(self, addr, value):
        """A byte value memory may receive: one written upstream or the initial one."""
        return value == self.initial(addr) or value in self.ever.get(addr, ())

    def rebase(self, initial):
        """After a reset the cache holds nothing, so memory becomes the reference."""
        self.base = initial
        self.rebased = {}
        self.history = {}
        self.ever = {}
        self.loss_windows = {}

    # Invalidation without writeback
    def open_loss_window(self, lines, start):
        """An invalidate may discard dirty data of these lines from cycle start on.
        Reads that overlap the window are not checked byte by byte."""
        for line in lines:
            self.loss_windows[line] = [start, None]

    def close_loss_window(self, lines, end, memory_lines):
        """The invalidate has completed and nothing of these lines is cached, so what
        memory holds is the value from here on. memory_lines maps line to 64 bytes."""
        for line in lines:
            window = self.loss_windows.get(line)
            if window is not None:
                window[1] = end
            self.rebased[line] = bytes(memory_lines[line])
            self.history.pop(line, None)

    def in_loss_window(self, line, ar_cycle, end_cycle):
        window = self.loss_windows.get(line)
        if window is None:
            return False
        start, end = window
        return end_cycle >= start and (end is None or ar_cycle <= end)
