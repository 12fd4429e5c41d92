"""Read misses that wait in the slice for an MSHR, and the hand-over of a freed MSHR."""

import sys
from collections import Counter
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import TestFailure, run  # noqa: E402
from dv.model import axi  # noqa: E402
from test_mshr_progress import (HOLDER, MEMORY_LATENCY, MSHRS, RESERVED, WAITER, check_bypasses,  # noqa: E402
                                first_free, first_memory_read, hold_every_mshr, lifetime, memory_reads_of,
                                memory_writes_to, reads_at_memory, report, steady_misses, upstream_reads_of,
                                wait_memory_read)
from test_reservations import CapWatch, mshr_field, set_config  # noqa: E402

OTHER = 3
QUEUE = 8
# One PARTID may take a second entry only while three are free
OWN_WAITING = QUEUE - 2

# From the last R beat at the memory port to the AR of the miss that takes
# the MSHR: one cycle in the egress R register, the hand-over in the cycle of
# the free and the AR from the second cycle after it.
HANDOVER_GAP = 3


def frees_of(bench, partid, since, until=None):
    return sorted(q["last_r_cycle"] for q in memory_reads_of(bench, partid, since)
                  if "last_r_cycle" in q and (until is None or q["last_r_cycle"] <= until))


def first_free_after(bench, partid, cycle):
    later = [q["last_r_cycle"] for q in memory_reads_of(bench, partid, cycle - 4 * lifetime(bench))
             if q.get("last_r_cycle", -1) >= cycle]
    return min(later, default=None)


def most_outstanding(bench, partid, since):
    """Most memory reads of partid outstanding at any of its ARs from since on."""
    reads = memory_reads_of(bench, partid)
    most = 0
    for request in reads:
        if request["cycle"] < since:
            continue
        count = sum(1 for q in reads if q["cycle"] <= request["cycle"]
                    and q.get("last_r_cycle", request["cycle"]) >= request["cycle"])
        most = max(most, count)
    return most


def accepted_at(bench, first, addr):
    return next(t.ar_cycle for t in bench.read_log[first:] if t.addr == addr)


def distribution(values):
    counts = Counter(values)
    return ", ".join(f"{gap}: {counts[gap]}" for gap in sorted(counts))


# A freed MSHR carries the next waiting miss of its PARTID at once
async def handover_timing(bench, cap=8, frees=160):
    v = bench.variant
    await set_config(bench, p1=dict(mshr=mshr_field(0, cap)))
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    watch = CapWatch(bench, 0)

    # three times the cap in flight, so that misses always wait
    stop = []
    start = bench.cycle()
    tasks, _ = await steady_misses(bench, HOLDER, range(12), 2, stop)
    await bench.until(lambda: len(frees_of(bench, HOLDER, start)) >= frees, limit=frees * 2 * lifetime(bench),
                      what=f"{frees} line reads of PARTID {HOLDER} done")
    steady = bench.cycle()
    open_reads = upstream_reads_of(bench, HOLDER)
    stop.append(True)
    for task in tasks:
        await task

    # The k-th free makes room for the (k + cap)-th AR, whichever MSHR it uses
    issued = sorted(q["cycle"] for q in memory_reads_of(bench, HOLDER, start))
    freed = frees_of(bench, HOLDER, start, steady)
    gaps = [issued[k + cap] - free for k, free in enumerate(freed) if k + cap < len(issued)]

    # A hand-over passes the freed MSHR itself, so the waiting miss goes to
    # memory on the ARID of the read that freed it.
    reads = memory_reads_of(bench, HOLDER, start)
    done = sorted((q for q in reads if q.get("last_r_cycle", steady + 1) <= steady), key=lambda q: q["last_r_cycle"])
    reuse = []
    for request in done:
        later = [q["cycle"] for q in reads if q["id"] == request["id"] and q["cycle"] > request["last_r_cycle"]]
        reuse.append(min(later) - request["last_r_cycle"] if later else None)

    # The first cap reads free one line apart (two cycles in srv), and only
    # OWN_WAITING misses of PARTID 1 can wait then. The reads refused at the
    # start are retried only as entries free, so the last frees of that first
    # burst may find no waiting miss and count as usual.
    excused = range(OWN_WAITING, cap)
    late = [gap for k, gap in enumerate(gaps) if gap > HANDOVER_GAP and k not in excused]
    not_reused = [gap for k, gap in enumerate(reuse) if (gap is None or gap > HANDOVER_GAP) and k not in excused]
    round_trips = [q["last_r_cycle"] - q["cycle"] for q in reads if "last_r_cycle" in q]
    first_burst = f", frees {OWN_WAITING} to {cap - 1} of the first burst {gaps[OWN_WAITING:cap]}" if excused else ""
    report(bench, f"hand-over timing ({v.name}, cap {cap}, {open_reads} reads open at the end): AR of the next "
                  f"miss after each last R beat, cycles: {distribution(gaps)}{first_burst}; next AR on the freed "
                  f"MSHR's ID, cycles: {distribution(gap for gap in reuse if gap is not None)}, "
                  f"{reuse.count(None)} IDs not reused; bound {HANDOVER_GAP}; AR to last R beat "
                  f"{distribution(round_trips)}; highest outstanding {watch.highest.get(HOLDER)}")
    bench.expect(open_reads > cap + QUEUE, f"only {open_reads} reads of PARTID {HOLDER} open, so no miss had to "
                                           f"wait beyond the queue")
    bench.expect(len(gaps) == len(freed) and len(gaps) >= frees - cap,
                 f"{len(freed)} frees of PARTID {HOLDER} in the steady window and only {len(gaps)} later ARs")
    bench.expect(not late, f"{len(late)} of {len(gaps)} misses of PARTID {HOLDER} reached memory more than "
                           f"{HANDOVER_GAP} cycles after the last R beat that freed their MSHR "
                           f"(worst {max(late, default=0)})")
    bench.expect(not not_reused, f"{len(not_reused)} of {len(reuse)} MSHRs of PARTID {HOLDER} freed in the steady "
                                 f"window carried no read on their own ARID within {HANDOVER_GAP} cycles of their "
                                 f"last R beat, so they were not handed over")
    early = [gap for gap in gaps if gap < 1]
    bench.expect(not early, f"{len(early)} ARs of PARTID {HOLDER} at or before the free that made room for them "
                            f"under its cap of {cap}")


