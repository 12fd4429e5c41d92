"""Partition controller decisions, bit for bit."""

from dataclasses import dataclass, field

SIXTEENTHS = 16
NUM_MONITORS = 8
MONITOR_ENTRIES = 18
MISS_ENTRY = 16
MAX_ROUND = 8
LINES_PER_SIXTEENTH = 16384
TOTAL_LINES = SIXTEENTHS * LINES_PER_SIXTEENTH
SAMPLING_SHIFT = 14
ONE = 0x10000
THR_MAX = 0xFFFFFF
WORD_MAX = 0xFFFFFFFF
COUNTER_MAX = 0xFFFFFFFF
CYCLES_MAX = (1 << 56) - 1

# Controller register layout (srv)
PCTL_CTRL = 0x00200
PCTL_MARGIN = 0x00204
PCTL_BASE_CPI = 0x00208
PCTL_MISS_PENALTY = 0x0020C
PCTL_STATUS = 0x00210
PCTL_FAIR_SPEEDUP = 0x00214
PCTL_QOS = 0x00218
PCTL_SCHEDULE = 0x0021C
PCTL_CYCLES = 0x00220
PCTL_QOS_LIMIT = 0x00224
PCTL_TENANT_BASE = 0x00240
PCTL_ALLOC_BASE = 0x00300
PCTL_ALLOC_POSITION_STRIDE = 0x20
PART_CFG_BASE = 0x01000
PART_STRIDE = 0x20
PART_GUARANTEE = 0x00
PART_CEILING = 0x04

RESET_VALUES = {
    PCTL_CTRL: 16 << 8,
    PCTL_MARGIN: 0x0CCD,
    PCTL_BASE_CPI: 0x0100,
    PCTL_MISS_PENALTY: 200,
    PCTL_QOS_LIMIT: 0x0CCC,
}

CTRL_ENABLE = 1 << 0
CTRL_EPOCHS_LSB = 8

STATUS_BUSY = 1 << 0
STATUS_VALID = 1 << 1
STATUS_SHORT = 1 << 2
STATUS_ABORTED = 1 << 3
STATUS_REJECTED = 1 << 4
STATUS_TENANTS_LSB = 8
STATUS_DECISIONS_LSB = 16


def divide(dividend, divisor):
    """The controller's divider: floor, or all ones for a zero divisor or a quotient past 32 bits."""
    assert 0 <= dividend < 1 << 64 and 0 <= divisor < 1 << 32
    if divisor == 0 or dividend >> 32 >= divisor:
        return WORD_MAX
    return dividend // divisor


def restoring_divide(dividend, divisor):
    """Bit-serial restoring division with the same early exits, used to cross-check divide()."""
    if divisor == 0 or dividend >> 32 >= divisor:
        return WORD_MAX
    remainder = dividend >> 32
    quotient = 0
    for bit in range(31, -1, -1):
        remainder = (remainder << 1) | ((dividend >> bit) & 1)
        trial = remainder - divisor
        if trial >= 0:
            remainder = trial
            quotient |= 1 << bit
    return quotient


def signed32(value):
    value &= WORD_MAX
    return value - (1 << 32) if value & 0x80000000 else value


def part_address(partid, offset):
    return PART_CFG_BASE + partid * PART_STRIDE + offset


@dataclass
class Settings:
    margin: int = RESET_VALUES[PCTL_MARGIN]
    cpi: int = RESET_VALUES[PCTL_BASE_CPI]
    penalty: int = RESET_VALUES[PCTL_MISS_PENALTY]
    qos_limit: int = RESET_VALUES[PCTL_QOS_LIMIT]


@dataclass
class Tenant:
    monitor: int
    partid: int
    instructions: int
    weight: int
    misses: list
    thr: list = field(default_factory=list)
    baseline: int = 0
    guarantee: int = 0
    expand: int = 0
    shrink: int = 0

    @property
    def supplier(self):
        return self.expand == self.guarantee


@dataclass
class Round:
    """M partitioned positions followed by N - M sharing epochs."""

    partitions: list
    sharing: int

    @property
    def m(self):
        return len(self.partitions)

    @property
    def n(self):
        return len(self.partitions) + self.sharing


