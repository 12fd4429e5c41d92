"""Directed ring stop cases of the waived slack review (W2 and W3)."""

import cocotb

from occring_model import DIFF_MAX, SLACK
from test_occring import make_bench

CEILING_MAX = (1 << 19) - 1


def install(bench, s, p, victim=None):
    """One fill of p in slice s as the flags of the last cycle allow it."""
    flags = bench.flags
    count = bench.model.stops[s].count
    if flags is None:
        return None
    if flags["at_ceiling"][s][p] or flags["alloc_blocked"][s][p]:
        return (p, p) if count[p] else None
    return (p, victim)


def evictable(bench, s, q):
    flags = bench.flags
    if flags is None or bench.model.stops[s].count[q] == 0 or flags["evict_blocked"][s][q]:
        return False
    return bool(flags["over_ceiling"][s][q] or flags["over_guarantee"][s][q])


@cocotb.test()
async def test_holder_beside_partid_at_slack(dut):
    """A waiver holder installing one line a cycle in one slice while the fills evict another
    PARTID as far as its downward slack allows, so that it sits 8 lines from what was sent
    (design review, W2)."""
    bench = await make_bench(dut, seed=21)
    ns, np_ = bench.ns, bench.np
    s = 1
    q, h = 2, 6
    waive = bench.waive
    far_room = 100
    guarantee = [0] * np_
    ceiling = [bench.total] * np_
    ceiling[q] = CEILING_MAX
    ceiling[h] = waive + 2 + far_room
    await bench.step(apply=(guarantee, ceiling))
    await bench.quiet(2 * ns + 12)

    # lines of q in every slice, then quiet until every view is exact
    while bench.model.stops[s].count[q] < 150:
        await bench.step([install(bench, t, q) for t in range(ns)])
    await bench.quiet(bench.settle_cycles())

    sends_before = len(bench.sends[s])
    state = {"override_last": None, "overrides": 0, "changed": 0, "search_holder": 0,
             "q_far": 0, "installs": 0, "first_ceiling": None}
    run = 1500 if ns == 8 else 900
    installed = set()
    for _ in range(run):
        stop = bench.model.stops[s]

        # q stays within the slack of the count last sent for it
        distance = bench.sent[s][q] - stop.count[q]
        if distance > SLACK or distance < -SLACK:
            bench.error("PARTID %d is %d lines from its sent count %d" % (q, distance, bench.sent[s][q]))
        state["q_far"] = max(state["q_far"], distance)

        # far below by more than the two decisions in flight, the holder is never held back
        view = bench.read_outputs()[2][s][h]
        blocked = bench.flags["at_ceiling"][s][h] or bench.flags["alloc_blocked"][s][h]
        if view + 4 + waive <= ceiling[h] and blocked:
            bench.error("holder held back with view %d, ceiling %d" % (view, ceiling[h]))
        if bench.flags["at_ceiling"][s][h] and state["first_ceiling"] is None:
            state["first_ceiling"] = bench.cycle

        decision = install(bench, s, h, q if evictable(bench, s, q) else None)
        if decision in ((h, q), (h, None)):
            state["installs"] += 1
            installed.add(bench.cycle)
        decisions = [None] * ns
        decisions[s] = decision
        sends = len(bench.sends[s])
        await bench.step(decisions)
        if len(bench.sends[s]) == sends:
            continue

        # the send just made, judged from the counts seen at the ports
        k, partid, _ = bench.sends[s][-1]
        if bench.holder_history[k - 1][s] != h:
            state["override_last"] = None
            continue
        last_sent = [0] * np_
        for _, sent_partid, sent_count in bench.sends[s][:-1]:
            last_sent[sent_partid] = sent_count
        recent = bench.count_history[k - 1][s][h]
        override = min(abs(recent - last_sent[h]), DIFF_MAX) > SLACK
        past = bench.count_history[k - 3][s]
        search_values = [min(abs(past[p] - last_sent[p]), DIFF_MAX) for p in range(np_)]
        search = search_values.index(max(search_values))
        if override:
            state["overrides"] += 1
            if state["override_last"]:
                bench.error("override at the sends of cycles %d and %d in a row" % (k - ns, k))
            if search != h:
                state["changed"] += 1
                # one install a cycle since two sends back is 2N - 3 lines at the search
                steady = all(c in installed for c in range(k - 2 * ns, k - 3))
                if ns == 8 and steady:
                    bench.error("send of cycle %d: the override sent the holder, the search chose %d %s" %
                                (k, search, search_values))
        if search == h:
            state["search_holder"] += 1
        state["override_last"] = override

    await bench.quiet(bench.settle_cycles())
    total = sum(stop.count[h] for stop in bench.model.stops)
    order = [partid for _, partid, _ in bench.sends[s][sends_before:]]
    dut._log.info("W2: %d installs, %d sends (%d of the holder, %d of PARTID %d), overrides %d "
                  "(search elsewhere %d), search took the holder %d times, PARTID %d up to %d lines "
                  "away, at ceiling from cycle %s, holder ends at %d lines against ceiling %d",
                  state["installs"], len(order), order.count(h), order.count(q), q, state["overrides"],
                  state["changed"], state["search_holder"], q, state["q_far"], state["first_ceiling"],
                  total, ceiling[h])
    assert state["search_holder"] > 0, "the search never took the holder"
    if ns == 8:
        # in edge a round is 4 cycles, so q and the holder take turns before either is 9 away
        assert state["overrides"] > 0, "the override never fired"
        assert state["q_far"] == SLACK, "PARTID %d never reached 8 lines from its sent count" % q
    assert state["first_ceiling"] is not None, "the holder never reached its ceiling"
    bench.finish()


