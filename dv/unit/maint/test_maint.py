"""Maintenance engine against a tagpipe stub that answers as the unit interfaces specify."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

WAYS = 16
IOP_SCRUB, IOP_CLEAN, IOP_INVAL, IOP_CLEAN_INVAL, IOP_RECLAIM = 1, 2, 3, 4, 5
OP_CLEAN, OP_INVAL, OP_CLEAN_INVAL = 1, 2, 3
SCOPE_ALL, SCOPE_RANGE, SCOPE_PARTID, SCOPE_WAY = 0, 1, 2, 3
CMD_IOP = {OP_CLEAN: IOP_CLEAN, OP_INVAL: IOP_INVAL, OP_CLEAN_INVAL: IOP_CLEAN_INVAL}
SETTLE = 3


class Line:
    def __init__(self, tag, owner, dirty, rrpv):
        self.tag, self.owner, self.dirty, self.rrpv = tag, owner, dirty, rrpv


class Bench:
    """Tagpipe stub, the register block's side of the command and the MSHR drain."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.set_w = int(dut.SET_W.value)
        self.sets = 1 << self.set_w
        self.np = 1 << int(dut.PARTID_W.value)
        self.rng = random.Random(seed)
        self.cache = [[None] * WAYS for _ in range(self.sets)]
        self.ceiling = [1 << 20] * self.np
        self.cycle = 0
        self.errors = []
        self.ready_rate = 1.0
        self.retry_rate = 0.0
        self.latency = (5, 5)
        self.op = None
        self.events = []
        self.occ_history = []
        self.drain_until = 0
        self.snap_cycle = None
        self.done_cycles = []
        self.snap_cycles = []
        self.go_cycle = None
        self.busy = False
        self.apply_at = None
        self.reclaim_high = []
        self.cmd = None
        self.cmd_busy_seen = False

    def error(self, text):
        if len(self.errors) < 10:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    def finish(self):
        assert not self.errors, "%d errors, first: %s" % (len(self.errors), self.errors[0])

    # Cache contents
    def line_address(self, set_index, tag):
        return (tag << self.set_w) | set_index

    def fill(self, density=0.6, owners=None, dirty_rate=0.5, tags=64):
        owners = owners if owners is not None else list(range(self.np))
        for set_index in range(self.sets):
            for way in range(WAYS):
                if self.rng.random() < density:
                    self.cache[set_index][way] = Line(self.rng.randrange(tags), self.rng.choice(owners),
                                                      self.rng.random() < dirty_rate, self.rng.randrange(4))
                else:
                    self.cache[set_index][way] = None

    def snapshot(self):
        return [[None if line is None else (line.tag, line.owner, line.dirty, line.rrpv) for line in row]
                for row in self.cache]

    def occupancy(self, partid):
        return sum(1 for row in self.cache for line in row if line is not None and line.owner == partid)

    # Scope from the engine's mt_cmd_* outputs
    def in_scope(self, set_index, way, line, scope):
        op, kind, partid, cmd_way, low, high = scope
        if kind == SCOPE_RANGE:
            return low <= self.line_address(set_index, line.tag) <= high
        if kind == SCOPE_PARTID:
            return line.owner == partid
        if kind == SCOPE_WAY:
            return way == cmd_way
        return True

    def needs(self, iop, set_index, way, scope):
        line = self.cache[set_index][way]
        if line is None:
            return False
        if iop == IOP_SCRUB:
            return True
        if iop == IOP_CLEAN:
            return line.dirty and self.in_scope(set_index, way, line, scope)
        return self.in_scope(set_index, way, line, scope)

    def read_scope(self):
        d = self.dut
        return (int(d.mt_cmd_op.value), int(d.mt_cmd_scope.value), int(d.mt_cmd_partid.value),
                int(d.mt_cmd_way.value), int(d.mt_cmd_lo_line.value), int(d.mt_cmd_hi_line.value))

    def answer(self, iop, set_index, first_way, partid):
        """T4 of one operation: act on at most one line and form the answer."""
        scope = self.read_scope()
        if self.rng.random() < self.retry_rate:
            self.events.append(("retry", iop, set_index, None, self.cycle))
            return 0, 0, 0, 1
        if iop == IOP_RECLAIM:
            ways = [w for w in range(WAYS) if self.cache[set_index][w] is not None
                    and self.cache[set_index][w].owner == partid]
            if not ways:
                return 0, 0, 0, 0
            top = max(self.cache[set_index][w].rrpv for w in ways)
            way = min(w for w in ways if self.cache[set_index][w].rrpv == top)
            line = self.cache[set_index][way]
            self.events.append(("reclaim", partid, set_index, way, self.cycle, line.dirty))
            self.cache[set_index][way] = None
            return 1, 0, 0, 0
        acted_way = None
        for way in range(first_way, WAYS):
            if self.needs(iop, set_index, way, scope):
                acted_way = way
                break
        if acted_way is None:
            return 0, 0, 0, 0
        line = self.cache[set_index][acted_way]
        if iop == IOP_SCRUB:
            self.events.append(("scrub", None, set_index, acted_way, self.cycle))
        else:
            if line.dirty and iop in (IOP_CLEAN, IOP_CLEAN_INVAL):
                self.events.append(("writeback", line.owner, set_index, acted_way, self.cycle))
            if iop == IOP_CLEAN:
                line.dirty = False
            else:
                self.events.append(("inval", line.owner, set_index, acted_way, self.cycle))
                self.cache[set_index][acted_way] = None
        later = [w for w in range(acted_way + 1, WAYS) if self.needs(iop, set_index, w, scope)]
        if later:
            return 1, 1, later[0], 0
        return 1, 0, 0, 0

    # Clocked loop
    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        for name in ("mt_go", "mt_busy", "mt_op", "mt_scope", "mt_partid", "mt_way", "mt_lo_line",
                     "mt_hi_line", "scrub_interval", "mt_iop_ready", "mt_rsp_valid", "mt_rsp_acted",
                     "mt_rsp_more", "mt_rsp_next_way", "mt_rsp_retry", "mt_drained", "mshr_wbb_ok", "act_apply",
                     "q_above_ceiling"):
            getattr(d, name).value = 0
        d.mt_drained.value = 1
        d.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        cocotb.start_soon(self.run())

    async def run(self):
        d = self.dut
        go_pending = None
        while True:
            await FallingEdge(d.clk)
            self.cycle += 1

            # register block side
            d.mt_go.value = 0
            if self.cmd is not None and self.go_cycle is None:
                op, scope, partid, way, low, high = self.cmd
                d.mt_op.value, d.mt_scope.value, d.mt_partid.value = op, scope, partid
                d.mt_way.value, d.mt_lo_line.value, d.mt_hi_line.value = way, low, high
                d.mt_go.value = 1
                d.mt_busy.value = 1
                self.busy = True
                self.go_cycle = self.cycle
            if self.done_cycles and self.busy and self.done_cycles[-1] == self.cycle - 1:
                d.mt_busy.value = 0
                self.busy = False
            d.act_apply.value = 1 if self.apply_at == self.cycle else 0

            # answer at T4
            d.mt_rsp_valid.value = 0
            if self.op is not None and self.op[4] == self.cycle:
                iop, set_index, way, partid, _ = self.op
                acted, more, next_way, retry = self.answer(iop, set_index, way, partid)
                d.mt_rsp_valid.value = 1
                d.mt_rsp_acted.value = acted
                d.mt_rsp_more.value = more
                d.mt_rsp_next_way.value = next_way
                d.mt_rsp_retry.value = retry
                self.op = None
            self.occ_history.append([self.occupancy(p) for p in range(self.np)])

            # flags two cycles behind the counts, ceilings from the third cycle of an apply
            flags = 0
            if len(self.occ_history) >= 3:
                counts = self.occ_history[-3]
                for partid in range(self.np):
                    if counts[partid] > self.ceiling[partid]:
                        flags |= 1 << partid
            d.q_above_ceiling.value = flags
            d.mt_drained.value = 1 if self.cycle > self.drain_until else 0
            d.mt_iop_ready.value = 1 if self.rng.random() < self.ready_rate else 0
            d.mshr_wbb_ok.value = 1 if self.rng.random() < 0.3 else 0

            await Timer(1, unit="ns")
            if int(d.mt_iop_valid.value) and int(d.mt_iop_ready.value):
                if self.op is not None:
                    self.error("operation offered while one is outstanding")
                line = int(d.mt_iop_line.value)
                set_index = line & (self.sets - 1)
                if line >> self.set_w:
                    self.error("operation line 0x%x is not a set address" % line)
                latency = self.rng.randint(*self.latency)
                self.op = (int(d.mt_iop_op.value), set_index, int(d.mt_iop_way.value),
                           int(d.mt_iop_partid.value), self.cycle + latency)
                self.events.append(("issue", self.op[0], set_index, self.op[2], self.cycle, self.op[3]))
            if int(d.mt_snap.value):
                self.snap_cycles.append(self.cycle)
                self.drain_until = self.cycle + self.rng.randint(0, 20)
            if int(d.mt_done.value):
                self.done_cycles.append(self.cycle)
                if not self.snap_cycles or self.cycle < self.snap_cycles[-1] + 2:
                    self.error("mt_done without a snapshot two cycles before it")
                elif self.cycle - 1 <= self.drain_until:
                    self.error("mt_done while the MSHR unit was not drained")
            if int(d.mt_cmd_busy.value):
                self.cmd_busy_seen = True

            # The scope reaches the tagpipe in the cycle of mt_go, with BUSY,
            # and busy falls with BUSY
            if not self.busy and int(d.mt_cmd_busy.value):
                self.error("mt_cmd_busy set while BUSY is clear")
            if self.go_cycle == self.cycle:
                op, scope, partid, way, low, high = self.cmd
                empty = ((scope == SCOPE_PARTID and partid >= self.np)
                         or (scope == SCOPE_RANGE and high < low))
                if int(d.mt_cmd_busy.value) != int(not empty):
                    self.error("mt_cmd_busy %d in the cycle of mt_go, scope %s" % (int(d.mt_cmd_busy.value), self.cmd))
                elif not empty and self.read_scope() != (op, scope, partid, way, low, high):
                    self.error("scope %s in the cycle of mt_go, command %s" % (self.read_scope(), self.cmd))
            self.reclaim_high.append(int(d.mt_reclaim.value))

    async def command(self, op, scope, partid=0, way=0, low=0, high=0, limit=100000):
        """Issue a command like the register block and wait for the slice's done pulse."""
        self.cmd = (op, scope, partid, way, low, high)
        self.go_cycle = None
        self.cmd_busy_seen = False
        done_before = len(self.done_cycles)
        start = self.cycle
        while len(self.done_cycles) == done_before:
            await FallingEdge(self.dut.clk)
            if self.cycle - start > limit:
                raise AssertionError("command did not finish in %d cycles" % limit)
        await FallingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.cmd = None
        return self.done_cycles[-1] - self.go_cycle

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)