@dataclass
class Score:
    fair_speedup: int
    qos: int
    speedups: list

    def meets_limit(self, limit):
        return self.qos >= -limit

    @property
    def meets_qos_figure(self):
        return 20 * self.qos >= -ONE


@dataclass
class Decision:
    short: bool
    tenants: list
    thrashing: list = field(default_factory=list)
    passes: int = 0
    partitions: list = field(default_factory=list)
    expanded: list = field(default_factory=list)
    sharing: list = field(default_factory=list)
    primary: Round = None
    candidates: list = field(default_factory=list)
    chosen: Round = None
    score: Score = None

    @property
    def count(self):
        return len(self.tenants)

    def positions(self):
        """Allocation and sharing flag of every position of the chosen round."""
        if self.short:
            return []
        return ([(list(a), False) for a in self.chosen.partitions]
                + [(list(self.sharing), True)] * self.chosen.sharing)

    def update_words(self, position):
        """Shadow writes of one position's update, in issue order."""
        allocation, sharing = self.positions()[position]
        words = []
        for index, tenant in enumerate(self.tenants):
            if sharing:
                guarantee = tenant.guarantee * LINES_PER_SIXTEENTH
                ceiling = TOTAL_LINES
            else:
                guarantee = ceiling = allocation[index] * LINES_PER_SIXTEENTH
            words.append((part_address(tenant.partid, PART_GUARANTEE), guarantee))
            words.append((part_address(tenant.partid, PART_CEILING), ceiling))
        return words

    def registers(self, decisions=1, position=0):
        """Every result register as read right after the decision, keyed by address."""
        values = {}
        status = STATUS_VALID | (self.count << STATUS_TENANTS_LSB) | ((decisions & 0xFFFF) << STATUS_DECISIONS_LSB)
        if self.short:
            status |= STATUS_SHORT
        values[PCTL_STATUS] = status
        for monitor in range(NUM_MONITORS):
            values[PCTL_TENANT_BASE + 4 * monitor] = 0
            for q in range(MAX_ROUND):
                values[PCTL_ALLOC_BASE + PCTL_ALLOC_POSITION_STRIDE * q + 4 * monitor] = 0
        if self.short:
            values[PCTL_FAIR_SPEEDUP] = 0
            values[PCTL_QOS] = 0
            values[PCTL_SCHEDULE] = 0
            return values

        values[PCTL_FAIR_SPEEDUP] = self.score.fair_speedup
        values[PCTL_QOS] = self.score.qos & WORD_MAX
        expanded_bits = sum(1 << self.tenants[t].monitor for t in self.expanded)
        thrashing_bits = sum(1 << self.tenants[t].monitor for t in self.thrashing)
        values[PCTL_SCHEDULE] = (self.chosen.m | (self.chosen.n << 4) | (position << 8)
                                 | (expanded_bits << 16) | (thrashing_bits << 24))
        for tenant in self.tenants:
            values[PCTL_TENANT_BASE + 4 * tenant.monitor] = (
                tenant.guarantee | (tenant.expand << 8) | (tenant.shrink << 16) | (1 << 24)
                | (int(tenant.supplier) << 25))
        for q, (allocation, sharing) in enumerate(self.positions()):
            for index, tenant in enumerate(self.tenants):
                address = PCTL_ALLOC_BASE + PCTL_ALLOC_POSITION_STRIDE * q + 4 * tenant.monitor
                values[address] = allocation[index] | (int(sharing) << 8)
        return values


# Steps 1 and 2

def tenant_monitors(bindings):
    """Monitors that contribute a tenant, from (enable, partid) per monitor."""
    chosen = []
    seen = set()
    for monitor, (enable, partid) in enumerate(bindings):
        if enable and partid not in seen:
            seen.add(partid)
            chosen.append((monitor, partid))
    return chosen


def miss_curve(slice_counters):
    """misses(0..16) from every slice's entries 0 to 16 of one monitor."""
    hits = [sum(counters[d] for counters in slice_counters) for d in range(SIXTEENTHS)]
    misses = [0] * (SIXTEENTHS + 1)
    misses[SIXTEENTHS] = sum(counters[MISS_ENTRY] for counters in slice_counters)
    for k in range(SIXTEENTHS - 1, -1, -1):
        misses[k] = misses[k + 1] + hits[k]
    return misses