@cocotb.test()
async def test_handover_timing(dut):
    await run(dut, handover_timing, budget=60000)


# At a cap of one every free finds a waiting miss of its own PARTID
@cocotb.test()
async def test_handover_cap_one(dut):
    await run(dut, lambda bench: handover_timing(bench, cap=1, frees=24), budget=20000, name="handover_cap_one")


# A miss of another PARTID is not passed over for the holder's waiting misses
async def waiting_fairness(bench, ids, per_id, burst, rounds=6):
    v = bench.variant
    port = bench.ports[0]
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    stop = []
    tasks, served = await steady_misses(bench, HOLDER, range(ids), per_id, stop)
    await bench.until(lambda: len(reads_at_memory(bench, HOLDER)) == MSHRS, limit=2000,
                      what=f"PARTID {HOLDER} holding all {MSHRS} MSHRs")
    await bench.cycles(MEMORY_LATENCY + 50)

    bound = lifetime(bench)
    waits, open_counts, holder_reads = [], [], []
    for index in range(rounds):
        open_counts.append(upstream_reads_of(bench, HOLDER))
        began = bench.cycle()
        served_before = served[0]
        addresses = [bench.address(0, v.sets - 40 + index, 9 + k) for k in range(burst)]
        first = len(bench.read_log)
        misses = [cocotb.start_soon(port.read(addr, 64, arid=31 - k, partid=WAITER))
                  for k, addr in enumerate(addresses)]
        for k, addr in enumerate(addresses):
            await bench.until(lambda: any(t.addr == addr for t in bench.read_log[first:]), limit=200,
                              what=f"AR of the read of PARTID {WAITER}")
            accepted = accepted_at(bench, first, addr)
            issued = await wait_memory_read(bench, addr, WAITER, accepted - bench.cycle() + 4 * bound,
                                            f"memory read {k} of PARTID {WAITER} in round {index}")
            waits.append(issued - accepted)
        for addr, miss in zip(addresses, misses):
            result = await miss
            bench.expect(result.resp == axi.OKAY, f"read {addr:#x} of PARTID {WAITER} got {result.resp}")
        holder_reads.append((len(memory_reads_of(bench, HOLDER, began)), served[0] - served_before))
        await bench.cycles(bench.rng.randrange(64))
    stop.append(True)
    for task in tasks:
        await task
    bypassed = await check_bypasses(bench, (HOLDER, WAITER))

    report(bench, f"waiting fairness ({v.name}, {ids * per_id} reads of PARTID {HOLDER} held open, {burst} of "
                  f"PARTID {WAITER} a round): they reached memory {waits} cycles after their AR (bound "
                  f"{bound}); PARTID {HOLDER} had {open_counts} reads open, issued and was served "
                  f"{holder_reads} in each round; BYPASS {bypassed}")
    # a burst must find the queue at its fullest, a single miss must find room
    lowest, highest = (MSHRS + QUEUE + 1, 128) if burst > 1 else (MSHRS + 1, MSHRS + QUEUE - 2)
    for index, count in enumerate(open_counts):
        bench.expect(lowest <= count <= highest, f"round {index}: PARTID {HOLDER} had {count} reads open, "
                                                 f"outside {lowest} to {highest}")
    bench.expect(max(waits) <= bound, f"a miss of PARTID {WAITER} reached memory {max(waits)} cycles after its "
                                      f"AR, more than one MSHR lifetime ({bound})")
    for index, (issued, done) in enumerate(holder_reads):
        bench.expect(issued > 0 and done > 0, f"round {index}: PARTID {HOLDER} issued {issued} memory reads and "
                                              f"had {done} reads served while PARTID {WAITER}'s miss was served")


# Whether one PARTID may fill the whole queue or must leave two entries free,
# the later reads of a burst of three find no entry and are refused.
@cocotb.test()
async def test_waiting_fairness_refused(dut):
    await run(dut, lambda bench: waiting_fairness(bench, 28, 3, 3), budget=40000, name="waiting_fairness_refused")


# Four misses of PARTID 1 wait, so the one of PARTID 2 is queued behind them
@cocotb.test()
async def test_waiting_fairness_queued(dut):
    await run(dut, lambda bench: waiting_fairness(bench, 17, 4, 1), budget=40000, name="waiting_fairness_queued")


# A lowered cap holds for the misses that wait at the apply
async def lowered_cap_waiters(bench):
    v = bench.variant
    caps = {"old": 40, "new": 20}
    await set_config(bench, p1=dict(mshr=mshr_field(0, caps["old"])))
    bench.memory[0].set_latency(read=(150, 250), write=(20, 20))
    watch = CapWatch(bench, 0)
    stop = []
    tasks, _ = await steady_misses(bench, HOLDER, range(24), 3, stop)
    await bench.until(lambda: len(reads_at_memory(bench, HOLDER)) == caps["old"], limit=2000,
                      what=f"PARTID {HOLDER} at its cap of {caps['old']}")
    await bench.cycles(600)

    await bench.configure(HOLDER, mshr=mshr_field(0, caps["new"]))
    old = [dict(cfg) for cfg in bench.model.config.active]
    open_at_apply = upstream_reads_of(bench, HOLDER)
    await bench.commit()
    watch.applied(old)
    applied = bench.cycle()
    held_at_apply = len(reads_at_memory(bench, HOLDER))
    await bench.cycles(2000)
    settled = applied + 250 + v.beats + 3 + 50
    later = most_outstanding(bench, HOLDER, settled)
    issued_later = len(memory_reads_of(bench, HOLDER, settled))
    stop.append(True)
    for task in tasks:
        await task

    report(bench, f"lowered cap with waiters ({v.name}): {open_at_apply} reads of PARTID {HOLDER} open and "
                  f"{held_at_apply} at memory at the apply, cap {caps['old']} to {caps['new']}; highest "
                  f"outstanding {watch.highest.get(HOLDER)}, up to {watch.old_seen} from before the apply seen "
                  f"over the cap; once those freed at most {later} outstanding over {issued_later} reads")
    bench.expect(open_at_apply > caps["old"] + QUEUE, f"only {open_at_apply} reads of PARTID {HOLDER} open at "
                                                      f"the apply, so the queue was not full")
    bench.expect(later == caps["new"], f"PARTID {HOLDER} reached {later} reads outstanding once its MSHRs from "
                                       f"before the apply had freed, expected its new cap of {caps['new']}")