def expected_after(bench, before, op, scope):
    """Command outcome on a quiet cache, from the interface document's tables."""
    after = [list(row) for row in before]
    writebacks = set()
    kind, partid, cmd_way, low, high = scope
    for set_index in range(bench.sets):
        for way in range(WAYS):
            entry = before[set_index][way]
            if entry is None:
                continue
            tag, owner, dirty, rrpv = entry
            if kind == SCOPE_RANGE:
                hit = low <= bench.line_address(set_index, tag) <= high
            elif kind == SCOPE_PARTID:
                hit = owner == partid
            elif kind == SCOPE_WAY:
                hit = way == cmd_way
            else:
                hit = True
            if not hit:
                continue
            if dirty and op in (OP_CLEAN, OP_CLEAN_INVAL):
                writebacks.add((set_index, way))
            after[set_index][way] = (tag, owner, False, rrpv) if op == OP_CLEAN else None
    return after, writebacks


async def make_bench(dut, seed_offset=0):
    seed = int(cocotb.RANDOM_SEED) + seed_offset
    bench = Bench(dut, seed)
    await bench.start()
    await bench.cycles(2)
    return bench


async def run_command(bench, op, scope_kind, partid=0, way=0, low=0, high=0):
    before = bench.snapshot()
    first_event = len(bench.events)
    cycles = await bench.command(op, scope_kind, partid, way, low, high)
    after, writebacks = expected_after(bench, before, op, (scope_kind, partid, way, low, high))
    label = "op %d scope %d" % (op, scope_kind)
    if bench.snapshot() != after:
        bench.error("%s: cache after the command differs from the expected outcome" % label)
    events = bench.events[first_event:]
    seen = {(e[2], e[3]) for e in events if e[0] == "writeback"}
    if seen != writebacks:
        bench.error("%s: %d writebacks, expected %d" % (label, len(seen), len(writebacks)))
    visited = {e[2] for e in events if e[0] == "issue" and e[1] == CMD_IOP[op]}
    if visited != set(range(bench.sets)):
        bench.error("%s: the walk skipped sets %s" % (label, sorted(set(range(bench.sets)) - visited)))
    acted = sum(1 for e in events if e[0] in ("writeback", "inval") and not
                (e[0] == "writeback" and op == OP_CLEAN_INVAL))
    if op == OP_CLEAN:
        acted = len(seen)
    return cycles, acted, len(seen)


