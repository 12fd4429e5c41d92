"""Token buckets and round-robin of the memory port, as the interface document states them."""

ONE = 1 << 16
RESET_BURST = 16


def fields(word):
    """UNLIMITED, BURST and RATE of a FILL_BW or WB_BW word."""
    return bool(word >> 31 & 1), word >> 16 & 0xFF, word & 0xFFFF


def bw_word(rate, burst, unlimited=False):
    return (int(unlimited) << 31) | (burst << 16) | rate


class Bucket:
    def __init__(self):
        self.level = RESET_BURST * ONE

    def ready(self, word):
        unlimited, _, _ = fields(word)
        return unlimited or self.level >= ONE

    def step(self, word, charged):
        unlimited, burst, rate = fields(word)
        if unlimited:
            self.level = burst * ONE
            return
        if charged:
            assert self.level >= ONE, "model charged a bucket without a token"
        self.level = min(self.level - (ONE if charged else 0) + rate, burst * ONE)


class RoundRobin:
    """The search starts after the PARTID granted last, at 0 after reset."""

    def __init__(self, count):
        self.count = count
        self.start = 0

    def pick(self, requests):
        for offset in range(self.count):
            partid = (self.start + offset) % self.count
            if requests >> partid & 1:
                return partid
        return None

    def granted(self, partid):
        self.start = (partid + 1) % self.count


class Direction:
    def __init__(self, count):
        self.count = count
        self.buckets = [Bucket() for _ in range(count)]
        self.arbiter = RoundRobin(count)

    def tokens(self, words):
        mask = 0
        for partid, bucket in enumerate(self.buckets):
            if bucket.ready(words[partid]):
                mask |= 1 << partid
        return mask

    def end_cycle(self, words, taken, charged):
        if taken is not None:
            self.arbiter.granted(taken)
        for partid, bucket in enumerate(self.buckets):
            bucket.step(words[partid], charged and partid == taken)


class RegulatorModel:
    """Predicts each take of one slice's egress, cycle by cycle."""

    def __init__(self, count):
        self.count = count
        self.reads = Direction(count)
        self.writes = Direction(count)
        self.unregulated = [0] * count
        self.token_writes = [0] * count
        self.held = 0

    def read_requests(self, inputs):
        return inputs["mr_pending"] & self.reads.tokens(inputs["fill_bw"])

    def write_requests(self, inputs):
        """Requests and whether they are the urgent set.

        The PARTID granted in the cycle before is left out, because its taken
        record still shows as pending. It still counts for urgent-only mode,
        so nothing is granted while it alone is urgent.
        """
        pending = inputs["mw_pending"] & ~self.held
        if inputs["mw_pending"] & inputs["mw_urgent"]:
            return pending & inputs["mw_urgent"], True
        return pending & self.writes.tokens(inputs["wb_bw"]), False

    def expected_read(self, inputs):
        return self.reads.arbiter.pick(self.read_requests(inputs))

    def expected_write(self, inputs):
        requests, _ = self.write_requests(inputs)
        return self.writes.arbiter.pick(requests)

    def end_cycle(self, inputs, read_take, write_take):
        _, urgent = self.write_requests(inputs)
        if write_take is not None:
            if urgent:
                self.unregulated[write_take] += 1
            else:
                self.token_writes[write_take] += 1
        self.reads.end_cycle(inputs["fill_bw"], read_take, True)
        self.writes.end_cycle(inputs["wb_bw"], write_take, not urgent)
        self.held = 0 if write_take is None else 1 << write_take