def throughput(misses, instructions, settings):
    cycles = []
    for k in range(SIXTEENTHS + 1):
        sampled = min(misses[k], COUNTER_MAX)
        cycles.append(min(CYCLES_MAX, instructions * settings.cpi + (sampled * settings.penalty << SAMPLING_SHIFT)))
    shift = max(0, cycles[0].bit_length() - 32)
    dividend = (instructions << 24) >> shift
    return [min(THR_MAX, divide(dividend, c >> shift)) for c in cycles]


# Step 3

def capacities(tenant, equal_share):
    thr = tenant.thr
    tenant.baseline = thr[equal_share]
    tenant.guarantee = next(k for k in range(SIXTEENTHS + 1) if thr[k] >= tenant.baseline)
    tenant.expand = next(k for k in range(SIXTEENTHS + 1) if thr[k] == thr[SIXTEENTHS])
    tenant.shrink = next(k for k in range(equal_share + 1)
                         if thr[tenant.expand] + thr[k] >= 2 * tenant.baseline)


# Step 4

def thrashing_test(tenants, settings):
    candidates = [t for t, tenant in enumerate(tenants) if not tenant.supplier]
    fixed = [t for t, tenant in enumerate(tenants) if tenant.supplier]
    passes = 0
    while candidates:
        passes += 1
        count = len(candidates)
        fixed_sum = sum(tenants[t].guarantee for t in fixed)
        shrink_sum = sum(tenants[t].shrink for t in candidates)
        failed = []
        for t in candidates:
            tenant = tenants[t]
            avail = SIXTEENTHS - fixed_sum - (shrink_sum - tenant.shrink)
            x = min(tenant.expand, avail)
            gain = tenant.thr[x] - tenant.baseline
            loss = (count - 1) * (tenant.baseline - tenant.thr[tenant.shrink])
            slack = (settings.margin * tenant.baseline) >> 16
            if not gain > loss + slack:
                failed.append(t)
        if not failed:
            break
        candidates = [t for t in candidates if t not in failed]
        fixed = sorted(fixed + failed)
    return candidates, passes


# Step 5

def build_partitions(tenants, thrashing):
    count = len(tenants)
    partitions = []
    for owner in thrashing:
        allocation = [tenant.shrink if t in thrashing else tenant.guarantee for t, tenant in enumerate(tenants)]
        spare = SIXTEENTHS - sum(allocation)
        for step in range(count):
            t = (owner + step) % count
            take = min(spare, max(0, tenants[t].expand - allocation[t]))
            allocation[t] += take
            spare -= take
        allocation[owner] += spare
        partitions.append(allocation)
    return partitions


def expanded_tenants(tenants, thrashing, partitions):
    expanded = []
    for t, tenant in enumerate(tenants):
        if t in thrashing:
            expanded.append(t)
        elif not tenant.supplier and any(p[t] >= tenant.expand for p in partitions):
            expanded.append(t)
    return expanded


# Step 6

def primary_round(tenants, thrashing, partitions, expanded):
    count = len(tenants)
    if not thrashing:
        return Round([], 1)
    expanded_weight = sum(tenants[t].weight for t in expanded)
    total_weight = sum(tenant.weight for tenant in tenants)
    m = divide(2 * count * expanded_weight + total_weight, 2 * total_weight)
    if m == 0:
        return Round([], 1)

    held = [0] * len(partitions)
    order = []
    for _ in range(m):
        best = 0
        for p in range(1, len(partitions)):
            weight_p = tenants[thrashing[p]].weight
            weight_best = tenants[thrashing[best]].weight
            if weight_p * (held[best] + 1) > weight_best * (held[p] + 1):
                best = p
        held[best] += 1
        order.append(list(partitions[best]))
    return Round(order, count - m)


def sharing_estimate(tenants):
    estimate = [tenant.guarantee for tenant in tenants]
    spare = SIXTEENTHS - sum(estimate)
    while spare > 0:
        best = None
        for t, tenant in enumerate(tenants):
            if estimate[t] >= SIXTEENTHS:
                continue
            for n in range(1, min(SIXTEENTHS - estimate[t], spare) + 1):
                gain = tenant.misses[estimate[t]] - tenant.misses[estimate[t] + n]
                if best is None or gain * best[2] > best[1] * n:
                    best = (t, gain, n)
        t, _, n = best
        estimate[t] += n
        spare -= n
    return estimate