@cocotb.test()
async def test_command_walks(dut):
    """Every op and scope on a quiet cache, outcome and cycle bound."""
    bench = await make_bench(dut)
    top_line = (64 << bench.set_w) - 1
    cases = [
        (OP_CLEAN, SCOPE_ALL, {}),
        (OP_INVAL, SCOPE_PARTID, {"partid": bench.np - 1}),
        (OP_CLEAN_INVAL, SCOPE_PARTID, {"partid": 2}),
        (OP_CLEAN_INVAL, SCOPE_RANGE, {"low": top_line // 4, "high": top_line // 2}),
        (OP_CLEAN, SCOPE_WAY, {"way": 7}),
        (OP_INVAL, SCOPE_ALL, {}),
    ]
    for op, scope, extra in cases:
        bench.fill(owners=[0, 2, 5 % bench.np, bench.np - 1])
        cycles, acted, written = await run_command(bench, op, scope, **extra)
        dut._log.info("op %d scope %d: %d cycles, %d lines acted on, %d written back",
                      op, scope, cycles, acted, written)
        if not bench.cmd_busy_seen:
            bench.error("mt_cmd_busy never rose for op %d scope %d" % (op, scope))
    bench.finish()


@cocotb.test()
async def test_command_bound(dut):
    """MAINT_DONE within 16 x SETS cycles plus 16 per line written back or invalidated, on a quiet slice."""
    bench = await make_bench(dut, 6)
    for op, density, dirty_rate in ((OP_CLEAN, 0.6, 0.5), (OP_CLEAN_INVAL, 0.6, 1.0),
                                    (OP_INVAL, 0.0, 0.0), (OP_INVAL, 0.6, 0.0)):
        bench.fill(density=density, dirty_rate=dirty_rate)
        cycles, acted, written = await run_command(bench, op, SCOPE_ALL)
        bound = 16 * bench.sets + 16 * acted
        dut._log.info("op %d, %d lines acted on, %d written back: %d cycles, bound %d",
                      op, acted, written, cycles, bound)
        if cycles > bound:
            bench.error("op %d with %d lines acted on took %d cycles, bound %d" % (op, acted, cycles, bound))
    bench.finish()


@cocotb.test()
async def test_command_retries_and_backpressure(dut):
    """Random retries, a slow ready and varying latency change nothing in the outcome."""
    bench = await make_bench(dut, 1)
    bench.retry_rate = 0.2
    bench.ready_rate = 0.5
    bench.latency = (4, 12)
    for op in (OP_CLEAN, OP_CLEAN_INVAL, OP_INVAL):
        bench.fill(density=0.9)
        await run_command(bench, op, SCOPE_PARTID, partid=1)
    if not any(e[0] == "retry" for e in bench.events):
        bench.error("no retry was exercised")
    bench.finish()


@cocotb.test()
async def test_empty_scope(dut):
    """An empty range (and in edge a PARTID of 16 or more) visits no set and still finishes."""
    bench = await make_bench(dut, 2)
    bench.fill()
    cases = [(SCOPE_RANGE, {"low": 100, "high": 99})]
    if bench.np < 32:
        cases.append((SCOPE_PARTID, {"partid": bench.np}))
    for scope, extra in cases:
        before = bench.snapshot()
        first = len(bench.events)
        await bench.command(OP_INVAL, scope, **extra)
        if any(e[0] == "issue" for e in bench.events[first:]):
            bench.error("scope %d with no line sent operations" % scope)
        if bench.cmd_busy_seen:
            bench.error("mt_cmd_busy rose for an empty scope")
        if bench.snapshot() != before:
            bench.error("an empty scope changed the cache")
    bench.finish()


async def reclaim_to(bench, partid, ceiling, quiet=4000):
    bench.ceiling[partid] = ceiling
    bench.apply_at = bench.cycle + 2
    await bench.cycles(8)
    start = bench.cycle
    while bench.reclaim_high[-1]:
        await bench.cycles(1)
        if bench.cycle - start > quiet * 20:
            raise AssertionError("reclaim did not end")
    return bench.cycle - start


@cocotb.test()
async def test_forced_reclaim(dut):
    """A lowered ceiling evicts the PARTID's lines, set by set, and stops at the ceiling."""
    bench = await make_bench(dut, 3)
    partid = bench.np - 2
    bench.fill(density=0.5, owners=[0, partid])
    others = [bench.occupancy(p) for p in range(bench.np)]
    start_occ = bench.occupancy(partid)
    target = start_occ - 40
    first = len(bench.events)
    cycles = await reclaim_to(bench, partid, target)
    occ = bench.occupancy(partid)
    dut._log.info("reclaim %d -> %d lines (ceiling %d) in %d cycles", start_occ, occ, target, cycles)
    if not target - 3 <= occ <= target:
        bench.error("occupancy %d after reclaim, ceiling %d" % (occ, target))
    evicted = [e for e in bench.events[first:] if e[0] == "reclaim"]
    if any(e[1] != partid for e in evicted):
        bench.error("reclaim evicted another PARTID's line")
    sets = [e[2] for e in bench.events[first:] if e[0] == "issue" and e[1] == IOP_RECLAIM]
    if sets and sets[0] != 0:
        bench.error("first reclaim after reset started at set %d" % sets[0])
    if any(b != (a + 1) % bench.sets for a, b in zip(sets, sets[1:]) if a != b):
        bench.error("reclaim walk is not in set order")
    for p in range(bench.np):
        if p != partid and bench.occupancy(p) != others[p]:
            bench.error("PARTID %d lost lines in the reclaim of %d" % (p, partid))
    bound = 16 * bench.sets + 16 * (start_occ - occ)
    if cycles > bound:
        bench.error("reclaim took %d cycles, bound %d" % (cycles, bound))

    # The next reclaim continues where this one stopped
    last_set = sets[-1]
    first = len(bench.events)
    await reclaim_to(bench, partid, target - 10)
    sets = [e[2] for e in bench.events[first:] if e[0] == "issue" and e[1] == IOP_RECLAIM]
    if not sets or sets[0] != (last_set + 1) % bench.sets:
        bench.error("second reclaim started at set %s, expected %d" % (sets[:1], (last_set + 1) % bench.sets))
    occ = bench.occupancy(partid)
    if not target - 13 <= occ <= target - 10:
        bench.error("occupancy %d after the second reclaim, ceiling %d" % (occ, target - 10))

    # An apply that leaves every view at or under its ceiling starts nothing
    first = len(bench.events)
    bench.apply_at = bench.cycle + 2
    await bench.cycles(40)
    if any(bench.reclaim_high[-40:]) or any(e[0] == "issue" for e in bench.events[first:]):
        bench.error("an apply without a view above its ceiling started a reclaim")
    bench.finish()


@cocotb.test()
async def test_scrubber_steps(dut):
    """Steps at the interval, every valid line of a set, sets in order, resume after off."""
    bench = await make_bench(dut, 4)
    bench.fill(density=0.7)
    interval = 150
    dut.scrub_interval.value = interval
    first = len(bench.events)
    await bench.cycles(interval * (bench.sets + 3))
    dut.scrub_interval.value = 0
    await bench.cycles(200)
    off_mark = len(bench.events)
    await bench.cycles(400)
    if any(e[0] == "issue" for e in bench.events[off_mark:]):
        bench.error("scrub operations while the interval is 0")
    events = bench.events[first:off_mark]
    issues = [e for e in events if e[0] == "issue"]
    starts = []
    for index, event in enumerate(issues):
        if event[3] == 0:
            starts.append((event[4], event[2]))
    order = [s for _, s in starts]
    expected = [index % bench.sets for index in range(len(order))]
    if order != expected:
        bench.error("scrub steps visited sets %s" % order[:8])
    gaps = [b - a for (a, _), (b, _) in zip(starts, starts[1:])]
    if gaps and min(gaps) < interval:
        bench.error("two scrub steps started %d cycles apart, interval %d" % (min(gaps), interval))
    if starts and starts[0][0] - 8 < interval - 8:
        bench.error("first step %d cycles after the interval was set" % starts[0][0])
    scrubbed = {(e[2], e[3]) for e in events if e[0] == "scrub"}
    valid = {(s, w) for s in range(bench.sets) for w in range(WAYS) if bench.cache[s][w] is not None}
    if not valid <= scrubbed:
        bench.error("%d valid lines were not scrubbed in a full pass" % len(valid - scrubbed))
    dut._log.info("%d scrub steps, gaps %d to %d cycles", len(starts), min(gaps), max(gaps))

    # Off and on again resumes after the last set checked
    last_set = order[-1]
    mark = len(bench.events)
    dut.scrub_interval.value = 20
    await bench.cycles(300)
    resumed = [e[2] for e in bench.events[mark:] if e[0] == "issue" and e[3] == 0]
    if not resumed or resumed[0] != (last_set + 1) % bench.sets:
        bench.error("scrubber resumed at set %s, expected %d" % (resumed[:1], (last_set + 1) % bench.sets))

    # A short interval: the next step waits for the previous one to end
    steps = [e for e in bench.events[mark:] if e[0] == "issue"]
    for a, b in zip(steps, steps[1:]):
        if b[3] == 0 and a[2] == b[2] and a[3] != 0:
            bench.error("a step restarted its own set")
    dut.scrub_interval.value = 0
    await bench.cycles(100)
    bench.finish()


@cocotb.test()
async def test_walkers_together(dut):
    """A command, a reclaim and the scrubber share the one operation, all finish correctly."""
    bench = await make_bench(dut, 5)
    bench.retry_rate = 0.05
    bench.ready_rate = 0.7
    bench.latency = (5, 9)
    partid = 1
    bench.fill(density=0.8, owners=[0, partid, 3])
    dut.scrub_interval.value = 30
    target = bench.occupancy(partid) - 25
    bench.ceiling[partid] = target
    bench.apply_at = bench.cycle + 3
    await bench.cycles(2)
    cmd_partid = 3
    before = bench.snapshot()
    await bench.command(OP_CLEAN_INVAL, SCOPE_PARTID, partid=cmd_partid)
    if any(line is not None and line.owner == cmd_partid for row in bench.cache for line in row):
        bench.error("lines of PARTID %d left after clean and invalidate" % cmd_partid)
    written = {(e[2], e[3]) for e in bench.events if e[0] == "writeback"}
    dirty = {(s, w) for s in range(bench.sets) for w in range(WAYS)
             if before[s][w] is not None and before[s][w][1] == cmd_partid and before[s][w][2]}
    if written != dirty:
        bench.error("%d writebacks, expected %d" % (len(written), len(dirty)))
    start = bench.cycle
    while bench.reclaim_high[-1] and bench.cycle - start < 100000:
        await bench.cycles(1)
    occ = bench.occupancy(partid)
    if not target - 3 <= occ <= target:
        bench.error("occupancy %d after reclaim beside traffic, ceiling %d" % (occ, target))
    owners = {e[0] for e in bench.events if e[0] == "issue"}
    kinds = {e[1] for e in bench.events if e[0] == "issue"}
    for kind in (IOP_CLEAN_INVAL, IOP_RECLAIM, IOP_SCRUB):
        if kind not in kinds:
            bench.error("no operation of kind %d was sent" % kind)
    del owners
    dut.scrub_interval.value = 0
    await bench.cycles(200)
    bench.finish()
