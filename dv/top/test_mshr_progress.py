"""Progress of waiting requests while the MSHRs of a slice are under pressure."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import TestFailure, run  # noqa: E402
from dv.model import axi  # noqa: E402
from test_reservations import mshr_field, set_config  # noqa: E402

MSHRS = 64
MEMORY_LATENCY = 197
HOLDER, WAITER, HITTER, RESERVED = 1, 2, 3, 7

# WB_BW at the lowest legal rate (RATE 1, BURST 1), regulated
SLOWEST_WRITES = (1 << 16) | 1
TOKEN_CYCLES = 1 << 16
WRITE_LATENCY = 20


def report(bench, text):
    bench.log.info(text)
    print(text)


def lifetime(bench):
    """One MSHR lifetime at the fixed memory latency of these tests."""
    return MEMORY_LATENCY + bench.variant.beats + 3


def reads_at_memory(bench, partid, slice_index=0):
    return [r for r in bench.monitor.mem_reads[slice_index].values() if r["user"] & 0x1F == partid]


def memory_reads_of(bench, partid, since=0, slice_index=0):
    return [q for q in bench.memory_read_log if q["user"] & 0x1F == partid and q["cycle"] >= since
            and bench.variant.slice_of(q["addr"]) == slice_index]


def first_memory_read(bench, addr, partid):
    for (s, a, p, c) in bench.memory_reads:
        if a == addr and p == partid:
            return c
    return None


def memory_writes_to(bench, addr):
    return [w for w in bench.memory_writes if w["addr"] == addr]


async def hold_every_mshr(bench, ids, first_set, tag, latency=None):
    """Exactly MSHRS read misses of HOLDER to distinct lines of slice 0, all at
    memory before this returns, and no further request of HOLDER."""
    port = bench.ports[0]
    events = []
    for k in range(MSHRS):
        addr = bench.address(0, first_set + k, tag)
        if latency is not None:
            bench.memory[0].line_latency[addr // 64] = latency
        events.append(port.start_read(addr, 64, arid=ids[k % len(ids)], partid=HOLDER))
    start = bench.cycle()
    while len(reads_at_memory(bench, HOLDER)) < MSHRS:
        if bench.cycle() - start > 2000:
            issued = [q["cycle"] - start for q in memory_reads_of(bench, HOLDER, start)]
            raise TestFailure(f"{MSHRS} line reads of PARTID {HOLDER} never at memory at once, "
                              f"{len(issued)} issued at cycles {issued}")
        await RisingEdge(bench.dut.clk)
    return events


def first_free(bench, since):
    """Cycle of the first last R beat of a HOLDER line read issued since, at the memory port."""
    done = [q["last_r_cycle"] for q in memory_reads_of(bench, HOLDER, since) if "last_r_cycle" in q]
    return min(done) if done else None


async def wait_memory_read(bench, addr, partid, limit, what):
    await bench.until(lambda: first_memory_read(bench, addr, partid) is not None, limit=limit, what=what)
    return first_memory_read(bench, addr, partid)


async def check_bypasses(bench, partids):
    """Lines of each PARTID installed or bypassed, against the lines it missed.

    A PARTID that fills one slice at full rate can use up its upward slack once
    another PARTID takes the waiver, and a fill then bypasses, which the exact
    occupancy check at the end does not follow. So each miss is counted here as
    a line or a BYPASS instead."""
    await bench.wait_quiet()
    await bench.wait_idle((0,))
    allocated = bench.model.ownership.exact_occupancy(0, bench.model.config)
    if allocated is None:
        raise TestFailure("the model cannot count the lines allocated on slice 0")
    installed = bench.model.ownership.model_counts(0, bench.backdoor.slice_entries(0))
    bypassed = {partid: await bench.apb.counter(0, partid, "BYPASS") for partid in partids}
    for partid in partids:
        bench.expect(installed.get(partid, 0) + bypassed[partid] == allocated.get(partid, 0),
                     f"PARTID {partid}: {installed.get(partid, 0)} lines installed and {bypassed[partid]} fills "
                     f"bypassed for {allocated.get(partid, 0)} lines missed")
    bench.model.ownership.disturb(0)
    return bypassed


# A foreign miss waits for the first free MSHR
async def foreign_waiting_miss(bench):
    port = bench.ports[0]
    memory = bench.memory[0]
    memory.set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))

    # a dirty line of the waiter for the flush to write back
    dirty = bench.address(0, 900, 3)
    await port.write(dirty, bench.random_bytes(64), awid=1, partid=WAITER)
    await bench.wait_quiet()

    start = bench.cycle()
    held = await hold_every_mshr(bench, list(range(30)), first_set=100, tag=5)
    miss = bench.address(0, 901, 3)
    waiting = port.start_read(miss, 64, arid=30, partid=WAITER)
    issued = await wait_memory_read(bench, miss, WAITER, 4 * lifetime(bench),
                                    f"memory read of the waiting miss of PARTID {WAITER}")
    freed = first_free(bench, start)
    if freed is None or issued <= freed:
        raise TestFailure(f"the miss of PARTID {WAITER} reached memory at {issued} before any of the {MSHRS} "
                          f"MSHRs of PARTID {HOLDER} was free (first free {freed})")
    bound = lifetime(bench)
    bench.expect(issued - freed <= bound, f"the miss of PARTID {WAITER} reached memory {issued - freed} cycles "
                                          f"after an MSHR freed, more than one MSHR lifetime ({bound})")

    # the waiter's own flush completes beside the rest of the holder's reads
    run_flush = await mt.start(bench, mt.flush_partid(WAITER), exact=False)
    walk = mt.flush_partid(WAITER).walk_bound(bench.variant, mt.most_acted(run_flush)) + mt.APB_SLACK
    await mt.wait_done(bench, run_flush, walk + lifetime(bench))
    mt.check_done(bench, run_flush, quiet=False)
    report(bench, f"flush of PARTID {WAITER}: MAINT_DONE {run_flush.done_cycle - run_flush.go_cycle} cycles "
                  f"after the GO (bound {walk} + {lifetime(bench)})")
    bench.expect(memory_writes_to(bench, dirty), f"the dirty line {dirty:#x} of PARTID {WAITER} never reached "
                                                 f"memory in the flush")
    await waiting.wait()
    for event in held:
        await event.wait()
    last = max(q["last_r_cycle"] for q in memory_reads_of(bench, HOLDER, start))
    report(bench, f"foreign waiting miss ({bench.variant.name}): memory AR {issued - freed} cycles after the "
                  f"first free at the memory port (bound {bound}), the last of the {MSHRS} freed "
                  f"{last - freed} cycles after the first")


@cocotb.test()
async def test_foreign_waiting_miss(dut):
    await run(dut, foreign_waiting_miss, budget=16 * 2048 + 20000)


# A reservation committed while another PARTID holds every MSHR
def upstream_reads_of(bench, partid, slice_index=0):
    return sum(1 for queue in bench.monitor.ports[slice_index].reads.values() for t in queue
               if t.user & 0x1F == partid)


async def steady_misses(bench, partid, ids, per_id, stop, first_tag=1000):
    """len(ids) x per_id readers, each starting its next miss as its last one returns.

    Consecutive lines go to consecutive sets. Readers that all start in the same
    few sets pile up fills there, and in srv the waiting misses then stopped for
    about 150 cycles after the first free, which would hide the apply."""
    port = bench.ports[0]
    sets = bench.variant.sets - 64
    served = [0]
    readers = len(ids) * per_id

    async def reader(ident, lane):
        count = 0
        while not stop:
            line = (count * per_id + lane) * len(ids) + ident - ids[0] + readers
            addr = bench.address(0, line % sets, first_tag + line // sets)
            await port.read(addr, 64, arid=ident, partid=partid)
            served[0] += 1
            count += 1

    tasks = [cocotb.start_soon(reader(ident, lane)) for ident in ids for lane in range(per_id)]
    return tasks, served


async def reservation_under_stream(bench):
    reserve = 4
    v = bench.variant
    await set_config(bench, p1=dict(outstanding=(32 << 16) | 96))
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    stop = []
    tasks, served = await steady_misses(bench, HOLDER, range(30), 3, stop)
    await bench.until(lambda: len(reads_at_memory(bench, HOLDER)) == MSHRS, limit=2000,
                      what=f"PARTID {HOLDER} holding all {MSHRS} MSHRs")
    await bench.cycles(MEMORY_LATENCY)

    # the pool is left to the stream until the apply
    await bench.configure(RESERVED, mshr=mshr_field(reserve, MSHRS))
    await bench.commit()
    applied = bench.cycle()
    governs = applied + v.num_partids + 1
    held_at_apply = len(reads_at_memory(bench, HOLDER))
    wanted_at_apply = upstream_reads_of(bench, HOLDER)
    if wanted_at_apply <= MSHRS:
        raise TestFailure(f"PARTID {HOLDER} had only {wanted_at_apply} reads open at the apply, so it did not "
                          f"want every MSHR")

    # four misses of the reserved PARTID, each against one MSHR lifetime
    start = bench.cycle()
    addresses = [bench.address(0, v.sets - 16 + k, 9) for k in range(reserve)]
    events = [bench.ports[0].start_read(addr, 64, arid=30 + k % 2, partid=RESERVED)
              for k, addr in enumerate(addresses)]
    for event in events:
        await event.wait()
    ready = max(start, governs)
    issued = [first_memory_read(bench, addr, RESERVED) for addr in addresses]
    for addr, cycle in zip(addresses, issued):
        bench.expect(cycle is not None, f"read {addr:#x} of PARTID {RESERVED} never reached memory")
    issued = [cycle for cycle in issued if cycle is not None]

    # the stream goes on, within the pool the reservation leaves
    served_then = served[0]
    await bench.cycles(3 * lifetime(bench))
    settled = governs + lifetime(bench)
    after = memory_reads_of(bench, HOLDER, settled)
    most = 0
    for request in after:
        outstanding = sum(1 for q in memory_reads_of(bench, HOLDER, request["cycle"] - 4 * lifetime(bench))
                          if q["cycle"] <= request["cycle"]
                          and q.get("last_r_cycle", bench.cycle() + 1) >= request["cycle"])
        most = max(most, outstanding)
    stop.append(True)
    for task in tasks:
        await task
    bypassed = await check_bypasses(bench, (HOLDER, RESERVED))
    bound = lifetime(bench)
    report(bench, f"reservation under a stream ({v.name}): PARTID {HOLDER} had {wanted_at_apply} reads open and "
                  f"{held_at_apply} at memory when the apply was seen; PARTID {RESERVED}'s reads reached memory "
                  f"{min(issued, default=0) - start} to {max(issued, default=0) - start} cycles after it sent "
                  f"them, the bound is {ready + bound - start} ({bound} after the later of that and the "
                  f"reservation governing); PARTID {HOLDER} issued {len(after)} reads later, at most {most} "
                  f"outstanding, {served[0] - served_then} served after the reserved reads; BYPASS {bypassed}")
    late = max(issued, default=ready) - ready
    bench.expect(late <= bound, f"a read of PARTID {RESERVED} reached memory {late} cycles after the later of its "
                                f"request and the reservation governing, more than one MSHR lifetime ({bound})")
    bench.expect(len(after) > 0 and served[0] > served_then,
                 f"PARTID {HOLDER} made no progress after the reserved reads")
    bench.expect(most <= MSHRS - reserve, f"PARTID {HOLDER} had {most} line reads outstanding once the "
                                          f"reservation of {reserve} governed, the pool holds "
                                          f"{MSHRS - reserve}")


@cocotb.test()
async def test_reservation_under_stream(dut):
    await run(dut, reservation_under_stream, budget=60000)


# Misses of the holder itself wait beyond the pool, in sets crowded with fills
async def own_waiters_crowded_sets(bench):
    port = bench.ports[0]
    v = bench.variant
    ids, depth, sets = 30, 3, 3
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    await set_config(bench, p1=dict(outstanding=(32 << 16) | 96))

    # ids x depth misses, a tenth of a set's lines per ID, all sent at once
    start = bench.cycle()
    events = [port.start_read(bench.address(0, 200 + k % sets, 40 + ident + ids * (k // sets)), 64,
                              arid=ident, partid=HOLDER)
              for ident in range(ids) for k in range(depth)]
    await bench.until(lambda: len(reads_at_memory(bench, HOLDER)) == MSHRS, limit=2000,
                      what=f"PARTID {HOLDER} holding all {MSHRS} MSHRs")
    await bench.until(lambda: len(memory_reads_of(bench, HOLDER, start)) > MSHRS, limit=4 * lifetime(bench),
                      what=f"a memory read of the misses of PARTID {HOLDER} beyond the pool")
    freed = first_free(bench, start)
    issued = sorted(q["cycle"] for q in memory_reads_of(bench, HOLDER, start))
    waited = issued[MSHRS] - freed
    for event in events:
        await event.wait()
    issued = sorted(q["cycle"] for q in memory_reads_of(bench, HOLDER, start))
    last_free = sorted(q["last_r_cycle"] for q in memory_reads_of(bench, HOLDER, start))[MSHRS - 1]
    refusals = await bench.apb.counter(0, HOLDER, "NACK")
    bound = lifetime(bench)
    report(bench, f"own waiters in crowded sets ({v.name}): the first read beyond the pool reached memory "
                  f"{waited} cycles after the first free (bound {bound}) and {freed + waited - last_free} after "
                  f"the 64th, the last of the {ids * depth} {issued[-1] - freed} cycles after the first free; "
                  f"NACK of PARTID {HOLDER} reads {refusals}")
    bench.expect(len(issued) == ids * depth, f"{len(issued)} memory reads for {ids * depth} distinct lines")
    bench.expect(waited <= bound, f"PARTID {HOLDER}'s waiting misses reached memory {waited} cycles after an "
                                  f"MSHR freed, more than one MSHR lifetime ({bound})")


@cocotb.test()
async def test_own_waiters_crowded_sets(dut):
    await run(dut, own_waiters_crowded_sets, budget=20000)


# A miss beside a stream of one-beat read hits
HIT_LINES = 32
HIT_WORKERS = 12
HIT_DEPTH = 4


async def hit_stream(bench, stop):
    port = bench.ports[0]
    rng = bench.rng
    lines = [bench.address(0, 300 + k, 7) for k in range(HIT_LINES)]
    beats = bench.variant.beats
    width = bench.variant.beat_bytes

    async def worker(ident):
        while not stop:
            events = [port.start_read(rng.choice(lines) + width * rng.randrange(beats), width, arid=ident,
                                      partid=HITTER)
                      for _ in range(HIT_DEPTH)]
            for event in events:
                await event.wait()

    return [cocotb.start_soon(worker(ident)) for ident in range(HIT_WORKERS)]


def hits_between(bench, start, end):
    return sum(1 for t in bench.read_log if t.user & 0x1F == HITTER and start <= t.ar_cycle < end)


async def miss_beside_hits(bench):
    port = bench.ports[0]
    v = bench.variant
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    for k in range(HIT_LINES):
        await port.read(bench.address(0, 300 + k, 7), 64, arid=1, partid=HITTER)
    await bench.wait_quiet()
    warm = len(memory_reads_of(bench, HITTER))
    stop = []
    streams = await hit_stream(bench, stop)
    streaming = bench.cycle()
    await bench.cycles(300)
    bound = lifetime(bench)

    # every MSHR free
    first = len(bench.read_log)
    miss = bench.address(0, 700, 11)
    await port.read(miss, 64, arid=30, partid=WAITER)
    accepted = next(t.ar_cycle for t in bench.read_log[first:] if t.addr == miss)
    issued = first_memory_read(bench, miss, WAITER)
    free_wait = issued - accepted
    free_hits = hits_between(bench, accepted - 32, issued + 32)

    # every MSHR held, and they free during the stream
    start = bench.cycle()
    # Under the hits the misses reach memory a few cycles apart, so the held lines
    # answer late enough for all of them to be out at once.
    held = await hold_every_mshr(bench, list(range(12, 30)), first_set=400, tag=12, latency=3 * MEMORY_LATENCY)
    second = bench.address(0, 701, 11)
    waiting = port.start_read(second, 64, arid=30, partid=WAITER)
    issued_held = await wait_memory_read(bench, second, WAITER, 4 * lifetime(bench),
                                         f"memory read of the waiting miss of PARTID {WAITER}")
    freed = first_free(bench, start)
    held_hits = hits_between(bench, freed, issued_held + 1) if freed else 0
    await waiting.wait()
    for event in held:
        await event.wait()
    await bench.cycles(100)
    stop.append(True)
    for task in streams:
        await task
    rate = hits_between(bench, streaming, bench.cycle()) / (bench.cycle() - streaming)
    report(bench, f"miss beside hits ({v.name}): with every MSHR free the miss reached memory {free_wait} "
                  f"cycles after its AR ({free_hits} hits accepted from 32 cycles before to 32 after); with "
                  f"every MSHR held it reached memory {issued_held - freed if freed else None} cycles after the "
                  f"first free ({held_hits} hits accepted meanwhile); bound {bound}; hits at {rate:.2f} a cycle")
    bench.expect(len(memory_reads_of(bench, HITTER)) == warm, "the hit stream missed")
    bench.expect(free_wait <= bound, f"with every MSHR free the miss reached memory {free_wait} cycles after "
                                     f"its AR, more than one MSHR lifetime ({bound})")
    if freed is None or issued_held <= freed:
        bench.expect(False, f"the second miss reached memory at {issued_held} before any MSHR was free "
                            f"(first free {freed})")
    else:
        bench.expect(issued_held - freed <= bound, f"the second miss reached memory {issued_held - freed} cycles "
                                                   f"after an MSHR freed, more than one MSHR lifetime ({bound})")
    bench.expect(free_hits > 0 and held_hits > 0, f"the hit stream stood still while a miss waited ({free_hits} "
                                                   f"and {held_hits} hits), so the miss was not beside it")


@cocotb.test()
async def test_miss_beside_hits(dut):
    await run(dut, miss_beside_hits, budget=40000)


# Reads that wait on a write-through whose PARTID has no write token
async def write_through_without_token(bench):
    port = bench.ports[0]
    memory = bench.memory[0]
    cap = 8
    long_latency = 900
    await set_config(bench, p1=dict(wb_bw=SLOWEST_WRITES, mshr=mshr_field(0, cap)))
    memory.set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(WRITE_LATENCY, WRITE_LATENCY))

    # the one token the apply leaves goes to a write-through
    spend = bench.address(0, 500, 1)
    await port.write(spend + 8, bench.random_bytes(8), awid=1, partid=HOLDER)
    await bench.until(lambda: memory_writes_to(bench, spend), limit=500, what="write-through with the token")
    spent = memory_writes_to(bench, spend)[0]["cycle"]
    no_token_until = spent + TOKEN_CYCLES - 1

    # a merged write on a fill that fails
    x = bench.address(0, 510, 1)
    memory.line_latency[x // 64] = 300
    memory.inject_read_error(x, axi.SLVERR)
    bench.model.disturb(0, "failed fill")
    bench.model.expect_read_error(x)
    failing = cocotb.start_soon(port.read(x, 64, arid=1, partid=HOLDER))
    await bench.cycles(60)
    merged = bench.random_bytes(8)
    written = await port.write(x + 16, merged, awid=2, partid=HOLDER)
    bench.expect(written.resp == axi.OKAY, f"write merged into the pending miss got {written.resp}")

    # the holder fills its cap with slow reads
    busy = []
    for k in range(cap - 1):
        addr = bench.address(0, 520 + k, 1)
        memory.line_latency[addr // 64] = long_latency
        busy.append(port.start_read(addr, 64, arid=2 + k, partid=HOLDER))
    result = await failing
    bench.expect(result.resp == axi.SLVERR, f"read target of the failed fill got {result.resp}")
    bench.model.clear_expectation(x)
    last = bench.address(0, 520 + cap - 1, 1)
    memory.line_latency[last // 64] = long_latency
    busy.append(port.start_read(last, 64, arid=2 + cap - 1, partid=HOLDER))
    await wait_memory_read(bench, last, HOLDER, 500, "the last slow read of the holder")
    bench.expect(len(reads_at_memory(bench, HOLDER)) == cap, f"PARTID {HOLDER} holds "
                                                             f"{len(reads_at_memory(bench, HOLDER))} MSHRs, "
                                                             f"expected its cap of {cap}")
    await bench.cycles(200)
    early = memory_writes_to(bench, x)
    if early:
        raise TestFailure(f"the merged bytes of {x:#x} went to memory at {early[0]['cycle']} with no token and "
                          f"no miss waiting for them")

    # the master reads the line again while every MSHR of the holder is busy
    first = len(bench.read_log)
    reread = cocotb.start_soon(port.read(x, 64, arid=20, partid=HOLDER))
    await bench.until(lambda: any(t.addr == x for t in bench.read_log[first:]), limit=200,
                      what="AR of the second read of the failed line")
    accepted = next(t.ar_cycle for t in bench.read_log[first:] if t.addr == x)
    await bench.until(lambda: memory_writes_to(bench, x) or bench.cycle() > no_token_until,
                      limit=TOKEN_CYCLES + 1000, what="write-through of the merged bytes")
    through = memory_writes_to(bench, x)
    bench.expect(through and through[0]["cycle"] <= no_token_until,
                 f"the merged bytes of {x:#x} did not reach memory before PARTID {HOLDER} could have a token "
                 f"again (cycle {no_token_until}), while a read of the line waited on them")
    result = await reread
    bench.expect(result.resp == axi.OKAY and result.data[16:24] == merged,
                 f"second read of {x:#x}: {result.resp}, merged bytes "
                 f"{'present' if result.data[16:24] == merged else 'missing'}")
    freed = min((q["last_r_cycle"] for q in bench.memory_read_log
                 if q["addr"] in [bench.address(0, 520 + k, 1) for k in range(cap)] and "last_r_cycle" in q),
                default=None)
    reread_issued = [q["cycle"] for q in bench.memory_read_log if q["addr"] == x][-1]
    write_cycle = through[0]["cycle"] if through else None
    bound = lifetime(bench)
    report(bench, f"failed fill under an empty bucket ({bench.variant.name}): second read AR at {accepted}, "
                  f"merged write-through AW {write_cycle - accepted if through else None} cycles later, "
                  f"first free of the holder {freed - accepted if freed else None} cycles later, the read at "
                  f"memory {reread_issued - accepted} cycles later (bound from the later of the first free and "
                  f"the write's B, {bound})")
    if through and freed is not None:
        ready = max(freed, write_cycle + bench.variant.beats + WRITE_LATENCY + 1)
        bench.expect(reread_issued - ready <= bound,
                     f"the second read reached memory {reread_issued - ready} cycles after the later of the "
                     f"write-through's B and the first free, more than one MSHR lifetime ({bound})")

    # a plain write-through of the holder, read by another tenant
    y = bench.address(0, 530, 1)
    data = bench.random_bytes(8)
    written = await port.write(y + 40, data, awid=3, partid=HOLDER)
    bench.expect(written.resp == axi.OKAY, f"partial write miss of {y:#x} got {written.resp}")
    await bench.cycles(200)
    if memory_writes_to(bench, y):
        raise TestFailure(f"the write-through of {y:#x} went at {memory_writes_to(bench, y)[0]['cycle']} with "
                          f"no token and no miss waiting for it")
    first = len(bench.read_log)
    other = cocotb.start_soon(port.read(y, 64, arid=21, partid=WAITER))
    await bench.until(lambda: any(t.addr == y for t in bench.read_log[first:]), limit=200,
                      what=f"AR of PARTID {WAITER}'s read of the written line")
    accepted_y = next(t.ar_cycle for t in bench.read_log[first:] if t.addr == y)
    await bench.until(lambda: memory_writes_to(bench, y) or bench.cycle() > no_token_until,
                      limit=TOKEN_CYCLES + 1000, what="write-through read by another tenant")
    through_y = memory_writes_to(bench, y)
    bench.expect(through_y and through_y[0]["cycle"] <= no_token_until,
                 f"the write-through of {y:#x} did not reach memory before PARTID {HOLDER} could have a token "
                 f"again, while PARTID {WAITER}'s read of the line waited on it")
    result = await other
    bench.expect(result.resp == axi.OKAY and result.data[40:48] == data,
                 f"PARTID {WAITER}'s read of {y:#x}: {result.resp}")
    y_issued = [q["cycle"] for q in bench.memory_read_log if q["addr"] == y][-1]
    report(bench, f"plain write-through read by PARTID {WAITER}: AW "
                  f"{through_y[0]['cycle'] - accepted_y if through_y else None} cycles after the read's AR, the "
                  f"read at memory {y_issued - accepted_y} cycles after it")
    for event in busy:
        await event.wait()
    await bench.wait_quiet()
    writebacks = await bench.apb.counter(0, HOLDER, "WRITEBACK")
    unregulated = await bench.mapped_counter(0, HOLDER, "UNREGULATED")
    bench.expect((writebacks, unregulated) == (3, 2),
                 f"PARTID {HOLDER}: WRITEBACK {writebacks} and UNREGULATED {unregulated}, expected 3 and 2 "
                 f"(one write-through with the token, two that reads waited on)")


@cocotb.test()
async def test_write_through_without_token(dut):
    await run(dut, write_through_without_token, budget=TOKEN_CYCLES + 30000)


# Requests that need no MSHR while every MSHR is held
async def no_mshr_needed(bench):
    port = bench.ports[0]
    memory = bench.memory[0]
    v = bench.variant
    held_latency = 600
    memory.set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    hit_read = bench.address(0, 800, 2)
    hit_write = bench.address(0, 801, 2)
    await port.read(hit_read, 64, arid=30, partid=WAITER)
    await port.read(hit_write, 64, arid=30, partid=WAITER)
    await bench.wait_quiet()

    start = bench.cycle()
    held = await hold_every_mshr(bench, list(range(30)), first_set=100, tag=6, latency=held_latency)
    begin = bench.cycle()
    whole = bench.address(0, 810, 2)
    partial = bench.address(0, 811, 2)
    requests = {
        "read hit": cocotb.start_soon(port.read(hit_read, 64, arid=30, partid=WAITER)),
        "write hit": cocotb.start_soon(port.write(hit_write + 8, bench.random_bytes(4), awid=1, partid=WAITER)),
        "whole-line write miss": cocotb.start_soon(port.write(whole, bench.random_bytes(64), awid=2,
                                                              partid=WAITER)),
        "partial write miss": cocotb.start_soon(port.write(partial + 24, bench.random_bytes(8), awid=3,
                                                           partid=WAITER)),
    }
    for name, task in requests.items():
        result = await task
        bench.expect(result.resp == axi.OKAY, f"{name} beside a full MSHR pool got {result.resp}")
    await bench.until(lambda: memory_writes_to(bench, partial), limit=2 * held_latency,
                      what="write-through of the partial write miss")
    responses = {}
    for t in bench.read_log:
        if t.addr == hit_read and t.ar_cycle >= begin:
            responses["read hit"] = t.done_cycle
    names = {hit_write + 8: "write hit", whole: "whole-line write miss", partial + 24: "partial write miss"}
    for txn in bench.monitor.aw_log:
        if txn.aw_cycle >= begin and txn.b_cycle is not None and txn.addr in names:
            responses[names[txn.addr]] = txn.b_cycle
    responses["write-through at memory"] = memory_writes_to(bench, partial)[0]["cycle"]
    for event in held:
        await event.wait()
    freed = first_free(bench, start)
    report(bench, f"no MSHR needed ({v.name}): cycles after the requests with every MSHR held: "
                  + ", ".join(f"{name} {cycle - begin}" for name, cycle in responses.items())
                  + f"; first MSHR free {freed - begin if freed else None}")
    bench.expect(len(responses) == 5, f"responses seen: {sorted(responses)}")
    for name, cycle in responses.items():
        bench.expect(cycle < freed, f"{name} finished at {cycle}, after the first MSHR freed "
                                                     f"at {freed}, though it needs no MSHR")
    bench.expect(len(memory_reads_of(bench, WAITER, begin)) == 0, "a request that needs no line read went "
                                                                  "to memory for one")


@cocotb.test()
async def test_no_mshr_needed(dut):
    await run(dut, no_mshr_needed, budget=30000)