# Step 7

def score_round(tenants, partitions, sharing_epochs, sharing):
    length = len(partitions) + sharing_epochs
    epochs = [list(p) for p in partitions] + [sharing] * sharing_epochs
    speedups = []
    total = 0
    qos = 0
    for t, tenant in enumerate(tenants):
        summed = sum(tenant.thr[a[t]] for a in epochs)
        if tenant.baseline == 0:
            speedup = ONE
        else:
            speedup = min(THR_MAX, divide(summed << 16, length * tenant.baseline))
        speedups.append(speedup)
        total += divide(1 << 32, speedup)
        qos += min(0, speedup - ONE)
    fair = divide(len(tenants) << 32, min(WORD_MAX, total))
    return Score(fair, qos, speedups)


def wide_set(tenants):
    return [t for t, tenant in enumerate(tenants) if not tenant.supplier]


def candidate_rounds(primary, wide):
    """Step 7 candidates in scoring order."""
    rounds = [primary, Round([], 1)]
    if primary.m > 0:
        rounds.append(Round(primary.partitions, 0))
        if primary.m < MAX_ROUND:
            rounds.append(Round(primary.partitions, min(primary.m, MAX_ROUND - primary.m)))
    for partition in wide:
        rounds.append(Round([partition], 3))
    if wide:
        rounds.append(Round(wide, 0))
        if len(wide) < MAX_ROUND:
            rounds.append(Round(wide, min(len(wide), MAX_ROUND - len(wide))))
    return rounds


def choose_round(tenants, rounds, sharing, qos_limit):
    scored = [(r, score_round(tenants, r.partitions, r.sharing, sharing)) for r in rounds]
    chosen = None
    for r, score in scored:
        if score.meets_limit(qos_limit) and (chosen is None or score.fair_speedup > chosen[1].fair_speedup):
            chosen = (r, score)
    # sharing alone always has QoS 0
    assert chosen is not None
    return chosen, scored


def plan_with(tenants, thrashing, sharing, qos_limit):
    """Steps 5 to 7 for a given thrashing set."""
    partitions = build_partitions(tenants, thrashing)
    expanded = expanded_tenants(tenants, thrashing, partitions)
    primary = primary_round(tenants, thrashing, partitions, expanded)
    everyone = wide_set(tenants)
    wide = build_partitions(tenants, everyone) if everyone != list(thrashing) else partitions
    rounds = candidate_rounds(primary, wide)
    chosen, scored = choose_round(tenants, rounds, sharing, qos_limit)
    return partitions, expanded, primary, chosen, scored


def build_tenants(bindings, slice_counters, instructions, weights, settings):
    """Tenants with curves and capacities.

    slice_counters[m] is a list of per-slice entry lists for monitor m,
    instructions and weights are indexed by PARTID.
    """
    tenants = []
    for monitor, partid in tenant_monitors(bindings):
        weight = weights[partid] & 0xFF
        tenant = Tenant(monitor, partid, instructions[partid] & WORD_MAX, weight or 1,
                        miss_curve(slice_counters[monitor]))
        tenant.thr = throughput(tenant.misses, tenant.instructions, settings)
        tenants.append(tenant)
    if 4 <= len(tenants) <= NUM_MONITORS:
        equal_share = SIXTEENTHS // len(tenants)
        for tenant in tenants:
            capacities(tenant, equal_share)
    return tenants


def decide(bindings, slice_counters, instructions, weights, settings=None):
    settings = settings or Settings()
    tenants = build_tenants(bindings, slice_counters, instructions, weights, settings)
    if len(tenants) < 4:
        return Decision(True, tenants)

    thrashing, passes = thrashing_test(tenants, settings)
    sharing = sharing_estimate(tenants)
    partitions, expanded, primary, chosen, scored = plan_with(tenants, thrashing, sharing, settings.qos_limit)
    return Decision(False, tenants, thrashing, passes, partitions, expanded, sharing, primary,
                    scored, chosen[0], chosen[1])
