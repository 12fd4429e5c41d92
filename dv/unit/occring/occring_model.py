"""Cycle model of the ring stops of all slices, from the quota view rules."""

from collections import deque

SLACK = 8
WAIVED_SLACK = 32
DIFF_MAX = 31
COUNT_MASK = 0xFFFF
TESTS = ("rising", "blocked", "waived_blocked", "far")


def waive_margin(num_slices):
    margin = SLACK * (num_slices - 1)
    return 3 * margin + num_slices * (2 * num_slices + 6)


def apply_window(num_slices):
    """Cycles after an apply in which the at ceiling test keeps the extra margin."""
    return 2 * num_slices + 8


class Message:
    __slots__ = ("valid", "origin", "partid", "count", "base")

    def __init__(self, valid, origin, partid, count, base):
        self.valid = valid
        self.origin = origin
        self.partid = partid
        self.count = count
        self.base = base

    def key(self):
        return (self.valid, self.origin, self.partid, self.count, self.base)


class Stop:
    """One slice's stop. State names follow the specification."""

    def __init__(self, slice_id, num_slices, num_partids):
        self.slice_id = slice_id
        self.ns = num_slices
        self.np = num_partids
        self.count = [0] * num_partids
        self.ack = [0] * num_partids
        self.flight = (0, 0)
        self.out = Message(1, slice_id, 0, 0, 0)
        # count last sent per PARTID, the base of the next message for it
        self.last_sent = [0] * num_partids
        # counts received from each other slice: as taken in, and as in the view
        self.received = [[0] * num_partids for _ in range(num_slices)]
        self.in_view = [[0] * num_partids for _ in range(num_slices)]
        self.pending_view = []
        # PARTIDs chosen by the search for this cycle and the next two
        self.best_pipeline = deque([0, 0, 0])
        self.references_used = self.references()
        self.flags = {name: [0] * num_partids for name in
                      ("at_ceiling", "over_ceiling", "over_guarantee", "alloc_blocked", "evict_blocked")}
        # upward tests behind alloc_blocked, the waiver holder and the publish override
        self.tests = {name: [0] * num_partids for name in TESTS}
        self.holder = 0
        self.override = (0, 0)

    def alloc_blocked(self, p):
        if p == self.holder and self.tests["far"][p]:
            return self.tests["waived_blocked"][p]
        return self.tests["blocked"][p]

    def next_holder(self):
        """Holder of the next cycle, from this cycle's tests."""
        if self.tests["rising"][self.holder]:
            return self.holder
        for p in range(self.np):
            if p != self.holder and self.tests["far"][p] and self.tests["rising"][p]:
                return p
        return self.holder

    def published(self):
        partid, count = self.flight
        return [count if p == partid else self.ack[p] for p in range(self.np)]

    def references(self):
        """(A_lo, A_hi) per PARTID from the acknowledged count and the count on the ring."""
        partid, count = self.flight
        low = list(self.ack)
        high = list(self.ack)
        low[partid] = min(low[partid], count)
        high[partid] = max(high[partid], count)
        return low, high

    def view(self):
        return [self.count[p] + sum(self.in_view[t][p] for t in range(self.ns) if t != self.slice_id)
                for p in range(self.np)]

    @staticmethod
    def argmax(counts, published):
        best = 0
        best_value = -1
        for p, (count, sent) in enumerate(zip(counts, published)):
            value = min(abs(count - sent), DIFF_MAX)
            if value > best_value:
                best, best_value = p, value
        return best


