"""Cycle model of one slice's utility monitors, written from the interface
document (Utility monitors) and the unit interfaces (Utility monitors)."""

from collections import deque

MONITORS = 8
ENTRIES = 16
MISS = 16
DROP = 17
KINDS = 18
QUEUE_DEPTH = 4
WALK_CYCLES = 256
LINE_W = 34
SATURATE = 0xFFFFFFFF

DEMAND_KINDS = (1, 2, 3, 4)  # READ_HIT, READ_MISS, WRITE_HIT, WRITE_MISS


def sampled_set(set_w, set_index):
    """Sampled-set number j, or None when the set is not sampled."""
    low = set_index & 0x1F
    high = set_index >> (set_w - 5)
    middle = (set_index >> 5) & ((1 << (set_w - 10)) - 1) if set_w > 10 else 0
    if low == high and middle == 0:
        return low
    return None


def partial_tag(set_w, line):
    tag = line >> set_w
    return (tag & 0x3FF) ^ ((tag >> 10) & 0x3FF) ^ (tag >> 20)


def line_for(set_w, j, tag):
    """Line address of tag in sampled set j."""
    set_index = (j << (set_w - 5)) | j
    return (tag << set_w) | set_index


class Stack:
    def __init__(self):
        self.tags = []

    def access(self, ptag):
        """Returns the hit position, or None for a miss."""
        if ptag in self.tags:
            position = self.tags.index(ptag)
            self.tags.pop(position)
            self.tags.insert(0, ptag)
            return position
        self.tags.insert(0, ptag)
        del self.tags[ENTRIES:]
        return None


class UmonModel:
    def __init__(self, set_w, partid_w):
        self.set_w = set_w
        self.partid_w = partid_w
        self.reset()

    def reset(self):
        self.cycle = 0
        self.stacks = [[Stack() for _ in range(32)] for _ in range(MONITORS)]
        self.counts = [[0] * KINDS for _ in range(MONITORS)]
        self.snapshot = [[0] * KINDS for _ in range(MONITORS)]
        self.binds_prev = [(0, False)] * MONITORS
        self.tap = None
        self.queue = deque()
        self.u1 = None
        self.u2 = None
        self.drops = [0, 0, 0]
        self.sampled = 0
        self.dropped = 0
        self.discarded = 0
        self.saturated = 0

    @property
    def init_done(self):
        return self.cycle >= WALK_CYCLES

    def matching(self, binds, partid):
        return [m for m in range(MONITORS) if binds[m][1] and binds[m][0] == partid]

    def bump(self, monitor, kind):
        if self.counts[monitor][kind] < SATURATE:
            self.counts[monitor][kind] += 1
        else:
            self.saturated += 1

    def step(self, event, binds, epoch):
        """One clock cycle. event is (partid, line) for a demand access
        decided at T4 in this cycle, or None. binds are the active bindings
        of this cycle, a list of (partid, enable)."""
        kill = [binds[m] != self.binds_prev[m] for m in range(MONITORS)]

        # U2: stack update and count
        if self.u2 is not None:
            monitor, j, ptag = self.u2
            position = self.stacks[monitor][j].access(ptag)
            self.bump(monitor, MISS if position is None else position)

        # drops reach their counter in the U2 cycle
        for monitor in range(MONITORS):
            if self.drops[2] >> monitor & 1:
                self.bump(monitor, DROP)

        if epoch:
            self.snapshot = [list(row) for row in self.counts]
            self.counts = [[0] * KINDS for _ in range(MONITORS)]
        for monitor in range(MONITORS):
            if kill[monitor]:
                self.counts[monitor] = [0] * KINDS
                self.stacks[monitor] = [Stack() for _ in range(32)]

        # tap: the access decided in the previous cycle meets this cycle's bindings
        push = None
        drop_mask = 0
        if self.tap is not None:
            partid, line = self.tap
            j = sampled_set(self.set_w, line & ((1 << self.set_w) - 1))
            monitors = self.matching(binds, partid) if j is not None else []
            if monitors:
                self.sampled += len(monitors)
                if len(self.queue) == QUEUE_DEPTH:
                    self.dropped += len(monitors)
                    for monitor in monitors:
                        drop_mask |= 1 << monitor
                else:
                    push = [monitors, j, partial_tag(self.set_w, line)]

        # U0: one (access, monitor) pair from the oldest entry
        u1_next = None
        if self.queue:
            head = self.queue[0]
            if head[0]:
                monitor = head[0].pop(0)
                if kill[monitor]:
                    self.discarded += 1
                else:
                    u1_next = (monitor, head[1], head[2])
        for entry in self.queue:
            for monitor in [m for m in entry[0] if kill[m]]:
                entry[0].remove(monitor)
                self.discarded += 1
        if self.queue and not self.queue[0][0]:
            self.queue.popleft()
        if push is not None:
            self.queue.append(push)

        # U1 to U2
        u2_next = None
        if self.u1 is not None:
            if kill[self.u1[0]]:
                self.discarded += 1
            else:
                u2_next = self.u1
        self.u2 = u2_next
        self.u1 = u1_next

        kill_mask = sum(1 << m for m in range(MONITORS) if kill[m])
        self.discarded += bin(self.drops[0] & kill_mask).count("1")
        self.discarded += bin(self.drops[1] & kill_mask).count("1")
        self.drops = [drop_mask, self.drops[0] & ~kill_mask, self.drops[1] & ~kill_mask]

        self.tap = event if (event is not None and self.init_done) else None
        self.binds_prev = list(binds)
        self.cycle += 1

    def read(self, monitor, entry):
        if entry < KINDS:
            return self.snapshot[monitor][entry]
        return 0

    def idle(self):
        return (self.tap is None and not self.queue and self.u1 is None and
                self.u2 is None and not any(self.drops))