def ceilings_under_test(bench):
    margin = bench.margin
    waive = bench.waive
    return [0, 64, 3 * margin + 1, 3 * margin + 2, waive + 1, waive + 2, waive + 3]


class CeilingWatch:
    """At ceiling recomputed from the view and active ceiling ports, and the slack of
    PARTIDs that may never be far below their ceilings."""

    def __init__(self, bench, partids):
        self.bench = bench
        self.partids = partids
        self.views = {}
        self.ceilings = {}
        self.apply_cycle = None
        self.at_ceiling_seen = 0
        self.clear_seen = 0
        self.peak = 0
        self.ahead = 0

    def before(self, ceiling_now, apply):
        bench = self.bench
        x = bench.cycle
        flags, counts, views, _ = bench.read_outputs()
        self.views[x] = views
        self.ceilings[x] = list(ceiling_now)
        window = 2 * bench.ns + 10
        if x - 1 in self.views and x - 2 in self.ceilings:
            extra = 0
            if self.apply_cycle is not None and self.apply_cycle + 3 <= x <= self.apply_cycle + window:
                extra = 3 * bench.margin
            for s in range(bench.ns):
                for p in self.partids:
                    expected = int(self.views[x - 1][s][p] + 2 + extra >= self.ceilings[x - 2][p])
                    if flags["at_ceiling"][s][p] != expected:
                        bench.error("slice %d PARTID %d at ceiling %d, expected %d (view %d, ceiling %d, "
                                    "extra %d)" % (s, p, flags["at_ceiling"][s][p], expected,
                                                   self.views[x - 1][s][p], self.ceilings[x - 2][p], extra))
                    self.at_ceiling_seen += expected
                    self.clear_seen += 1 - expected
        if apply:
            self.apply_cycle = x
        self.views.pop(x - 3, None)
        self.ceilings.pop(x - 3, None)

        # a ceiling under the far below bound never gives more than the ordinary slack
        m = bench.model
        for p in self.partids:
            self.peak = max(self.peak, sum(counts[s][p] for s in range(bench.ns)))
            if ceiling_now[p] >= bench.waive + 2:
                continue
            for t in range(bench.ns):
                for s in range(bench.ns):
                    if s != t:
                        ahead = counts[t][p] - m.stops[s].in_view[t][p]
                        self.ahead = max(self.ahead, ahead)
                        if ahead > SLACK:
                            bench.error("slice %d is %d lines of PARTID %d ahead of slice %d, ceiling %d" %
                                        (t, ahead, p, s, ceiling_now[p]))