class RingModel:
    """All stops. step() takes the inputs of the current cycle and moves to the next."""

    def __init__(self, num_slices, num_partids, total_lines):
        self.ns = num_slices
        self.np = num_partids
        self.margin = SLACK * (num_slices - 1)
        self.total_lines = total_lines
        self.reset()

    def reset(self, guarantee=None, ceiling=None):
        self.cycle = 0
        self.stops = [Stop(s, self.ns, self.np) for s in range(self.ns)]
        self.guarantee = list(guarantee) if guarantee else [0] * self.np
        self.ceiling = list(ceiling) if ceiling else [self.total_lines] * self.np
        # thresholds follow the active values one cycle late, none out of reset
        self.thresholds = None
        self.apply_history = deque([0, 0], maxlen=2)
        self.waive = waive_margin(self.ns)
        self.window = 0

    # Outputs of the current cycle
    def ring_out(self, s):
        return self.stops[s].out

    def flag(self, name, s, p, apply_now=False):
        """Flag output in the current cycle, with cfg_apply of this cycle."""
        if name == "alloc_blocked":
            return self.stops[s].alloc_blocked(p)
        value = self.stops[s].flags[name][p]
        if name in ("over_ceiling", "over_guarantee") and (apply_now or any(self.apply_history)):
            return 0
        return value

    def truth(self, p):
        return sum(stop.count[p] for stop in self.stops)

    def step(self, decisions, apply=False, guarantee=None, ceiling=None):
        """decisions[s] = (inc partid or None, dec partid or None) for this cycle.

        With apply, this is the apply cycle and guarantee and ceiling are the
        active values from the next cycle on.
        """
        thresholds = self.thresholds
        for s, stop in enumerate(self.stops):
            ring_in = self.stops[(s - 1) % self.ns].out
            view = stop.view()
            low, high = stop.references_used

            # Holder and publish override of the next cycle, from this cycle
            holder = stop.next_holder()
            published = stop.published()
            distance = min(abs(stop.count[stop.holder] - published[stop.holder]), DIFF_MAX)
            override = (int(distance > SLACK), stop.holder)

            # Flags of the next cycle
            for p in range(self.np):
                if thresholds is None:
                    at, over_c, over_g, far = 0, 0, 0, 0
                else:
                    at_limit, oc_limit, og_limit, far_limit = thresholds[p]
                    at = int(view[p] >= at_limit)
                    over_g = int(view[p] >= og_limit)
                    over_c = int(over_g and view[p] >= oc_limit)
                    far = int(view[p] <= far_limit)
                stop.flags["at_ceiling"][p] = at
                stop.flags["over_ceiling"][p] = over_c
                stop.flags["over_guarantee"][p] = over_g
                stop.tests["rising"][p] = int(stop.count[p] >= low[p] + 2)
                stop.tests["blocked"][p] = int(stop.count[p] >= low[p] + SLACK - 2)
                stop.tests["waived_blocked"][p] = int(stop.count[p] >= low[p] + WAIVED_SLACK - 2)
                stop.tests["far"][p] = far
                stop.flags["evict_blocked"][p] = int(high[p] >= SLACK - 2 and
                                                     stop.count[p] <= high[p] - (SLACK - 2))

            # Ring: references in use lag the acknowledged and sent counts by one cycle
            stop.references_used = stop.references()
            best = stop.best_pipeline.popleft()
            stop.best_pipeline.append(Stop.argmax(stop.count, published))
            if stop.override[0]:
                best = stop.override[1]
            stop.holder = holder
            stop.override = override

            # Counts that reach the view: taken in one cycle, in the view the next
            for t, p, c in stop.pending_view:
                stop.in_view[t][p] = c
            stop.pending_view = []
            if ring_in.valid and ring_in.origin == s:
                stop.ack[ring_in.partid] = ring_in.count
                new_count = stop.count[best]
                stop.next_out = Message(1, s, best, new_count, stop.last_sent[best])
                stop.last_sent[best] = new_count
                stop.flight = (best, new_count)
            else:
                stop.next_out = Message(ring_in.valid, ring_in.origin, ring_in.partid, ring_in.count, ring_in.base)
                if ring_in.valid:
                    stop.received[ring_in.origin][ring_in.partid] = ring_in.count
                    stop.pending_view.append((ring_in.origin, ring_in.partid, ring_in.count))

            # Count changes, an install and an eviction of one PARTID cancel
            inc, dec = decisions[s] if decisions and decisions[s] else (None, None)
            if inc is not None:
                stop.count[inc] = (stop.count[inc] + 1) & COUNT_MASK
            if dec is not None:
                stop.count[dec] = (stop.count[dec] - 1) & COUNT_MASK

        for stop in self.stops:
            stop.out = stop.next_out

        # Thresholds of the next cycle come from the active values of this one,
        # with the extra at ceiling margin while the apply window runs
        extra = 3 * self.margin if self.window else 0
        self.thresholds = [(max(self.ceiling[p] - 2 - extra, 0), self.ceiling[p] + 3,
                            self.guarantee[p] + self.margin + 3,
                            self.ceiling[p] - self.waive - 2) for p in range(self.np)]
        if apply:
            self.guarantee = list(guarantee)
            self.ceiling = list(ceiling)
            self.window = apply_window(self.ns)
        elif self.window:
            self.window -= 1
        self.apply_history.append(1 if apply else 0)
        self.cycle += 1
