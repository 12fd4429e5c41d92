"""Ring stops of all slices against the cycle model and the quota bounds."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from occring_model import DIFF_MAX, SLACK, WAIVED_SLACK, RingModel, waive_margin

FLAGS = ("at_ceiling", "over_ceiling", "over_guarantee", "alloc_blocked", "evict_blocked")
PORTS = {"at_ceiling": "q_at_ceiling", "over_ceiling": "q_over_ceiling",
         "over_guarantee": "q_over_guarantee", "alloc_blocked": "q_alloc_blocked",
         "evict_blocked": "q_evict_blocked"}
SLICE_LINES = 96


def bits(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Bench:
    """Plays the tagpipes of all slices and checks every output in every cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.ns = int(dut.NUM_SLICES.value)
        self.pw = int(dut.PARTID_W.value)
        self.np = 1 << self.pw
        self.total = self.ns * SLICE_LINES
        self.margin = SLACK * (self.ns - 1)
        self.model = RingModel(self.ns, self.np, self.total)
        self.rng = random.Random(seed)
        self.errors = []
        self.cycle = 0
        self.guarantee = [0] * self.np
        self.ceiling = [self.total] * self.np
        self.flags = None
        self.forced = False
        self.ceiling_exempt = set()
        # publish rule, from what is seen at the ports
        self.sent = [[0] * self.np for _ in range(self.ns)]
        self.count_history = []
        self.holder_history = []
        self.last_messages = None
        self.sends = [[] for _ in range(self.ns)]
        self.waive = waive_margin(self.ns)
        # cycle of the last waiver hold of each (slice, PARTID)
        self.held = {}
        self.coverage = {name: 0 for name in FLAGS}
        self.coverage["takes"] = 0
        self.coverage["apply_masked"] = 0
        self.coverage["choices"] = 0
        self.coverage["ties"] = 0
        self.coverage["overrides"] = 0
        self.coverage["waived"] = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    def finish(self):
        assert not self.errors, "%d mismatches, first: %s" % (len(self.errors), self.errors[0])

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive([None] * self.ns, False)
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        self.drive([None] * self.ns, False)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset(self.guarantee, self.ceiling)
        self.sent = [[0] * self.np for _ in range(self.ns)]
        self.count_history = []
        self.holder_history = []
        self.held = {}
        self.last_messages = None
        self.flags = None
        self.forced = False

    def drive(self, decisions, apply):
        dut = self.dut
        inc_valid = inc_partid = dec_valid = dec_partid = 0
        for s, decision in enumerate(decisions):
            if not decision:
                continue
            inc, dec = decision
            if inc is not None:
                inc_valid |= 1 << s
                inc_partid |= inc << (s * self.pw)
            if dec is not None:
                dec_valid |= 1 << s
                dec_partid |= dec << (s * self.pw)
        dut.occ_inc_valid.value = inc_valid
        dut.occ_inc_partid.value = inc_partid
        dut.occ_dec_valid.value = dec_valid
        dut.occ_dec_partid.value = dec_partid
        dut.cfg_apply.value = int(apply)
        guarantee = ceiling = 0
        for p in range(self.np):
            guarantee |= self.guarantee[p] << (19 * p)
            ceiling |= self.ceiling[p] << (19 * p)
        dut.act_guarantee.value = guarantee
        dut.act_ceiling.value = ceiling

    def read_outputs(self):
        dut = self.dut
        out = {name: getattr(dut, port).value.to_unsigned() for name, port in PORTS.items()}
        occupancy = dut.occupancy.value.to_unsigned()
        view = dut.view.value.to_unsigned()
        ring = (dut.ring_valid.value.to_unsigned(), dut.ring_origin.value.to_unsigned(),
                dut.ring_partid.value.to_unsigned(), dut.ring_count.value.to_unsigned(),
                dut.ring_base.value.to_unsigned())
        flags = {name: [[bits(out[name], s * self.np + p, 1) for p in range(self.np)]
                        for s in range(self.ns)] for name in FLAGS}
        counts = [[bits(occupancy, s * self.np + p, 16) for p in range(self.np)] for s in range(self.ns)]
        views = [[bits(view, s * self.np + p, 19) for p in range(self.np)] for s in range(self.ns)]
        messages = [(bits(ring[0], s, 1), bits(ring[1], s, 3), bits(ring[2], s, self.pw), bits(ring[3], s, 16),
                     bits(ring[4], s, 16)) for s in range(self.ns)]
        return flags, counts, views, messages

    def compare(self, apply):
        m = self.model
        flags, counts, views, messages = self.read_outputs()
        for s in range(self.ns):
            stop = m.stops[s]
            if counts[s] != stop.count:
                self.error("slice %d counts %s, model %s" % (s, counts[s], stop.count))
            expected_view = stop.view()
            if views[s] != expected_view:
                self.error("slice %d views %s, model %s" % (s, views[s], expected_view))
            if messages[s] != stop.out.key():
                self.error("slice %d ring out %s, model %s" % (s, messages[s], stop.out.key()))
            for name in FLAGS:
                expected = [m.flag(name, s, p, apply) for p in range(self.np)]
                if flags[name][s] != expected:
                    self.error("slice %d %s %s, model %s" % (s, name, flags[name][s], expected))
                self.coverage[name] += sum(flags[name][s])
        if apply or any(m.apply_history):
            self.coverage["apply_masked"] += sum(sum(stop.flags["over_guarantee"]) for stop in m.stops)
        return flags, counts, views, messages

    def check_publish(self, counts, messages):
        """A message sent in cycle x shows at the ring output in x + 1."""
        self.count_history.append(counts)
        self.holder_history.append([stop.holder for stop in self.model.stops])
        previous = self.last_messages
        self.last_messages = messages
        if previous is None:
            return
        for s in range(self.ns):
            ring_in = previous[(s - 1) % self.ns]
            if not (ring_in[0] and ring_in[1] == s):
                continue
            send_cycle = self.model.cycle - 1
            _, origin, partid, count, base = messages[s]
            if send_cycle >= 3:
                past = self.count_history[send_cycle - 3][s]
                distance = [min(abs(past[p] - self.sent[s][p]), DIFF_MAX) for p in range(self.np)]
                expected = distance.index(max(distance))
                if sum(1 for value in distance if value) > 1:
                    self.coverage["choices"] += 1
                if max(distance) and distance.count(max(distance)) > 1:
                    self.coverage["ties"] += 1

                # the waiver holder of the cycle before goes first once it is 9 or more away
                holder = self.holder_history[send_cycle - 1][s]
                recent = self.count_history[send_cycle - 1][s][holder]
                if min(abs(recent - self.sent[s][holder]), DIFF_MAX) > SLACK:
                    if expected != holder:
                        self.coverage["overrides"] += 1
                    expected = holder
            else:
                expected = 0
            if origin != s or partid != expected:
                self.error("slice %d sent PARTID %d, expected %d" % (s, partid, expected))
            if count != self.count_history[send_cycle][s][partid]:
                self.error("slice %d sent count %d, its count was %d" %
                           (s, count, self.count_history[send_cycle][s][partid]))
            # the base is the count last sent for the PARTID, which every other slice took in
            if base != self.sent[s][partid]:
                self.error("slice %d sent PARTID %d with base %d, last sent %d" %
                           (s, partid, base, self.sent[s][partid]))
            self.sent[s][partid] = count
            self.sends[s].append((send_cycle, partid, count))

    def check_bounds(self, counts, views):
        m = self.model
        truth = [sum(counts[s][p] for s in range(self.ns)) for p in range(self.np)]
        for p in range(self.np):
            if truth[p] <= self.ceiling[p]:
                self.ceiling_exempt.discard(p)
            if p not in self.ceiling_exempt and truth[p] > self.ceiling[p] + self.margin:
                self.error("PARTID %d holds %d lines, ceiling %d" % (p, truth[p], self.ceiling[p]))
            if self.forced:
                continue
            for s in range(self.ns):
                if views[s][p] - truth[p] > self.margin or truth[p] - views[s][p] > 4 * self.margin:
                    self.error("slice %d views PARTID %d at %d, truth %d" % (s, p, views[s][p], truth[p]))
                for t in range(self.ns):
                    if t == s:
                        continue
                    ahead = counts[t][p] - m.stops[s].in_view[t][p]
                    # only a PARTID that held the waiver lately may be more than the slack ahead
                    limit = WAIVED_SLACK if self.cycle - self.held.get((t, p), -10**9) <= 4 * self.ns else SLACK
                    if ahead > limit or -ahead > SLACK:
                        self.error("slice %d uses %d for slice %d PARTID %d, count %d" %
                                   (s, m.stops[s].in_view[t][p], t, p, counts[t][p]))
                    if ahead > SLACK:
                        self.coverage["waived"] += 1
        for t, stop in enumerate(m.stops):
            self.held[(t, stop.holder)] = self.cycle
        return truth

    async def step(self, decisions=None, apply=None):
        """One cycle: drive, compare, advance. apply is (guarantee, ceiling)."""
        decisions = decisions or [None] * self.ns
        self.drive(decisions, apply is not None)
        await Timer(1, unit="ns")
        flags, counts, views, messages = self.compare(apply is not None)
        self.check_publish(counts, messages)
        before = self.check_bounds(counts, views)
        self.flags = flags
        if apply is not None:
            guarantee, ceiling = apply
            self.model.step(decisions, True, guarantee, ceiling)
        else:
            self.model.step(decisions)

        # the guarantee rule, with every take of the cycle counted
        after = list(before)
        for decision in decisions:
            if decision:
                inc, dec = decision
                if inc is not None:
                    after[inc] += 1
                if dec is not None:
                    after[dec] -= 1
        for decision in decisions:
            if decision and decision[0] is not None and decision[1] is not None and decision[0] != decision[1]:
                q = decision[1]
                self.coverage["takes"] += 1
                if not self.forced and after[q] < self.guarantee[q]:
                    self.error("PARTID %d taken down to %d, guarantee %d" % (q, after[q], self.guarantee[q]))
        if apply is not None:
            old_ceiling = self.ceiling
            self.guarantee, self.ceiling = list(apply[0]), list(apply[1])
            for p in range(self.np):
                if self.ceiling[p] < old_ceiling[p] and after[p] > self.ceiling[p]:
                    self.ceiling_exempt.add(p)
        self.cycle += 1
        await FallingEdge(self.dut.clk)

    # Tagpipe stand-in: one fill decision per slice from the flags of the last cycle
    def fill(self, s, p):
        flags = self.flags
        count = self.model.stops[s].count
        if flags is None:
            return None
        if flags["at_ceiling"][s][p] or flags["alloc_blocked"][s][p]:
            if count[p] and self.rng.random() < 0.7:
                return (p, p)
            return None
        free = SLICE_LINES - sum(count)
        if free > 0 and self.rng.random() < free / SLICE_LINES + 0.2:
            return (p, None)
        for name in ("over_ceiling", "over_guarantee"):
            owners = [q for q in range(self.np) if flags[name][s][q] and not flags["evict_blocked"][s][q]
                      and count[q] > 0]
            if owners:
                return (p, self.rng.choice(owners))
        if count[p]:
            return (p, p)
        return None

    def traffic(self, requesters, rate=0.6):
        decisions = []
        for s in range(self.ns):
            choice = requesters(s) if self.rng.random() < rate else None
            decisions.append(self.fill(s, choice) if choice is not None else None)
        return decisions

    async def quiet(self, cycles):
        for _ in range(cycles):
            await self.step()

    def settle_cycles(self):
        return (self.np + 2) * self.ns