@cocotb.test()
async def test_lowered_cap_waiters(dut):
    await run(dut, lowered_cap_waiters, budget=30000)


# Requests to the line of a waiting miss
async def waiting_line(bench):
    port = bench.ports[0]
    v = bench.variant
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    line = bench.address(0, 905, 3)
    start = bench.cycle()
    held = await hold_every_mshr(bench, list(range(30)), first_set=100, tag=8, latency=600)

    first = cocotb.start_soon(port.read(line, 64, arid=30, partid=WAITER))
    await bench.cycles(60)
    if first_memory_read(bench, line, WAITER) is not None:
        raise TestFailure(f"the miss of {line:#x} reached memory while PARTID {HOLDER} held every MSHR")
    data = bench.random_bytes(8)
    second = cocotb.start_soon(port.read(line, 64, arid=31, partid=OTHER))
    written = cocotb.start_soon(port.write(line + 16, data, awid=4, partid=OTHER))

    results = {"first read": await first, "second read": await second}
    write = await written
    bench.expect(write.resp == axi.OKAY, f"partial write of {line:#x} got {write.resp}")
    for name, result in results.items():
        bench.expect(result.resp == axi.OKAY and result.data[16:24] == data,
                     f"{name} of {line:#x}: {result.resp}, written bytes "
                     f"{'present' if result.data[16:24] == data else 'missing'}")
    for event in held:
        await event.wait()
    await bench.wait_quiet()

    # the line is in the cache, so a later read returns the bytes from there
    again = await port.read(line, 64, arid=30, partid=WAITER)
    bench.expect(again.data[16:24] == data, f"read of {line:#x} after the write's B lacks the written bytes")
    reads = [q for q in bench.memory_read_log if q["addr"] == line]
    writes = memory_writes_to(bench, line)
    freed = min(frees_of(bench, HOLDER, start), default=None)
    report(bench, f"line of a waiting miss ({v.name}): {len(reads)} memory reads of the line at "
                  f"{[q['cycle'] - freed for q in reads] if freed else None} cycles after the first free, "
                  f"{len(writes)} memory writes of it")
    bench.expect(len(reads) == 1, f"memory saw {len(reads)} reads of {line:#x}, expected one that both reads "
                                  f"share")
    bench.expect(len(writes) == 1, f"memory saw {len(writes)} writes of {line:#x}, expected the partial write "
                                   f"as a write-through, since the waiting miss holds no fetch to merge into")
    if reads and len(writes) == 1:
        b_cycle = writes[0]["port_request"].get("b_cycle")
        bench.expect(b_cycle is not None and reads[0]["cycle"] > b_cycle,
                     f"the read of {line:#x} went to memory at {reads[0]['cycle']}, before the B of the "
                     f"write-through at {b_cycle}")


@cocotb.test()
async def test_waiting_line(dut):
    await run(dut, waiting_line, budget=20000)


# A PARTID flush while a miss of that PARTID waits for an MSHR
async def flush_beside_waiting_miss(bench):
    port = bench.ports[0]
    v = bench.variant
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    command = mt.flush_partid(WAITER)
    dirty = bench.address(0, 900, 3)
    await port.write(dirty, bench.random_bytes(64), awid=1, partid=WAITER)
    await bench.wait_quiet()

    # the holder's MSHRs outlast the walk, so the walk ends while the miss waits
    walk = command.walk_bound(v, 1) + mt.APB_SLACK
    held_latency = walk + 500
    start = bench.cycle()
    held = await hold_every_mshr(bench, list(range(30)), first_set=100, tag=5, latency=held_latency)
    line = bench.address(0, 901, 3)
    miss = cocotb.start_soon(port.read(line, 64, arid=30, partid=WAITER))
    await bench.cycles(60)
    if first_memory_read(bench, line, WAITER) is not None:
        raise TestFailure(f"the miss of {line:#x} reached memory while PARTID {HOLDER} held every MSHR")

    flush = await mt.start(bench, command, exact=False)
    await mt.wait_done(bench, flush, held_latency + walk + 4 * lifetime(bench))
    mt.check_done(bench, flush, quiet=False)
    result = await miss
    bench.expect(result.resp == axi.OKAY, f"the waiting read of {line:#x} got {result.resp}")
    fetch = next((q for q in bench.memory_read_log if q["addr"] == line), None)
    freed = min(frees_of(bench, HOLDER, start), default=None)
    for event in held:
        await event.wait()
    await bench.wait_quiet()

    # nothing in scope may be valid after the flush, the waiting miss's line included
    before = len(bench.memory_read_log)
    await port.read(line, 64, arid=30, partid=WAITER)
    refetched = [q for q in bench.memory_read_log[before:] if q["addr"] == line]
    retired = fetch.get("last_r_cycle") if fetch else None
    report(bench, f"flush beside a waiting miss ({v.name}): GO at 0, first free of the holder at "
                  f"{freed - flush.go_cycle if freed else None}, the miss's last R beat at memory at "
                  f"{retired - flush.go_cycle if retired else None}, MAINT_DONE at "
                  f"{flush.done_cycle - flush.go_cycle}; a read after MAINT_DONE went to memory "
                  f"{len(refetched)} times")
    bench.expect(retired is not None and flush.done_cycle > retired,
                 f"MAINT_DONE at {flush.done_cycle} before the fill of the miss that waited at the end of the "
                 f"walk (last R beat at {retired})")
    bench.expect(len(refetched) == 1, f"the line {line:#x} of the waiting miss was valid after MAINT_DONE of "
                                      f"{command}, a read of it then hit")
    bench.expect(memory_writes_to(bench, dirty), f"the dirty line {dirty:#x} of PARTID {WAITER} never reached "
                                                 f"memory in the flush")


