"""Token-bucket regulators on memory reads and writes."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import TestFailure, run  # noqa: E402
from dv.model.llc_model import OP_CLEAN, SCOPE_PARTID, MaintCommand  # noqa: E402

ONE = 1 << 16


def report(bench, text):
    bench.log.info(text)
    print(text)


def bandwidth(rate, burst):
    """FILL_BW or WB_BW word for a rate in lines a cycle."""
    return (burst << 16) | max(1, round(rate * ONE))


def rate_of(word):
    return (word & 0xFFFF) / ONE


def burst_of(word):
    return (word >> 16) & 0xFF


async def set_config(bench, **partids):
    await bench.set_epoch(64)
    for key, fields in partids.items():
        await bench.configure(int(key[1:]), **fields)
    status = await bench.commit()
    bench.expect(status & bench.regs.COMMIT_APPLIED, f"configuration not applied, COMMIT {status:#x}")


def reads_between(bench, slice_index, partid, start, end):
    return sum(1 for (s, _, p, c) in bench.memory_reads if s == slice_index and p == partid and start <= c < end)


def writes_between(bench, slice_index, partid, start, end):
    return sum(1 for w in bench.memory_writes if w["slice"] == slice_index and w["partid"] == partid
               and start <= w["cycle"] < end)


def check_rate(bench, what, count, word, window, saturated=True, writes=False):
    """At most r x W + b + 1 reads (r x W + b + 4 writes) with a token in W
    cycles, and at least r x W - 2 when the PARTID has a line waiting all the
    time (the regulator bounds)."""
    rate = rate_of(word)
    burst = burst_of(word)
    expected = rate * window
    extra = 4 if writes else 1
    report(bench, f"{what}: {count} lines in {window} cycles, {count / window:.4f} a cycle, "
                  f"programmed {rate:.4f} with burst {burst}")
    bench.expect(count <= expected + burst + extra, f"{what}: {count} lines in {window} cycles, more than "
                                                    f"{expected:.1f} + {burst} + {extra}")
    if saturated:
        bench.expect(count >= expected - 2, f"{what}: {count} lines in {window} cycles, fewer than "
                                            f"{expected:.1f} - 2")


async def misses(bench, slice_index, partid, ids, stop, first_set=0, sets=256, first_tag=100):
    """Read misses to fresh lines from several IDs until stop is set."""
    port = bench.ports[slice_index]

    async def worker(ident):
        count = 0
        while not stop:
            addr = bench.address(slice_index, first_set + count % sets, first_tag + ident + 40 * (count // sets))
            await port.read(addr, 64, arid=ident, partid=partid)
            count += 1

    return [cocotb.start_soon(worker(ident)) for ident in ids]


async def dirty_lines(bench, slice_index, partid, ids, stop, first_set=0, sets=16, first_tag=2000, period=0):
    """Whole-line writes to fresh lines of a few sets, so every install evicts a dirty line.
    With a period, each writer starts one write every period cycles at most."""
    port = bench.ports[slice_index]

    async def worker(ident):
        count = 0
        while not stop:
            begin = bench.cycle()
            addr = bench.address(slice_index, first_set + count % sets, first_tag + ident + 40 * (count // sets))
            await port.write(addr, bench.random_bytes(64), awid=ident, partid=partid)
            count += 1
            if period and bench.cycle() - begin < period:
                await bench.cycles(period - (bench.cycle() - begin))

    return [cocotb.start_soon(worker(ident)) for ident in ids]


async def counters(bench, slice_index, partids, name):
    return {p: await bench.mapped_counter(slice_index, p, name) for p in partids}


def bucket_floor(word, issues, start, end):
    """Cycles of [start, end) in which the bucket of a PARTID was surely full.

    The level is modelled from 0 at start with the observed issues, each charged a
    few cycles before its AR handshake, which gives a lower bound of the real
    level. A full bucket throws tokens away, which the lower bound of the
    regulator assumes never happens."""
    rate = word & 0xFFFF
    burst = burst_of(word) << 16
    taken = {}
    for cycle in issues:
        taken[cycle - 4] = taken.get(cycle - 4, 0) + 1
    level = 0
    full = 0
    for cycle in range(start, end):
        level = max(0, min(level - (taken.get(cycle, 0) << 16) + rate, burst))
        if level >= burst:
            full += 1
    return full


# Three tenants, each with its own read and write rate, all saturating
async def three_rates(bench):
    fill = {1: bandwidth(1 / 10, 4), 2: bandwidth(1 / 20, 4), 3: bandwidth(1 / 40, 4)}
    writeback = {1: bandwidth(1 / 16, 4), 2: bandwidth(1 / 32, 4), 3: bandwidth(1 / 64, 4)}
    await set_config(bench, **{f"p{p}": dict(fill_bw=fill[p], wb_bw=writeback[p], mshr=(16 << 8),
                                            ceiling=64 * bench.variant.num_slices)
                               for p in fill})
    bench.memory[0].set_latency(read=(40, 60), write=(20, 30))

    # A read round trip is about 90 cycles here, so a PARTID needs more than
    # rate x 90 reads in flight to keep one waiting for a token. Each reader has
    # one read in flight, and the 30 ARIDs stay within the 32 slots.
    readers = {1: 16, 2: 8, 3: 6}

    # Dirty evictions faster than the write rates fill the writeback buffer, and
    # then every fill waits for a credit and no read waits at the AR. The two
    # writers of a PARTID together make 0.8 of its write rate.
    period = {p: round(2 / (0.8 * rate_of(writeback[p]))) for p in writeback}
    stop = []
    tasks = []
    first_id = 0
    for k, partid in enumerate(fill):
        tasks += await misses(bench, 0, partid, range(first_id, first_id + readers[partid]), stop,
                              first_set=256 * k)
        first_id += readers[partid]
        tasks += await dirty_lines(bench, 0, partid, range(40 + 2 * k, 42 + 2 * k), stop,
                                   first_set=800 + 16 * k, period=period[partid])
    await bench.cycles(1000)
    unregulated = await counters(bench, 0, fill, "UNREGULATED")
    start = bench.cycle()
    await bench.cycles(4000)
    end = bench.cycle()
    for partid in fill:
        issues = [c for (s, _, p, c) in bench.memory_reads if s == 0 and p == partid]
        full = bucket_floor(fill[partid], issues, start, end)
        bench.expect(full == 0, f"PARTID {partid}: read bucket full in {full} cycles, so it had no read "
                                f"waiting and the lower bound does not apply")
    unregulated_end = await counters(bench, 0, fill, "UNREGULATED")
    stop.append(True)
    for task in tasks:
        await task
    window = end - start
    for partid in fill:
        check_rate(bench, f"PARTID {partid} reads", reads_between(bench, 0, partid, start, end),
                   fill[partid], window)

        # The writers stay below the write rate, so only the upper bound applies.
        # The egress unit tests compare every take with a bucket model.
        written = writes_between(bench, 0, partid, start, end)
        bypassed = unregulated_end[partid] - unregulated[partid]
        check_rate(bench, f"PARTID {partid} writes with a token ({bypassed} more without)",
                   max(0, written - bypassed), writeback[partid], window, saturated=False,
                   writes=True)
        bench.expect(bypassed == 0, f"PARTID {partid}: {bypassed} writes without a token, the writeback "
                                    f"buffer filled")


@cocotb.test()
async def test_regulator_three_rates(dut):
    await run(dut, three_rates, budget=60000)


# A full bucket after a pause, then the steady rate
async def burst_after_idle(bench):
    word = bandwidth(1 / 50, 8)
    await set_config(bench, p1=dict(fill_bw=word))
    bench.memory[0].set_latency(read=(30, 30), write=(20, 20))
    await bench.cycles(1000)
    start = bench.cycle()
    events = [bench.ports[0].start_read(bench.address(0, 300 + k, 5), 64, arid=k % 16, partid=1)
              for k in range(24)]
    for event in events:
        await event.wait()
    issued = sorted(c for (s, _, p, c) in bench.memory_reads if s == 0 and p == 1 and c >= start)
    bench.expect(len(issued) == 24, f"{len(issued)} of 24 reads reached memory")
    if len(issued) < 24:
        return
    burst_span = issued[7] - issued[0]
    report(bench, f"burst: first 8 reads within {burst_span} cycles, then {issued[-1] - issued[7]} cycles "
                  f"for 16 more (about {16 * 50} at the rate)")
    for k, cycle in enumerate(issued):
        allowed = (cycle - issued[0] + 1) / 50 + 8 + 1
        bench.expect(k + 1 <= allowed, f"read {k + 1} at {cycle - issued[0]} cycles after the first, "
                                       f"more than {allowed:.1f} tokens")

    # the bucket is empty after the burst, and the reads still waiting go at the rate
    steady = issued[-1] - issued[8] + 1
    bench.expect(16 >= steady / 50 - 2, f"16 reads after the burst took {steady} cycles, slower than "
                                        f"one line every 50")


@cocotb.test()
async def test_regulator_burst(dut):
    await run(dut, burst_after_idle, budget=30000)


# A new rate and a smaller burst at a COMMIT in mid-traffic
async def rate_change_at_commit(bench):
    fast, slow = bandwidth(1 / 10, 16), bandwidth(1 / 40, 2)
    await set_config(bench, p1=dict(fill_bw=fast))
    await bench.set_epoch(300)
    bench.memory[0].set_latency(read=(40, 40), write=(20, 20))
    stop = []
    tasks = await misses(bench, 0, 1, range(8), stop)
    await bench.cycles(800)
    before = bench.cycle()
    await bench.cycles(1500)
    go = bench.cycle()
    check_rate(bench, "before the COMMIT", reads_between(bench, 0, 1, before, go), fast, go - before)

    # the bucket is clipped to the new burst at the apply
    await bench.configure(1, fill_bw=slow)
    await bench.commit()
    applied = bench.cycle()
    await bench.cycles(2000)
    end = bench.cycle()
    stop.append(True)
    for task in tasks:
        await task
    check_rate(bench, "after the apply", reads_between(bench, 0, 1, applied, end), slow, end - applied)
    between = reads_between(bench, 0, 1, go, applied)
    bench.expect(between <= 16 + (applied - go) / 10 + 1, f"{between} reads between GO and the apply")


@cocotb.test()
async def test_regulator_rate_change(dut):
    await run(dut, rate_change_at_commit, budget=40000)


# Writeback buffer full while the write rate is the smallest legal one
async def writeback_buffer_full(bench):
    # RATE 0 with UNLIMITED clear is rejected, so 1/65536 line a cycle stands for zero.
    word = (1 << 16) | 1
    configured = bench.cycle()
    await set_config(bench, p1=dict(wb_bw=word, ceiling=16 * bench.variant.num_slices))
    bench.memory[0].set_latency(read=(30, 30), write=(20, 20))
    start = bench.cycle()
    stop = []
    writers = await dirty_lines(bench, 0, 1, range(8), stop, sets=4)
    readers = await misses(bench, 0, 1, range(8, 12), stop, first_set=100, sets=4)
    limit = 6000
    while len([w for w in bench.memory_writes if w["partid"] == 1]) < 200:
        if bench.cycle() - start > limit:
            break
        await bench.cycles(100)
    stop.append(True)
    for task in writers + readers:
        await task

    # Once the traffic stops the buffer is no longer full, and each write left in
    # it would wait up to 65536 cycles for a token. Lifting the regulation lets
    # them drain. Writes before this point are the ones the token bound covers.
    lifted = bench.cycle()
    regulated = writes_between(bench, 0, 1, start, lifted)
    await bench.configure(1, wb_bw=(1 << 31) | (16 << 16))
    await bench.commit()
    await bench.wait_quiet()
    await bench.wait_idle([0])
    end = bench.cycle()
    written = writes_between(bench, 0, 1, start, end)
    unregulated = await bench.mapped_counter(0, 1, "UNREGULATED")
    writebacks = await bench.apb.counter(0, 1, "WRITEBACK")
    tokens = 1 + (lifted - configured) // ONE
    report(bench, f"writeback buffer full: {regulated} writes to memory in {lifted - start} cycles at "
                  f"RATE 1, {written} in all, UNREGULATED {unregulated}, WRITEBACK {writebacks}, "
                  f"at most {tokens} tokens")
    bench.expect(regulated >= 200, f"only {regulated} writebacks in {limit} cycles with the buffer full, "
                                   f"the cache is not making progress")
    bench.expect(writebacks == written, f"WRITEBACK {writebacks}, memory received {written}")
    bench.expect(regulated - tokens <= unregulated <= written,
                 f"UNREGULATED {unregulated}, with {regulated} writes at RATE 1 and at most {tokens} "
                 f"tokens, {written} writes in all")


@cocotb.test()
async def test_regulator_writeback_full(dut):
    await run(dut, writeback_buffer_full, budget=30000)


# Exempt writes of one PARTID meet a regulated write of another with a token
def line_dirty(bench, addr):
    v = bench.variant
    for entry in bench.backdoor.set_entries(v.slice_of(addr), v.set_of(addr)):
        if entry.valid and entry.tag == v.tag_of(addr):
            return entry.dirty
    return False


async def urgent_order(bench):
    v = bench.variant
    port = bench.ports[0]
    memory = bench.memory[0]
    filler, regulated, urgent = 1, 2, 3
    names = {filler: "filler", regulated: "regulated", urgent: "urgent"}

    # The urgent PARTID gets one token and spends it on a write-through, so its
    # clean writebacks can only leave through the exemption. The regulated one
    # starts with 4 tokens and keeps them.
    await set_config(bench, p2=dict(wb_bw=bandwidth(1 / 256, 4)), p3=dict(wb_bw=(1 << 16) | 1))
    await port.write(bench.address(0, 720, 0), bench.random_bytes(8), awid=1, partid=urgent)
    dirty = [bench.address(0, 2 + k, 0) for k in range(2)]
    for addr in dirty:
        await port.write(addr, bench.random_bytes(64), awid=1, partid=urgent)
    await bench.wait_quiet()
    before = {p: (await bench.apb.counter(0, p, "WRITEBACK"), await bench.mapped_counter(0, p, "UNREGULATED"))
              for p in names}

    # four write-throughs fill the AW queue while AWREADY is low, then the
    # regulated write-through waits behind them
    start = bench.cycle()
    memory.hold_writes(True)
    events = [port.start_write(bench.address(0, 730 + k, 0), bench.random_bytes(8), awid=2 + k, partid=filler)
              for k in range(4)]
    await bench.cycles(100)
    events.append(port.start_write(bench.address(0, 740, 0), bench.random_bytes(8), awid=6, partid=regulated))
    await bench.cycles(100)

    # a clean of the urgent PARTID adds two exempt writebacks from sets 2 and 3
    command = MaintCommand(OP_CLEAN, SCOPE_PARTID, partid=urgent)
    maint_run = await mt.start(bench, command)
    await bench.until(lambda: not any(line_dirty(bench, addr) for addr in dirty), limit=3000,
                      what="both dirty lines cleaned by the walk")
    await bench.cycles(100)
    early = [w for w in bench.memory_writes if w["slice"] == 0 and w["cycle"] >= start]
    if early:
        raise TestFailure(f"{len(early)} memory writes went while AWREADY was held low")

    # Every live record turns exempt at the walk's end. The walk takes one
    # tag-pipeline slot per set, so it cannot have ended before SETS cycles.
    if bench.cycle() - maint_run.go_cycle >= v.sets:
        raise TestFailure(f"release {bench.cycle() - maint_run.go_cycle} cycles after the GO, the walk may "
                          f"have ended and the case is not reached")
    released = bench.cycle()
    memory.hold_writes(False)
    await mt.wait_done(bench, maint_run, command.walk_bound(v, 2) + mt.APB_SLACK)
    mt.check_done(bench, maint_run, quiet=False)
    for event in events:
        await event.wait()
    await bench.wait_quiet()

    # Once the urgent PARTID has an exempt write ready, only it is served. While
    # it is held out after its first grant nothing is granted, so its second
    # writeback follows the first, and the regulated write comes after both.
    after = [w for w in bench.memory_writes if w["slice"] == 0 and w["cycle"] >= released]
    order = [w["partid"] for w in after]
    seen = ", ".join(names.get(p, str(p)) for p in order)
    report(bench, f"AW order after the release: {seen}, at cycles "
                  f"{', '.join(str(w['cycle'] - released) for w in after)} after it")
    bench.expect(sorted(order) == sorted([filler] * 4 + [regulated] + [urgent] * 2),
                 f"memory writes after the release are {seen}, expected 4 filler, 1 regulated and 2 urgent")
    if urgent in order and regulated in order:
        lead = order.index(urgent)
        bench.expect(all(p == filler for p in order[:lead]) and lead <= 4,
                     f"{seen}: only the 4 writes already in the AW queue may precede the first exempt write")
        bench.expect(order[lead + 1:lead + 2] == [urgent],
                     f"{seen}: a write went between the two exempt writebacks of PARTID {urgent}")
        bench.expect(order.index(regulated) > lead + 1,
                     f"{seen}: the regulated write went before both exempt writebacks")

    # only the two writebacks went without a token
    wanted = {filler: (4, 0), regulated: (1, 0), urgent: (2, 2)}
    for partid, name in names.items():
        writebacks = await bench.apb.counter(0, partid, "WRITEBACK") - before[partid][0]
        unregulated = await bench.mapped_counter(0, partid, "UNREGULATED") - before[partid][1]
        bench.expect((writebacks, unregulated) == wanted[partid],
                     f"{name} PARTID {partid}: WRITEBACK +{writebacks}, UNREGULATED +{unregulated}, "
                     f"expected +{wanted[partid][0]} and +{wanted[partid][1]}")
    for addr in dirty:
        await port.read(addr, 64, arid=7, partid=urgent)


@cocotb.test()
async def test_regulator_urgent_order(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, urgent_order, budget=16 * sets + 20000)
