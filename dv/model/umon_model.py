"""Utility monitors: sampled sets, partial tags, shadow stacks and snapshots."""

from .variant import ADDR_W

MONITORS = 8
DEPTH = 16
SAMPLED_SETS = 32
PARTIAL_W = 10
ENTRIES = 18
COUNTER_MAX = 0xFFFFFFFF


def sampled_set(variant, set_index):
    """Sampled-set number j of a set, or None when the set is not sampled."""
    low = set_index & 0x1F
    high = set_index >> (variant.set_w - 5)
    middle = (set_index >> 5) & ((1 << (variant.set_w - 10)) - 1)
    if low == high and middle == 0:
        return low
    return None


def partial_tag(variant, addr):
    tag = addr >> (6 + variant.set_w)
    width = ADDR_W - 6 - variant.set_w
    mask = (1 << PARTIAL_W) - 1
    folded = 0
    for lsb in range(0, width, PARTIAL_W):
        folded ^= (tag >> lsb) & mask
    return folded


class Monitor:
    def __init__(self):
        self.enable = False
        self.partid = 0
        self.stacks = [[] for _ in range(SAMPLED_SETS)]
        self.counters = [0] * ENTRIES
        self.snapshot = [0] * ENTRIES

    def restart(self):
        self.stacks = [[] for _ in range(SAMPLED_SETS)]

    def count(self, entry):
        self.counters[entry] = min(COUNTER_MAX, self.counters[entry] + 1)

    def sample(self, number, tag):
        stack = self.stacks[number]
        if tag in stack:
            position = stack.index(tag)
            stack.pop(position)
            self.count(position)
        else:
            if len(stack) == DEPTH:
                stack.pop()
            self.count(DEPTH)
        stack.insert(0, tag)


class SliceMonitors:
    """The eight monitors of one slice."""

    def __init__(self, variant):
        self.variant = variant
        self.monitors = [Monitor() for _ in range(MONITORS)]

    def bind(self, bindings):
        """Active bindings (enable, partid) applied at an epoch boundary."""
        for monitor, (enable, partid) in zip(self.monitors, bindings):
            if (monitor.enable, monitor.partid) != (bool(enable), partid):
                monitor.enable = bool(enable)
                monitor.partid = partid
                monitor.restart()

    def access(self, addr, partid):
        """A demand access accepted at the serialization point."""
        number = sampled_set(self.variant, (addr >> 6) & (self.variant.sets - 1))
        if number is None:
            return
        tag = partial_tag(self.variant, addr)
        for monitor in self.monitors:
            if monitor.enable and monitor.partid == partid:
                monitor.sample(number, tag)

    def boundary(self):
        for monitor in self.monitors:
            monitor.snapshot = list(monitor.counters)
            monitor.counters = [0] * ENTRIES


class MonitorModel:
    def __init__(self, variant):
        self.variant = variant
        self.slices = [SliceMonitors(variant) for _ in range(variant.num_slices)]

    def bind(self, bindings):
        for slice_monitors in self.slices:
            slice_monitors.bind(bindings)

    def access(self, slice_index, addr, partid):
        """A demand burst accepted by slice slice_index, in the order the slice decides them."""
        self.slices[slice_index].access(addr, partid)

    def boundary(self):
        for slice_monitors in self.slices:
            slice_monitors.boundary()

    def snapshot(self, slice_index, monitor):
        return list(self.slices[slice_index].monitors[monitor].snapshot)

    def summed(self, monitor):
        return [sum(self.slices[s].monitors[monitor].snapshot[k] for s in range(self.variant.num_slices))
                for k in range(ENTRIES)]

    def miss_curve(self, monitor):
        """Sampled misses with k sixteenths, k = 0 to 16, from the summed snapshots."""
        summed = self.summed(monitor)
        return [summed[DEPTH] + sum(summed[k:DEPTH]) for k in range(DEPTH + 1)]