@cocotb.test()
async def test_flush_beside_waiting_miss(dut):
    await run(dut, flush_beside_waiting_miss, budget=2 * 16 * 2048 + 20000)


# A reservation beside another PARTID's waiting misses
async def reserved_beside_waiters(bench):
    reserve = 4
    v = bench.variant
    await set_config(bench, p7=dict(mshr=mshr_field(reserve, MSHRS)))
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    stop = []
    start = bench.cycle()
    tasks, _ = await steady_misses(bench, HOLDER, range(30), 3, stop)
    await bench.until(lambda: len(reads_at_memory(bench, HOLDER)) == MSHRS - reserve, limit=2000,
                      what=f"PARTID {HOLDER} holding all {MSHRS - reserve} unreserved MSHRs")
    await bench.cycles(MEMORY_LATENCY + 50)

    # rounds within the reservation, then two misses beyond it
    bound = lifetime(bench)
    late = []
    rows = []
    for index, count in enumerate((reserve,) * 3 + (reserve + 2,) * 3):
        first = len(bench.read_log)
        open_reads = upstream_reads_of(bench, HOLDER)
        addresses = [bench.address(0, v.sets - 60 + 8 * index + k, 9) for k in range(count)]
        tasks_round = [cocotb.start_soon(bench.ports[0].read(addr, 64, arid=30 + k % 2, partid=RESERVED))
                       for k, addr in enumerate(addresses)]
        for task in tasks_round:
            result = await task
            bench.expect(result.resp == axi.OKAY, f"read of PARTID {RESERVED} got {result.resp}")
        waits = []
        for addr in addresses:
            accepted = accepted_at(bench, first, addr)
            issued = first_memory_read(bench, addr, RESERVED)
            if issued is None:
                bench.expect(False, f"read {addr:#x} of PARTID {RESERVED} never reached memory")
                continue
            waits.append(issued - accepted)
            # Beyond the reservation a miss needs a pooled MSHR, so it is held to one
            # lifetime from the first free after its AR.
            ready = accepted if count == reserve else first_free_after(bench, HOLDER, accepted)
            if ready is None or issued - ready > bound:
                late.append((index, addr, issued - accepted))
        rows.append((open_reads, sorted(waits)))
        await bench.cycles(bench.rng.randrange(64))
    stop.append(True)
    for task in tasks:
        await task
    bypassed = await check_bypasses(bench, (HOLDER, RESERVED))

    most = most_outstanding(bench, HOLDER, start)
    report(bench, f"reservation beside waiting misses ({v.name}): per round PARTID {HOLDER}'s open reads and "
                  f"PARTID {RESERVED}'s cycles from AR to memory {rows}; bound {bound} from the AR within the "
                  f"reservation and from the first free beyond it; PARTID {HOLDER} at most {most} outstanding; "
                  f"BYPASS {bypassed}")
    for index, (open_reads, _) in enumerate(rows):
        bench.expect(open_reads > MSHRS - reserve + QUEUE, f"round {index}: PARTID {HOLDER} had only "
                                                           f"{open_reads} reads open, so few of its misses waited")
    bench.expect(not late, f"misses of PARTID {RESERVED} late against one MSHR lifetime ({bound}): {late[:6]}")
    bench.expect(most == MSHRS - reserve, f"PARTID {HOLDER} reached {most} reads outstanding, the pool beside "
                                          f"a reservation of {reserve} holds {MSHRS - reserve}")


@cocotb.test()
async def test_reserved_beside_waiters(dut):
    await run(dut, reserved_beside_waiters, budget=40000)