async def make_bench(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


@cocotb.test()
async def test_ring_timing(dut):
    """Idle rotation, then one line published and arriving in each view on time."""
    bench = await make_bench(dut)
    ns = bench.ns
    for x in range(3 * ns):
        _, _, _, messages = bench.read_outputs()
        for s in range(ns):
            if messages[s] != (1, (s - x) % ns, 0, 0, 0):
                bench.error("idle ring slice %d carries %s" % (s, messages[s]))
        await bench.step()

    # slice 0 installs one line of PARTID 3 in cycle c
    c = bench.cycle
    await bench.step([(3, None)] + [None] * (ns - 1))
    send = c + 4
    while send % ns != ns - 1:
        send += 1
    while bench.cycle <= send + 2 * ns:
        _, counts, views, messages = bench.read_outputs()
        x = bench.cycle
        if x == send + 1 and messages[0] != (1, 0, 3, 1, 0):
            bench.error("slice 0 sent %s, expected PARTID 3 count 1" % (messages[0],))
        for s in range(1, ns):
            expected = 1 if x >= send + s + 2 else 0
            if views[s][3] != expected:
                bench.error("slice %d view of PARTID 3 is %d at cycle %d" % (s, views[s][3], x))
        if views[0][3] != 1:
            bench.error("slice 0 view of its own line is %d" % views[0][3])
        await bench.step()
    bench.finish()


@cocotb.test()
async def test_publish_order(dut):
    """Largest difference first in either direction, lowest PARTID on ties."""
    bench = await make_bench(dut, seed=2)
    ns, np_ = bench.ns, bench.np

    # grow a spread of counts slowly enough to stay inside the slack
    for _ in range(40 * ns):
        await bench.step(bench.traffic(lambda s: bench.rng.randrange(np_), rate=0.3))
    await bench.quiet(bench.settle_cycles())

    # then move one slice's counts by hand, in one burst, and watch its sends
    s = 1
    plan = {2 % np_: 3, 5 % np_: 4, 7 % np_: 4}
    counts = bench.model.stops[s].count
    largest = max((p for p in range(np_) if p not in plan), key=lambda p: counts[p])
    plan[largest] = -min(6, counts[largest])
    moves = []
    for p, step in plan.items():
        moves += [(p, step > 0)] * abs(step)
    bench.forced = True
    for p, up in moves:
        decisions = [None] * ns
        decisions[s] = (p, None) if up else (None, p)
        await bench.step(decisions)
    first = len(bench.sends[s])
    await bench.quiet(bench.settle_cycles())
    order = [partid for _, partid, _ in bench.sends[s][first:]]
    dut._log.info("slice %d sends after the burst: %s, coverage %s", s, order[:8], bench.coverage)
    assert bench.coverage["choices"] > 0 and bench.coverage["ties"] > 0
    bench.forced = False
    bench.finish()


@cocotb.test()
async def test_slack_up(dut):
    """One slice allocating every cycle stays within the slack of what it sent."""
    bench = await make_bench(dut, seed=3)
    ns = bench.ns

    # a ceiling that the slice's own lines can bring within the waiver margin
    ceiling = [bench.total] * bench.np
    ceiling[4 % bench.np] = bench.total // 2
    await bench.step(apply=([0] * bench.np, ceiling))
    blocked = 0
    for _ in range(60 * ns):
        decisions = [None] * ns
        decisions[0] = bench.fill(0, 4 % bench.np)
        if bench.flags and bench.flags["alloc_blocked"][0][4 % bench.np]:
            blocked += 1
        await bench.step(decisions)
    dut._log.info("upward slack used in %d cycles", blocked)
    assert blocked > 0, "the upward slack was never used"
    bench.finish()


@cocotb.test()
async def test_waiver_burst(dut):
    """A burst of one PARTID into one slice far below its ceiling is never held back."""
    bench = await make_bench(dut, seed=11)
    ns = bench.ns
    partid = 3 % bench.np
    await bench.quiet(2 * ns)
    blocked = 0
    for _ in range(80):
        decisions = [None] * ns
        if bench.flags["alloc_blocked"][0][partid] or bench.flags["at_ceiling"][0][partid]:
            blocked += 1
        decisions[0] = (partid, None)
        await bench.step(decisions)
    await bench.quiet(bench.settle_cycles())
    dut._log.info("burst of 80: held back in %d cycles, coverage %s", blocked, bench.coverage)
    assert blocked == 0, "the burst was held back in %d cycles far below its ceiling" % blocked
    assert bench.coverage["waived"] > 0, "the burst never used the waived slack"
    bench.finish()


@cocotb.test()
async def test_waiver_handover(dut):
    """Bursts of two PARTIDs in turn in one slice, with other traffic on every slice."""
    bench = await make_bench(dut, seed=12)
    ns, np_ = bench.ns, bench.np
    first, second = 4 % np_, 6 % np_
    holders = set()
    for round_index in range(8):
        partid = first if round_index % 2 == 0 else second
        for _ in range(3 * ns):
            decisions = bench.traffic(lambda s: bench.rng.randrange(np_), rate=0.2)
            decisions[0] = bench.fill(0, partid)
            await bench.step(decisions)
            holders.add(bench.model.stops[0].holder)
        await bench.quiet(3 * ns)
    dut._log.info("slice 0 holders %s, coverage %s", sorted(holders), bench.coverage)
    assert {first, second} <= holders, "the waiver did not move between the two PARTIDs"
    bench.finish()


@cocotb.test()
async def test_waiver_race_to_ceiling(dut):
    """Every slice fills one PARTID every cycle from empty to its ceiling and past."""
    bench = await make_bench(dut, seed=13)
    ns = bench.ns
    partid = 2 % bench.np
    ceiling = [bench.total] * bench.np
    ceiling[partid] = bench.total - bench.margin - 2 * ns
    await bench.step(apply=([0] * bench.np, ceiling))
    await bench.quiet(2 * ns)
    peak = 0
    for _ in range(4 * SLICE_LINES):
        await bench.step([bench.fill(s, partid) for s in range(ns)])
        peak = max(peak, sum(stop.count[partid] for stop in bench.model.stops))
    dut._log.info("peak %d against ceiling %d, margin %d, waiver margin %d, coverage %s",
                  peak, ceiling[partid], bench.margin, bench.waive, bench.coverage)
    assert bench.coverage["waived"] > 0, "no slice used the waived slack"
    assert peak >= ceiling[partid] - 2, "the PARTID never reached its ceiling"
    bench.finish()


@cocotb.test()
async def test_waiver_apply_lowers(dut):
    """A ceiling lowered to just above the occupancy while every slice uses the waiver."""
    bench = await make_bench(dut, seed=14)
    ns = bench.ns
    partid = 5 % bench.np
    results = []
    for lead in (4, 8, 12, 16, 20):
        bench.guarantee = [0] * bench.np
        bench.ceiling = [bench.total] * bench.np
        bench.ceiling_exempt = set()
        await bench.reset()
        await bench.quiet(2 * ns)
        for _ in range(lead):
            await bench.step([bench.fill(s, partid) for s in range(ns)])
        truth = sum(stop.count[partid] for stop in bench.model.stops)
        ceiling = [bench.total] * bench.np
        ceiling[partid] = truth + ns
        await bench.step([bench.fill(s, partid) for s in range(ns)], apply=([0] * bench.np, ceiling))
        peak = 0
        for _ in range(6 * ns):
            await bench.step([bench.fill(s, partid) for s in range(ns)])
            peak = max(peak, sum(stop.count[partid] for stop in bench.model.stops))
        results.append((lead, ceiling[partid], peak))
    dut._log.info("lead, new ceiling, peak: %s, coverage %s", results, bench.coverage)
    assert bench.coverage["waived"] > 0, "no slice used the waived slack before the apply"
    bench.finish()


@cocotb.test()
async def test_slack_down(dut):
    """Evictions of one owner as fast as the flags allow stay within the slack."""
    bench = await make_bench(dut, seed=4)
    ns, np_ = bench.ns, bench.np
    victim, taker = 1, 2
    for _ in range(40 * ns):
        await bench.step(bench.traffic(lambda s: victim if s == 0 else None, rate=0.4))
    await bench.quiet(bench.settle_cycles())
    blocked = 0
    for _ in range(40 * ns):
        decisions = [None] * ns
        decisions[0] = bench.fill(0, taker)
        if bench.flags["evict_blocked"][0][victim]:
            blocked += 1
        await bench.step(decisions)
    dut._log.info("downward slack used in %d cycles, %d takes", blocked, bench.coverage["takes"])
    assert blocked > 0, "the downward slack was never used"
    assert bench.coverage["takes"] > 0
    del np_
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears counts, views and the ring, and traffic resumes."""
    bench = await make_bench(dut, seed=5)
    np_ = bench.np
    for _ in range(300):
        await bench.step(bench.traffic(lambda s: bench.rng.randrange(np_)))
    await bench.reset(cycles=2)
    _, counts, views, messages = bench.read_outputs()
    for s in range(bench.ns):
        if any(counts[s]) or any(views[s]) or messages[s] != (1, s, 0, 0, 0):
            bench.error("slice %d not cleared by reset" % s)
    # a decision in the first cycle after reset
    await bench.step(bench.traffic(lambda s: 0, rate=1.0))
    for _ in range(300):
        await bench.step(bench.traffic(lambda s: bench.rng.randrange(np_)))
    bench.finish()


def random_config(bench, demand):
    guarantee = [0] * bench.np
    ceiling = [bench.total] * bench.np
    for p in demand:
        ceiling[p] = bench.rng.randrange(bench.margin, bench.total // 2)
        guarantee[p] = bench.rng.randrange(0, ceiling[p] // 2 + 1)
    return guarantee, ceiling


@cocotb.test()
async def test_apply_mid_traffic(dut):
    """Guarantees and ceilings change under traffic, with the bounds checked every cycle."""
    bench = await make_bench(dut, seed=6)
    tenants = [1, 2, 3, 5 % bench.np]
    for round_index in range(12):
        config = random_config(bench, tenants)
        await bench.step(bench.traffic(lambda s: bench.rng.choice(tenants)), apply=config)
        for _ in range(bench.rng.randrange(20, 120)):
            skew = round_index % 3
            pick = (lambda s: bench.rng.choice(tenants)) if skew == 0 else \
                (lambda s: tenants[0] if s == 0 else bench.rng.choice(tenants))
            await bench.step(bench.traffic(pick, rate=0.8))
    dut._log.info("coverage %s", bench.coverage)
    assert bench.coverage["apply_masked"] > 0 or bench.coverage["over_guarantee"] > 0
    bench.finish()


@cocotb.test()
async def test_apply_message_in_flight(dut):
    """An apply while counts are on the ring leaves the messages and views alone."""
    bench = await make_bench(dut, seed=7)
    ns = bench.ns
    for _ in range(6):
        await bench.step([bench.fill(s, 2) for s in range(ns)])
    # apply while slice 0's message, carrying a count, is one hop out
    while True:
        _, _, _, messages = bench.read_outputs()
        if messages[1][1] == 0 and messages[1][3] != 0:
            break
        await bench.step([bench.fill(s, 2) for s in range(ns)])
    carried = messages[1]
    guarantee = [0] * bench.np
    ceiling = [bench.total] * bench.np
    guarantee[2] = 40
    ceiling[2] = 50
    await bench.step(apply=(guarantee, ceiling))
    _, _, _, messages = bench.read_outputs()
    if messages[2] != carried:
        bench.error("message %s became %s across the apply" % (carried, messages[2]))
    await bench.quiet(bench.settle_cycles())
    bench.finish()


@cocotb.test()
async def test_random_quota(dut):
    """Skewed tenants over their ceilings on every slice, bounds checked every cycle."""
    bench = await make_bench(dut, seed=8)
    tenants = list(range(min(6, bench.np)))
    guarantee = [0] * bench.np
    ceiling = [bench.total] * bench.np
    for p in tenants:
        ceiling[p] = bench.total // 6
        guarantee[p] = bench.total // 12
    await bench.step(apply=(guarantee, ceiling))
    for cycle in range(3000):
        phase = (cycle // 500) % 3
        if phase == 0:
            pick = lambda s: bench.rng.choice(tenants)
        elif phase == 1:
            pick = lambda s: tenants[s % 2] if bench.rng.random() < 0.8 else bench.rng.choice(tenants)
        else:
            pick = lambda s: tenants[0] if s == 0 else None
        await bench.step(bench.traffic(pick, rate=0.9))
    dut._log.info("coverage %s", bench.coverage)
    assert bench.coverage["takes"] > 0 and bench.coverage["at_ceiling"] > 0
    bench.finish()


@cocotb.test()
async def test_settle(dut):
    """Once counts stop moving, every view is exact within the stated time."""
    bench = await make_bench(dut, seed=9)
    np_ = bench.np
    for _ in range(500):
        await bench.step(bench.traffic(lambda s: bench.rng.randrange(np_), rate=0.9))
    await bench.quiet(bench.settle_cycles())
    _, counts, views, _ = bench.read_outputs()
    for p in range(np_):
        truth = sum(counts[s][p] for s in range(bench.ns))
        for s in range(bench.ns):
            if views[s][p] != truth:
                bench.error("slice %d views PARTID %d at %d after settling, truth %d" % (s, p, views[s][p], truth))
    bench.finish()


@cocotb.test()
async def test_error_invalidation(dut):
    """Invalidations that ignore the slack widen the bounds only until published."""
    bench = await make_bench(dut, seed=10)
    ns = bench.ns
    for _ in range(30 * ns):
        await bench.step(bench.traffic(lambda s: 1, rate=0.5))
    await bench.quiet(bench.settle_cycles())
    bench.forced = True
    for _ in range(SLACK + 4):
        decisions = [None] * ns
        decisions[0] = (None, 1)
        await bench.step(decisions)
    await bench.quiet(bench.settle_cycles())
    bench.forced = False
    for _ in range(100):
        await bench.step(bench.traffic(lambda s: 1, rate=0.5))
    bench.finish()