@cocotb.test()
async def test_small_ceiling_thresholds(dut):
    """Ceilings of 0, 64, 3M + 1, 3M + 2 and W + 1 to W + 3, from reset and across an apply,
    with every slice filling two PARTIDs as fast as the flags allow (design review, W3)."""
    bench = await make_bench(dut, seed=22)
    ns, np_ = bench.ns, bench.np
    partids = (0, 3)
    results = []
    for ceiling_value in ceilings_under_test(bench):
        ceiling = [bench.total] * np_
        for p in partids:
            ceiling[p] = ceiling_value

        # from reset, the ceiling active all along
        bench.guarantee = [0] * np_
        bench.ceiling = list(ceiling)
        bench.ceiling_exempt = set()
        await bench.reset()
        watch = CeilingWatch(bench, partids)
        for cycle in range(300 if ns == 8 else 200):
            watch.before(bench.ceiling, False)
            p = partids[cycle % 2]
            await bench.step([install(bench, s, p) for s in range(ns)])
        settled_peak = watch.peak
        at_ceiling = watch.at_ceiling_seen

        # from empty, the ceiling applied while the fills run, through the window and after it
        bench.ceiling = [bench.total] * np_
        await bench.reset()
        watch = CeilingWatch(bench, partids)
        for _ in range(4):
            watch.before(bench.ceiling, False)
            await bench.step()
        watch.before(bench.ceiling, True)
        await bench.step(apply=([0] * np_, ceiling))
        window_peak = 0
        for cycle in range(2 * ns + 10 + 150):
            watch.before(bench.ceiling, False)
            p = partids[cycle % 2]
            await bench.step([install(bench, s, p) for s in range(ns)])
            if cycle < 2 * ns + 10:
                window_peak = max(window_peak, watch.peak)
        if ceiling_value <= 3 * bench.margin + 2 and window_peak > 3 * ns:
            bench.error("ceiling %d: %d lines in the apply window, more than the 3 per slice of the old flags" %
                        (ceiling_value, window_peak))
        results.append((ceiling_value, settled_peak, at_ceiling, window_peak, watch.peak, watch.ahead))
        if ceiling_value >= 2 and settled_peak < ceiling_value - 2:
            bench.error("ceiling %d: the fills from reset stopped at %d lines" % (ceiling_value, settled_peak))
    dut._log.info("W3: ceiling, peak from reset, at ceiling flags seen, peak in the apply window, peak after "
                  "the apply, most lines ahead of another slice's copy below W + 2: %s (MARGIN %d, "
                  "WAIVE_MARGIN %d)",
                  results, bench.margin, bench.waive)
    bench.finish()


@cocotb.test()
async def test_ring_base_rounds(dut):
    """One PARTID of one slice sent in consecutive rounds while its count rises, then while it
    falls, then in a burst that the waiver holder override publishes. Every base must be the
    count last sent and every view must follow the model (design review, Z1)."""
    bench = await make_bench(dut, seed=25)
    ns = bench.ns
    partid = 3
    sends_before = len(bench.sends[0])
    for cycle in range(40 * ns):
        decisions = [None] * ns
        if cycle % 2 == 0:
            decisions[0] = (partid, None)
        await bench.step(decisions)
    for cycle in range(30 * ns):
        decisions = [None] * ns
        if cycle % 2 == 0 and bench.model.stops[0].count[partid]:
            decisions[0] = (None, partid)
        await bench.step(decisions)
    overrides = bench.coverage["overrides"]
    for _ in range(20 * ns):
        await bench.step([bench.fill(0, partid)] + [None] * (ns - 1))
    await bench.quiet(bench.settle_cycles())
    truth = sum(stop.count[partid] for stop in bench.model.stops)
    _, _, views, _ = bench.read_outputs()
    for s in range(ns):
        if views[s][partid] != truth:
            bench.error("slice %d views PARTID %d at %d after the quiet time, truth %d" %
                        (s, partid, views[s][partid], truth))
    repeats = sum(1 for a, b in zip(bench.sends[0][sends_before:], bench.sends[0][sends_before + 1:])
                  if a[1] == b[1] == partid)
    dut._log.info("slice 0 sent PARTID %d in consecutive rounds %d times, overrides %d", partid, repeats,
                  bench.coverage["overrides"] - overrides)
    assert repeats > 10, "PARTID %d was not sent in consecutive rounds" % partid
    bench.finish()


@cocotb.test()
async def test_guarantee_edge_two_slices(dut):
    """PARTID q sits just over its guarantee plus MARGIN and two slices take its lines in the
    same cycles with flags two decisions old, once plain and once across an apply that raises
    its guarantee. The bench checks after every cycle that no take left q below its
    guarantee."""
    bench = await make_bench(dut, seed=24)
    ns, np_ = bench.ns, bench.np
    q, taker = np_ // 2, 1
    takes = 0
    for raise_guarantee in (False, True):
        guarantee = [0] * np_
        guarantee[q] = 10 * ns
        bench.guarantee = [0] * np_
        bench.ceiling = [bench.total] * np_
        bench.ceiling_exempt = set()
        await bench.reset()
        await bench.step(apply=(guarantee, [bench.total] * np_))
        target = guarantee[q] + bench.margin + 3
        while sum(stop.count[q] for stop in bench.model.stops) < target:
            await bench.step([install(bench, s, q) for s in range(ns)])
        await bench.quiet(bench.settle_cycles())
        for cycle in range(200):
            apply = None
            if raise_guarantee and cycle == 4:
                raised = list(guarantee)
                raised[q] = guarantee[q] + ns
                apply = (raised, [bench.total] * np_)
            decisions = [None] * ns
            for s in (0, 1):
                if evictable(bench, s, q):
                    decisions[s] = (taker, q)
                    takes += 1
            await bench.step(decisions, apply=apply)
    dut._log.info("takes of q: %d, coverage %s", takes, bench.coverage)
    assert takes > 0, "no slice took a line of q"
    bench.finish()