# A read of a line with a write record is never queued, and must still get an
# MSHR while its PARTID's frees go to waiting misses
async def record_miss_at_cap(bench, cap=8, write_latency=400):
    v = bench.variant
    port = bench.ports[0]
    await set_config(bench, p1=dict(mshr=mshr_field(0, cap)))
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(write_latency, write_latency))
    stop = []
    tasks, served = await steady_misses(bench, HOLDER, range(12), 2, stop)
    await bench.cycles(2 * lifetime(bench))

    # a write-through whose B is slow, then a read of its line
    line = bench.address(0, v.sets - 20, 9)
    data = bench.random_bytes(8)
    written = await port.write(line + 24, data, awid=1, partid=HOLDER)
    bench.expect(written.resp == axi.OKAY, f"partial write miss of {line:#x} got {written.resp}")
    await bench.until(lambda: memory_writes_to(bench, line), limit=500, what=f"write-through of {line:#x}")
    first = len(bench.read_log)
    open_reads = upstream_reads_of(bench, HOLDER)
    reread = cocotb.start_soon(port.read(line, 64, arid=20, partid=HOLDER))
    await bench.until(lambda: any(t.addr == line for t in bench.read_log[first:]), limit=200,
                      what=f"AR of the read of {line:#x}")
    accepted = accepted_at(bench, first, line)
    served_before = served[0]
    await bench.until(lambda: not any(w["addr"] == line for w in bench.monitor.mem_writes[0].values()),
                      limit=2 * write_latency, what=f"memory B of the write-through of {line:#x}")
    answered = bench.cycle()
    freed = first_free_after(bench, HOLDER, accepted)
    ready = max(answered, freed if freed is not None else answered)

    # The reads of PARTID 1 open at its AR come first in age order, a cap's worth
    # in each MSHR lifetime.
    bound = -(-open_reads // cap) * lifetime(bench)
    issued = await wait_memory_read(bench, line, HOLDER, ready - bench.cycle() + 4 * bound,
                                    f"memory read of {line:#x} after its write's B")
    result = await reread
    served_during = served[0] - served_before
    stop.append(True)
    for task in tasks:
        await task

    report(bench, f"record miss at the cap ({v.name}): {open_reads} reads of PARTID {HOLDER} open; the read "
                  f"reached memory {issued - answered} cycles after the write's B and "
                  f"{issued - freed if freed is not None else None} after the first free after its AR (bound "
                  f"{bound} from the later); {served_during} other reads of PARTID {HOLDER} served meanwhile")
    bench.expect(open_reads > cap + QUEUE, f"only {open_reads} reads of PARTID {HOLDER} open, so few of its misses "
                                           f"waited")
    bench.expect(issued - ready <= bound, f"the read of {line:#x} reached memory {issued - ready} cycles after the "
                                          f"later of its write's B and the first free, more than the {bound} in "
                                          f"which the {open_reads} reads open before it could be served")
    bench.expect(result.resp == axi.OKAY and result.data[24:32] == data,
                 f"read of {line:#x} after the write's B: {result.resp}, written bytes "
                 f"{'present' if result.data[24:32] == data else 'missing'}")
    bench.expect(served_during > 0, f"PARTID {HOLDER} had no other read served while the read of {line:#x} waited")


@cocotb.test()
async def test_record_miss_at_cap(dut):
    await run(dut, record_miss_at_cap, budget=20000)


# Refused reads of one PARTID that end as hits must not hold up another
# PARTID's waiting misses
async def refused_reads_hit(bench):
    port = bench.ports[0]
    v = bench.variant
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    start = bench.cycle()
    held = await hold_every_mshr(bench, list(range(24)), first_set=100, tag=8, latency=600)
    extra = [bench.address(0, 200 + k, 8) for k in range(QUEUE)]
    waiting = [cocotb.start_soon(port.read(addr, 64, arid=24 + k % 4, partid=HOLDER))
               for k, addr in enumerate(extra)]
    await bench.cycles(60)

    # reads of PARTID 2 find no MSHR, then PARTID 3 writes their lines whole
    lines = [bench.address(0, 910 + k, 3) for k in range(2)]
    reads = [cocotb.start_soon(port.read(addr, 64, arid=30 + k, partid=WAITER)) for k, addr in enumerate(lines)]
    await bench.cycles(60)
    writes = [cocotb.start_soon(port.write(addr, bench.random_bytes(64), awid=1 + k, partid=OTHER))
              for k, addr in enumerate(lines)]

    bound = lifetime(bench)
    issued = []
    for addr in extra:
        cycle = await wait_memory_read(bench, addr, HOLDER, 600 + 4 * bound,
                                       f"memory read of the waiting miss {addr:#x} of PARTID {HOLDER}")
        issued.append(cycle)
    freed = first_free(bench, start)
    for task in reads + writes + waiting:
        result = await task
        bench.expect(result.resp == axi.OKAY, f"request of the refused-read case got {result.resp}")
    for event in held:
        await event.wait()
    b_cycles = [t.b_cycle for t in bench.monitor.aw_log if t.addr in lines and t.b_cycle is not None]
    fetched = [q for q in bench.memory_read_log if q["addr"] in lines]
    report(bench, f"refused reads that hit ({v.name}): the {QUEUE} waiting misses of PARTID {HOLDER} reached memory "
                  f"{[cycle - freed for cycle in issued]} cycles after the first free (bound {bound}); PARTID "
                  f"{OTHER}'s whole-line writes got B {[cycle - freed for cycle in b_cycles]} cycles from it, and "
                  f"{len(fetched)} of PARTID {WAITER}'s two lines were fetched")
    late = [cycle - freed for cycle in issued if cycle - freed > bound]
    bench.expect(not late, f"waiting misses of PARTID {HOLDER} reached memory {late} cycles after the first free, "
                           f"more than one MSHR lifetime ({bound})")


@cocotb.test()
async def test_refused_reads_hit(dut):
    await run(dut, refused_reads_hit, budget=20000)


# Requests of another PARTID to the line of a waiting miss. CAPPED reads a
# held line that answers late and then the line, so the second miss waits for
# its one MSHR, and READER takes the line meanwhile.
CAPPED, READER, REFUSED = HOLDER, RESERVED, WAITER
LINE_LATENCY = 20
HELD_LATENCY = 300

# READER's request needs only its own MSHR or fill-queue entry. A hit takes at
# most 14 cycles and memory 20 more plus the beats, about 50 cycles in all, so
# 120 leaves margin and is still far ahead of the held line's data.
SERVED_BOUND = 120

# From the resource a waiting request needs becoming free to its next step
FREED_BOUND = 64

# FILL_BW RATE 16 (one line every 4,096 cycles) with BURST 1, regulated
SLOW_FILLS = (1 << 16) | 16
FILL_TOKEN_CYCLES = 4096


async def waiting_line_config(bench, capped=None, refused=None):
    partids = {f"p{CAPPED}": dict(mshr=mshr_field(0, 1), **(capped or {})),
               f"p{READER}": dict(mshr=mshr_field(4, MSHRS))}
    if refused:
        partids[f"p{REFUSED}"] = refused
    await set_config(bench, **partids)
    bench.memory[0].set_latency(read=(LINE_LATENCY, LINE_LATENCY), write=(20, 20))


def line_reads(bench, addr):
    return [q for q in bench.memory_read_log if q["addr"] == addr]


def upstream_read(bench, first, addr, partid):
    return next(t for t in bench.read_log[first:] if t.addr == addr and t.user & 0x1F == partid)


def upstream_write(bench, addr, partid):
    return next(t for t in reversed(bench.monitor.aw_log) if t.addr == addr and t.user & 0x1F == partid)


async def accepted(bench, first, addr):
    await bench.until(lambda: any(t.addr == addr for t in bench.read_log[first:]), limit=200,
                      what=f"AR of the read of {addr:#x}")


async def park_miss(bench, held, line, token=True):
    """CAPPED's read of held takes its one MSHR, and its read of line waits."""
    port = bench.ports[0]
    bench.memory[0].line_latency[held // 64] = HELD_LATENCY
    first = len(bench.read_log)
    holder = cocotb.start_soon(port.read(held, 64, arid=1, partid=CAPPED))
    if token:
        await wait_memory_read(bench, held, CAPPED, 200, f"memory read of {held:#x}")
    else:
        await accepted(bench, first, held)
    await bench.cycles(10)
    waiter = cocotb.start_soon(port.read(line, 64, arid=2, partid=CAPPED))
    await accepted(bench, first, line)
    await bench.cycles(30)
    if line_reads(bench, line):
        raise TestFailure(f"the read of {line:#x} reached memory while PARTID {CAPPED} held its one MSHR")
    return first, holder, waiter


def check_owner(bench, addr, partid, dirty=None):
    entry = bench.backdoor.find(addr)
    if entry is None:
        bench.expect(False, f"line {addr:#x} is not in the cache")
        return
    bench.expect(entry.owner == partid, f"line {addr:#x} is owned by PARTID {entry.owner}, expected {partid}")
    if dirty is not None:
        bench.expect(entry.dirty == dirty, f"line {addr:#x} dirty {entry.dirty}, expected {dirty}")


# Another PARTID's read takes its own MSHR, and the waiting miss joins it
async def waiting_line_other_read(bench, rounds=8):
    port = bench.ports[0]
    await waiting_line_config(bench)
    CapWatch(bench, 0)
    rows = []
    lines = []
    for index in range(rounds):
        held = bench.address(0, 300 + index, 5)
        line = bench.address(0, 600 + index, 5)
        lines.append(line)
        first, holder, waiter = await park_miss(bench, held, line)
        other = await port.read(line, 64, arid=3, partid=READER)
        for name, result in (("other", other), ("waiting", await waiter), ("held", await holder)):
            bench.expect(result.resp == axi.OKAY, f"round {index}: {name} read got {result.resp}")

        reader = upstream_read(bench, first, line, READER)
        waiting = upstream_read(bench, first, line, CAPPED)
        data_at = line_reads(bench, held)[0]["first_r_cycle"]
        fetches = line_reads(bench, line)
        rows.append((reader.done_cycle - reader.ar_cycle, data_at - reader.ar_cycle,
                     waiting.done_cycle - reader.ar_cycle, [q["user"] & 0x1F for q in fetches]))
        bench.expect(reader.done_cycle - reader.ar_cycle <= SERVED_BOUND,
                     f"round {index}: PARTID {READER}'s read of {line:#x} took "
                     f"{reader.done_cycle - reader.ar_cycle} cycles, bound {SERVED_BOUND}")
        bench.expect(reader.done_cycle < data_at and waiting.done_cycle < data_at,
                     f"round {index}: reads of {line:#x} done {reader.done_cycle - data_at} and "
                     f"{waiting.done_cycle - data_at} cycles after the held line's data")
        bench.expect([q["user"] & 0x1F for q in fetches] == [READER],
                     f"round {index}: memory reads of {line:#x} by PARTIDs {[q['user'] & 0x1F for q in fetches]}, "
                     f"expected one by {READER}")

    await bench.wait_quiet()
    for line in lines:
        check_owner(bench, line, READER)
    report(bench, f"waiting line, other read ({bench.variant.name}): per round PARTID {READER}'s read done, the "
                  f"held line's data and the waiting read done, cycles after the AR, and the PARTIDs that read "
                  f"the line from memory: {rows}; bound {SERVED_BOUND}")


@cocotb.test()
async def test_waiting_line_other_read(dut):
    await run(dut, waiting_line_other_read, budget=12000)


# A whole-line write installs at once, and the waiting miss reads its bytes
async def waiting_line_other_write(bench, rounds=4):
    port = bench.ports[0]
    await waiting_line_config(bench)
    rows = []
    lines = []
    for index in range(rounds):
        held = bench.address(0, 300 + index, 5)
        line = bench.address(0, 600 + index, 5)
        lines.append(line)
        data = bench.random_bytes(64)
        first, holder, waiter = await park_miss(bench, held, line)
        written = await port.write(line, data, awid=3, partid=READER)
        result = await waiter
        await holder
        bench.expect(written.resp == axi.OKAY, f"round {index}: whole-line write got {written.resp}")
        bench.expect(result.resp == axi.OKAY and result.data == data,
                     f"round {index}: waiting read of {line:#x} got {result.resp}, "
                     f"{sum(a != b for a, b in zip(result.data, data))} bytes differ from the write")

        write = upstream_write(bench, line, READER)
        waiting = upstream_read(bench, first, line, CAPPED)
        data_at = line_reads(bench, held)[0]["first_r_cycle"]
        fetches = len(line_reads(bench, line))
        rows.append((write.b_cycle - write.aw_cycle, data_at - write.aw_cycle,
                     waiting.done_cycle - write.aw_cycle, fetches))
        bench.expect(write.b_cycle - write.aw_cycle <= SERVED_BOUND,
                     f"round {index}: whole-line write of {line:#x} got its B "
                     f"{write.b_cycle - write.aw_cycle} cycles after its AW, bound {SERVED_BOUND}")
        bench.expect(write.b_cycle < data_at and waiting.done_cycle < data_at,
                     f"round {index}: B and waiting read of {line:#x} {write.b_cycle - data_at} and "
                     f"{waiting.done_cycle - data_at} cycles after the held line's data")
        bench.expect(fetches == 0, f"round {index}: {fetches} memory reads of {line:#x}, which a whole-line "
                                   f"write installs")

    await bench.wait_quiet()
    for line in lines:
        check_owner(bench, line, READER, dirty=True)
    report(bench, f"waiting line, whole-line write ({bench.variant.name}): per round the B, the held line's data "
                  f"and the waiting read done, cycles after the AW, and the memory reads of the line: {rows}; "
                  f"bound {SERVED_BOUND}")


@cocotb.test()
async def test_waiting_line_other_write(dut):
    await run(dut, waiting_line_other_write, budget=8000)


# A write-through holds the waiting miss until its memory B
async def waiting_line_partial_write(bench, rounds=3):
    port = bench.ports[0]
    await waiting_line_config(bench)

    # The memory B comes after the held line's data, so that only the write
    # holds the waiting miss's memory read once CAPPED's MSHR is free.
    write_latency = HELD_LATENCY + 100
    bench.memory[0].set_latency(read=(LINE_LATENCY, LINE_LATENCY), write=(write_latency, write_latency))
    rows = []
    for index in range(rounds):
        held = bench.address(0, 300 + index, 5)
        line = bench.address(0, 600 + index, 5)

        # The last round writes the line again once the first write-through has
        # left, so the read must follow the second B.
        offsets = (16, 40) if index == rounds - 1 else (16,)
        data = {offset: bench.random_bytes(8) for offset in offsets}
        first, holder, waiter = await park_miss(bench, held, line)
        for count, offset in enumerate(offsets):
            if count:
                await bench.until(lambda: len([w for w in bench.memory_write_log if w["addr"] == line]) == count,
                                  limit=100, what=f"write-through {count} of {line:#x}")
            written = await port.write(line + offset, data[offset], awid=3, partid=READER)
            bench.expect(written.resp == axi.OKAY, f"round {index}: partial write got {written.resp}")
        result = await waiter
        await holder
        for offset, value in data.items():
            bench.expect(result.resp == axi.OKAY and result.data[offset:offset + 8] == value,
                         f"round {index}: waiting read of {line:#x} got {result.resp}, bytes written at "
                         f"{offset} {'present' if result.data[offset:offset + 8] == value else 'missing'}")

        writes = [upstream_write(bench, line + offset, READER) for offset in offsets]
        start = writes[0].aw_cycle
        freed = line_reads(bench, held)[0]["last_r_cycle"]
        through = [w for w in bench.memory_write_log if w["addr"] == line]
        fetches = line_reads(bench, line)
        answered = [w.get("b_cycle") for w in through]
        fetched = fetches[0]["cycle"] if fetches else None
        rows.append(([w.b_cycle - w.aw_cycle for w in writes], freed - start,
                     [cycle - start if cycle else None for cycle in answered],
                     [q["cycle"] - start for q in fetches]))
        for write in writes:
            bench.expect(write.b_cycle - write.aw_cycle <= SERVED_BOUND,
                         f"round {index}: partial write of {write.addr:#x} got its B "
                         f"{write.b_cycle - write.aw_cycle} cycles after its AW, bound {SERVED_BOUND}")
        bench.expect([w["user"] & 0x1F for w in through] == [READER] * len(offsets),
                     f"round {index}: memory writes of {line:#x} by PARTIDs {[w['user'] & 0x1F for w in through]}, "
                     f"expected {len(offsets)} by {READER}, one for each partial write")
        bench.expect([q["user"] & 0x1F for q in fetches] == [CAPPED],
                     f"round {index}: memory reads of {line:#x} by PARTIDs {[q['user'] & 0x1F for q in fetches]}, "
                     f"expected one by {CAPPED}")
        if not answered or None in answered or fetched is None:
            continue
        last = max(answered)
        if answered[0] <= freed:
            raise TestFailure(f"round {index}: the write-through's memory B at {answered[0]} came before the held "
                              f"line freed the MSHR at {freed}")
        bench.expect(last < fetched <= last + FREED_BOUND,
                     f"round {index}: memory read of {line:#x} {fetched - last} cycles after the last "
                     f"write-through's memory B, expected after it and within {FREED_BOUND}")

    report(bench, f"waiting line, partial write ({bench.variant.name}): per round the Bs, the held line's last R "
                  f"beat, the write-throughs' memory Bs and the memory reads of the line, cycles after the first "
                  f"AW: {rows}; bounds {SERVED_BOUND} for a B and {FREED_BOUND} from the last memory B to the read")


@cocotb.test()
async def test_waiting_line_partial_write(dut):
    await run(dut, waiting_line_partial_write, budget=10000)


# Another PARTID's read needs none of the waiting PARTID's fill tokens
async def waiting_line_regulated(bench):
    port = bench.ports[0]
    await waiting_line_config(bench, capped=dict(fill_bw=SLOW_FILLS))

    # the one token goes to a first line, so the held line waits for the next
    spent = bench.address(0, 299, 5)
    result = await port.read(spent, 64, arid=1, partid=CAPPED)
    bench.expect(result.resp == axi.OKAY, f"read of {spent:#x} got {result.resp}")
    spent_at = line_reads(bench, spent)[0]["cycle"]
    held = bench.address(0, 300, 5)
    line = bench.address(0, 600, 5)
    first, holder, waiter = await park_miss(bench, held, line, token=False)
    if line_reads(bench, held):
        raise TestFailure(f"the read of {held:#x} reached memory with no token of PARTID {CAPPED}")
    other = await port.read(line, 64, arid=3, partid=READER)
    result = await waiter
    bench.expect(other.resp == axi.OKAY and result.resp == axi.OKAY,
                 f"reads of {line:#x} got {other.resp} and {result.resp}")
    await holder

    reader = upstream_read(bench, first, line, READER)
    waiting = upstream_read(bench, first, line, CAPPED)
    fetches = [q["user"] & 0x1F for q in line_reads(bench, line)]
    issued = line_reads(bench, held)[0]["cycle"]
    report(bench, f"waiting line, regulated ({bench.variant.name}): PARTID {READER}'s read done "
                  f"{reader.done_cycle - reader.ar_cycle} cycles after its AR (bound {SERVED_BOUND}), the waiting "
                  f"read {waiting.done_cycle - reader.ar_cycle}, the held line at memory "
                  f"{issued - reader.ar_cycle} and {issued - spent_at} after the token was spent; memory reads of "
                  f"the line by PARTIDs {fetches}")
    bench.expect(reader.done_cycle - reader.ar_cycle <= SERVED_BOUND,
                 f"PARTID {READER}'s read of {line:#x} took {reader.done_cycle - reader.ar_cycle} cycles, bound "
                 f"{SERVED_BOUND}")
    bench.expect(waiting.done_cycle < issued, f"the waiting read of {line:#x} done {waiting.done_cycle - issued} "
                                              f"cycles after the held line went to memory on PARTID {CAPPED}'s "
                                              f"next token")
    bench.expect(fetches == [READER], f"memory reads of {line:#x} by PARTIDs {fetches}, expected one by {READER}")
    bench.expect(issued - spent_at >= FILL_TOKEN_CYCLES - 8,
                 f"the held line reached memory {issued - spent_at} cycles after PARTID {CAPPED} spent its one "
                 f"token, so it did not wait {FILL_TOKEN_CYCLES} cycles for the next")


@cocotb.test()
async def test_waiting_line_regulated(dut):
    await run(dut, waiting_line_regulated, budget=20000)


# A read that may not take an MSHR is refused and joins the waiting miss later
async def waiting_line_refused_reader(bench, rounds=2):
    port = bench.ports[0]
    own_latency = 3 * HELD_LATENCY
    await waiting_line_config(bench, refused=dict(mshr=mshr_field(0, 1)))
    rows = []
    for index in range(rounds):
        own = bench.address(0, 900 + index, 5)
        held = bench.address(0, 300 + index, 5)
        line = bench.address(0, 600 + index, 5)
        bench.memory[0].line_latency[own // 64] = own_latency
        busy = cocotb.start_soon(port.read(own, 64, arid=4, partid=REFUSED))
        await wait_memory_read(bench, own, REFUSED, 200, f"memory read of {own:#x}")
        first, holder, waiter = await park_miss(bench, held, line)
        refused = cocotb.start_soon(port.read(line, 64, arid=5, partid=REFUSED))
        for name, task in (("waiting", waiter), ("refused", refused), ("held", holder), ("own", busy)):
            result = await task
            bench.expect(result.resp == axi.OKAY, f"round {index}: {name} read got {result.resp}")

        reader = upstream_read(bench, first, line, REFUSED)
        fetches = line_reads(bench, line)
        own_data = line_reads(bench, own)[0]["first_r_cycle"]
        filled = fetches[0]["last_r_cycle"] if fetches else None
        rows.append((reader.done_cycle - reader.ar_cycle, own_data - reader.ar_cycle,
                     [q["last_r_cycle"] - reader.ar_cycle for q in fetches]))
        bench.expect([q["user"] & 0x1F for q in fetches] == [CAPPED],
                     f"round {index}: memory reads of {line:#x} by PARTIDs {[q['user'] & 0x1F for q in fetches]}, "
                     f"expected one by {CAPPED}")
        bench.expect(reader.done_cycle < own_data,
                     f"round {index}: PARTID {REFUSED}'s read of {line:#x} done {reader.done_cycle - own_data} "
                     f"cycles after the data of its own outstanding miss, so it waited for its own MSHR")
        if filled is not None:
            bench.expect(reader.done_cycle <= filled + FREED_BOUND,
                         f"round {index}: PARTID {REFUSED}'s read of {line:#x} done {reader.done_cycle - filled} "
                         f"cycles after the line's last R beat at memory, bound {FREED_BOUND}")

    report(bench, f"waiting line, refused reader ({bench.variant.name}): per round PARTID {REFUSED}'s read done, "
                  f"its own miss's data and the line's last R beats at memory, cycles after its AR: {rows}; "
                  f"bound {FREED_BOUND} after the line's last R beat")


@cocotb.test()
async def test_waiting_line_refused_reader(dut):
    await run(dut, waiting_line_refused_reader, budget=10000)


# A reader with a waiting miss of its own takes the next free of its PARTID
# for a refused read of the line, rather than waiting for the line's miss
async def waiting_line_reader_waits(bench):
    port = bench.ports[0]
    own_latency = HELD_LATENCY
    await waiting_line_config(bench, capped=dict(fill_bw=SLOW_FILLS), refused=dict(mshr=mshr_field(0, 1)))

    # CAPPED spends its one token, so its held line waits for the next
    spent = bench.address(0, 299, 5)
    result = await port.read(spent, 64, arid=1, partid=CAPPED)
    bench.expect(result.resp == axi.OKAY, f"read of {spent:#x} got {result.resp}")

    # REFUSED holds its one MSHR and has a miss of another line waiting. The
    # queued line answers late, so a free handed to it would keep the MSHR
    # from the read of the line for that long.
    own = bench.address(0, 900, 5)
    queued = bench.address(0, 901, 5)
    bench.memory[0].line_latency[own // 64] = own_latency
    bench.memory[0].line_latency[queued // 64] = 3 * HELD_LATENCY
    busy = cocotb.start_soon(port.read(own, 64, arid=4, partid=REFUSED))
    await wait_memory_read(bench, own, REFUSED, 200, f"memory read of {own:#x}")
    held = bench.address(0, 300, 5)
    line = bench.address(0, 600, 5)
    first, holder, waiter = await park_miss(bench, held, line, token=False)
    behind = cocotb.start_soon(port.read(queued, 64, arid=6, partid=REFUSED))
    await accepted(bench, first, queued)
    await bench.cycles(20)
    if line_reads(bench, queued):
        raise TestFailure(f"the read of {queued:#x} reached memory while PARTID {REFUSED} held its one MSHR")

    refused = await port.read(line, 64, arid=5, partid=REFUSED)
    bench.expect(refused.resp == axi.OKAY, f"PARTID {REFUSED}'s read of {line:#x} got {refused.resp}")
    for name, task in (("waiting", waiter), ("queued", behind), ("own", busy)):
        result = await task
        bench.expect(result.resp == axi.OKAY, f"{name} read got {result.resp}")

    reader = upstream_read(bench, first, line, REFUSED)
    waiting = upstream_read(bench, first, line, CAPPED)
    freed = line_reads(bench, own)[0]["last_r_cycle"]
    fetches = [q["user"] & 0x1F for q in line_reads(bench, line)]
    issued = line_reads(bench, held)
    report(bench, f"waiting line, reader with a waiting miss ({bench.variant.name}): PARTID {REFUSED}'s read of the "
                  f"line done {reader.done_cycle - freed} cycles after its own MSHR freed (bound {SERVED_BOUND}), "
                  f"the waiting read {waiting.done_cycle - freed}; memory reads of the line by PARTIDs {fetches}; "
                  f"the held line at memory {issued[0]['cycle'] - freed if issued else None}")
    bench.expect(reader.done_cycle <= freed + SERVED_BOUND,
                 f"PARTID {REFUSED}'s read of {line:#x} done {reader.done_cycle - freed} cycles after its own MSHR "
                 f"freed, bound {SERVED_BOUND}, so it waited for PARTID {CAPPED}'s miss of the line")
    bench.expect(fetches == [REFUSED], f"memory reads of {line:#x} by PARTIDs {fetches}, expected one by {REFUSED}")
    bench.expect(not issued or waiting.done_cycle < issued[0]["cycle"],
                 f"the waiting read of {line:#x} done after the held line went to memory on PARTID {CAPPED}'s "
                 f"next token")
    await holder


@cocotb.test()
async def test_waiting_line_reader_waits(dut):
    await run(dut, waiting_line_reader_waits, budget=20000)
