"""Random mixed traffic with backpressure on every side, stash writes, the
scrubber and a maintenance command in each half.

BLL_LONG_RUNS=1 runs ten times as many transactions (not set in CI).
"""

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import run  # noqa: E402
from dv.env.memory import random_pause  # noqa: E402
from dv.model import axi  # noqa: E402
from dv.model.llc_model import OP_INVAL, SCOPE_PARTID, SCOPE_RANGE, SCOPE_WAY, MaintCommand  # noqa: E402

SCALE = 10 if os.environ.get("BLL_LONG_RUNS") else 1


def random_request(bench, rng, slice_index, hot_sets):
    """One legal or error burst as keyword arguments for UpstreamPort."""
    v = bench.variant
    if rng.random() < 0.7:
        set_index = rng.choice(hot_sets)
        tag = rng.randrange(20)
    else:
        set_index = rng.randrange(v.sets)
        tag = rng.randrange(4)
    line = bench.address(slice_index, set_index, tag)
    kind = rng.random()
    if kind < 0.35:
        return dict(addr=line, length=64, size=v.size_full, burst=axi.INCR)
    if kind < 0.6:
        offset = rng.randrange(64)
        return dict(addr=line + offset, length=rng.randint(1, 64 - offset), size=v.size_full,
                    burst=axi.INCR)
    if kind < 0.8:
        size = rng.randrange(v.size_full + 1)
        offset = rng.randrange(0, 64, 1 << size)
        beats = rng.randint(1, (64 - offset) >> size)
        return dict(addr=line + offset, length=beats << size, size=size, burst=axi.INCR)
    if kind < 0.95:
        size = rng.randrange(3, v.size_full + 1)
        lengths = [n for n in (2, 4, 8, 16) if v.beat_bytes <= (n << size) <= 64]
        if lengths:
            length = rng.choice(lengths)
            window = length << size
            start = rng.randrange(0, window, 1 << size)
            # AxiMaster splits what it sees as a linear burst at 4 KB, so keep
            # wrapped bursts of the last line of a page aligned.
            if line % 4096 == 4096 - 64:
                start = 0
            return dict(addr=line + start, length=window, size=size, burst=axi.WRAP)
        return dict(addr=line, length=64, size=v.size_full, burst=axi.INCR)
    offset = rng.randrange(33, 64)
    return dict(addr=line + offset, length=rng.randint(64 - offset + 1, 64), size=v.size_full,
                burst=axi.INCR)


def random_partition(rng, variant, partids):
    """A legal PART_CFG for each PARTID: guarantees, ceilings, reservations, caps and
    rates. Outstanding limits stay at the totals, because the traffic does not keep
    within smaller ones."""
    fields = {}

    # Reservations that add up to 64 get the COMMIT rejected, and 63 leaves a
    # shared pool of one MSHR, so we draw both.
    reserve_left = rng.choice([63, 64])
    for partid in partids:
        guarantee = rng.choice([0, 0, rng.randint(1, 48), rng.randint(48, 400)])
        ceiling = rng.choice([variant.total_lines, rng.randint(max(guarantee, 24), guarantee + 600)])
        reserve = rng.randint(0, min(6, reserve_left))
        reserve_left -= reserve
        cap = rng.randint(max(1, reserve, 4), 64)
        cfg = dict(guarantee=guarantee, ceiling=ceiling, mshr=(cap << 8) | reserve,
                   stash_quota=rng.choice([0, rng.randint(1, 6), 64]))
        for name in ("fill_bw", "wb_bw"):
            if rng.random() < 0.5:
                cfg[name] = 0x80100000
            else:
                cfg[name] = (rng.randint(2, 16) << 16) | rng.randint(0x0800, 0x8000)
        fields[partid] = cfg
    return fields


async def commit_partition(bench, partids):
    valid = [p for p in partids if p < bench.variant.num_partids]
    for partid, cfg in random_partition(bench.rng, bench.variant, valid).items():
        await bench.configure(partid, **cfg)
    _, accepted = bench.model.config.expected_commit_status()
    status = await bench.commit()

    # a rejected draw leaves the active copy as it was, and traffic runs on under it
    if not accepted:
        r = bench.regs
        pending = await bench.apb.read(r.IRQ_STATUS)
        bench.expect(pending & r.IRQ_COMMIT_REJ, f"COMMIT {status:#x} rejected and IRQ_STATUS {pending:#x} "
                                                 f"lacks COMMIT_REJ")
        await bench.apb.write(r.IRQ_STATUS, r.IRQ_COMMIT_REJ)
        for partid in valid:
            active = await bench.apb.part_cfg(partid, "MSHR", active=True)
            wanted = bench.model.config.active[partid]["MSHR"]
            if active != wanted:
                bench.expect(False, f"PARTID {partid}: PART_ACTIVE MSHR {active:#x} after a rejected COMMIT, "
                                    f"expected {wanted:#x}")
                break
        bench.log.info("random partition rejected, COMMIT %#x", status)


def random_command(bench, rng, slice_index, hot_set, partids):
    """One maintenance command. An invalidate only covers a range of lines whose
    writes the workers hold back while it runs, because it may discard them."""
    v = bench.variant
    op = rng.randint(1, 3)
    scope = rng.randrange(4) if op != OP_INVAL else SCOPE_RANGE
    if scope == SCOPE_RANGE:
        low = max(0, hot_set - 2)
        high = min(v.sets - 1, hot_set + 2)
        return MaintCommand(op, scope, lo=bench.address(slice_index, low, 0),
                            hi=bench.address(slice_index, high, rng.choice([0, 0, 1])))
    if scope == SCOPE_PARTID:
        return MaintCommand(op, scope, partid=rng.choice(partids))
    if scope == SCOPE_WAY:
        return MaintCommand(op, scope, way=rng.randrange(16))
    return MaintCommand(op, scope)


def range_lines(bench, command):
    return [line * 64 for line in range(command.lo // 64, command.hi // 64 + 1)]


async def random_maintenance(bench, rng, slice_indices, hot_sets, partids, held):
    command = random_command(bench, rng, rng.choice(slice_indices), rng.choice(hot_sets), partids)
    loss = []
    if command.op == OP_INVAL:
        loss = range_lines(bench, command)
        held.update(loss)

        # writes already in flight to the range finish before the GO. A worker
        # may have passed its check just before, so its AW is waited for too.
        await bench.cycles(50)

        def range_writes():
            return any(t.addr // 64 * 64 in held for p in bench.monitor.ports
                       for q in p.writes.values() for t in q)
        await bench.until(lambda: not range_writes(), limit=20000, what="writes to the range done")
    maint_run = await mt.start(bench, command, exact=False, loss_lines=loss)
    bound = 8 * command.walk_bound(bench.variant, 64) + 20000
    await mt.wait_done(bench, maint_run, bound)
    mt.check_done(bench, maint_run, quiet=False)
    held.clear()
    bench.sample_rows(sorted(bench.touched), bench.cycle())
    bench.log.info("random maintenance %s: %d lines in scope at the GO, %d cycles", command,
                   len(maint_run.in_scope_at_go), maint_run.done_cycle - maint_run.go_cycle)


def plant_correctable(bench, rng, slice_indices, planted):
    """One data bit in a few valid lines, for the scrubber or a demand read to find."""
    for slice_index in slice_indices:
        entries = bench.backdoor.slice_entries(slice_index)
        for entry in rng.sample(entries, min(2, len(entries))):
            addr = bench.variant.line_address(slice_index, entry.set_index, entry.tag)
            bench.backdoor.flip_data(addr, [rng.randrange(64)], word=rng.randrange(8))
            planted.add((slice_index, addr))


async def random_traffic(bench, slice_indices, ids_per_port, transactions, partids):
    rng = bench.rng
    hot_sets = [rng.randrange(2, bench.variant.sets - 2) for _ in range(4)]
    await bench.set_epoch(256)
    bench.watch_occupancy(interval=2)
    bench.stash_used = True
    held = set()
    planted = set()
    await mt.set_scrub_interval(bench, rng.randint(1, 48))

    # backpressure and latency everywhere
    for slice_index in slice_indices:
        bench.memory[slice_index].set_latency(read=(8, 160), write=(4, 120))
        bench.memory[slice_index].set_backpressure(0.25)
        master = bench.ports[slice_index].master
        master.read_if.r_channel.set_pause_generator(random_pause(random.Random(rng.random()), 0.2))
        master.write_if.b_channel.set_pause_generator(random_pause(random.Random(rng.random()), 0.2))

    async def worker(slice_index, worker_id, count):
        port = bench.ports[slice_index]
        for _ in range(count):
            request = random_request(bench, rng, slice_index, hot_sets)
            partid = rng.choice(partids)
            lock = int(rng.random() < 0.05)
            stash = rng.random() < 0.3
            if rng.random() < 0.45 and request["addr"] // 64 * 64 not in held:
                await port.write(request["addr"], bench.random_bytes(request["length"]),
                                 awid=worker_id, partid=partid, stash=stash, burst=request["burst"],
                                 size=request["size"], lock=lock)
            else:
                await port.read(request["addr"], request["length"], arid=worker_id, partid=partid,
                                burst=request["burst"], size=request["size"], lock=lock)

    # two halves with a new partition each, committed in mid-traffic, and a
    # quiet-point check after each
    per_worker = max(1, transactions // (len(slice_indices) * ids_per_port) // 2)
    for _ in range(2):
        tasks = [cocotb.start_soon(worker(s, 16 + k * 5, per_worker))
                 for s in slice_indices for k in range(ids_per_port)]
        await bench.cycles(rng.randint(100, 600))
        await commit_partition(bench, partids)
        await random_maintenance(bench, rng, slice_indices, hot_sets, partids, held)
        for task in tasks:
            await task
        await bench.check_occupancy()
        plant_correctable(bench, rng, slice_indices, planted)

    # read back every line written, with no backpressure left
    for slice_index in slice_indices:
        bench.memory[slice_index].set_backpressure(0)
        master = bench.ports[slice_index].master
        for channel in (master.read_if.r_channel, master.write_if.b_channel):
            channel.clear_pause_generator()
            channel.pause = False
    for slice_index in slice_indices:
        for line in sorted(bench.model.ownership.lines[slice_index]):
            await bench.ports[slice_index].read(line * 64, 64, arid=1, partid=0)

    # the only log entries are corrections of the planted bits
    await mt.set_scrub_interval(bench, 0)
    await bench.wait_quiet()
    found = set()
    while (entry := await bench.pop_log()) is not None:
        key = (entry["slice"], entry["addr"])
        bench.expect(entry["type"] == bench.regs.ERR_DATA_CORR and key in planted,
                     f"error log entry {entry} is not the correction of a planted bit")
        found.add(key)
    bench.log.info("random: %d correctable bits planted, %d lines logged", len(planted), len(found))


async def random_one_slice(bench):
    partids = [0, 3, 7, 12, 21, 31] if bench.variant.num_partids == 32 else [0, 3, 7, 12, 15, 20]
    await random_traffic(bench, [0], 8, 400 * SCALE, partids)


@cocotb.test()
async def test_random_one_slice(dut):
    await run(dut, random_one_slice, budget=120000 * SCALE)


async def random_several_slices(bench):
    await random_traffic(bench, list(bench.slices), 4, 400 * SCALE, [1, 2, 5, 9])


@cocotb.test()
async def test_random_several_slices(dut):
    slices = (0, 1, 2) if len(dut.s_axi_arvalid) == 8 else (0, 1, 2, 3)
    await run(dut, random_several_slices, budget=120000 * SCALE, slices=slices)


async def every_partid(bench):
    v = bench.variant
    r = bench.regs
    port = bench.ports[0]
    partids = list(range(v.num_partids))

    # each PARTID installs one line by a whole-line write and one by a read miss
    events = []
    for partid in partids:
        events.append(port.start_write(bench.address(0, 300 + partid, 0), bench.random_bytes(64),
                                       awid=partid % 8, partid=partid))
        events.append(port.start_read(bench.address(0, 300 + partid, 1), 64, arid=partid % 8,
                                      partid=partid))
    for event in events:
        await event.wait()
    await bench.check_occupancy()

    await random_traffic(bench, [0], 8, 240 * SCALE, partids)
    status = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(not status & r.IRQ_PARTID_ERR, "IRQ_STATUS.PARTID_ERR set with every PARTID in range")
    if v.num_partids == 32:
        return

    # AxUSER values past the variant's PARTIDs are served as PARTID 0 and counted
    before = await bench.apb.read(r.PARTID_ERR_COUNT)
    outside = range(v.num_partids, 32)
    events = []
    for k, value in enumerate(outside):
        events.append(port.start_write(bench.address(0, 400 + k, 0), bench.random_bytes(64),
                                       awid=k % 8, partid=value))
        events.append(port.start_read(bench.address(0, 400 + k, 1), 64, arid=k % 8, partid=value))
    for event in events:
        await event.wait()
    after = await bench.apb.read(r.PARTID_ERR_COUNT)
    bench.expect(after - before == 2 * len(outside),
                 f"PARTID_ERR_COUNT moved by {after - before} for {2 * len(outside)} requests out of range")
    status = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(status & r.IRQ_PARTID_ERR, "IRQ_STATUS.PARTID_ERR not set by PARTIDs out of range")
    await bench.check_occupancy()


@cocotb.test()
async def test_random_every_partid(dut):
    # srv maintenance walks alone take over 20,000 cycles each
    await run(dut, every_partid, budget=400000 * SCALE)


def burst_pause(rng, probability, longest):
    """Pauses that come in runs, so several bursts can be held back and then let go."""
    while True:
        if rng.random() < probability:
            for _ in range(rng.randint(1, longest)):
                yield True
        else:
            yield False


def meeting_span(rng, word, partial):
    """Offset and length of a write that meets word `word` of its line. A partial
    span stays inside the word and never covers it whole."""
    low = 8 * word
    if partial:
        start = low + rng.randrange(8)
        end = rng.randint(start + 1, low + 8)
        if start == low and end == low + 8:
            end -= 1
        return start, end - start
    kind = rng.random()
    if kind < 0.3:
        return low, 8
    if kind < 0.5:
        return 0, 64
    start = rng.randrange(max(0, low - 12), low + 8)
    end = rng.randint(max(start, low) + 1, min(64, low + 20))
    return start, end - start


def any_span(rng):
    """Offset and length of a write anywhere in a line, mostly inside one word."""
    kind = rng.random()
    if kind < 0.6:
        return meeting_span(rng, rng.randrange(8), True)
    if kind < 0.85:
        start = rng.randrange(60)
        return start, rng.randint(2, min(24, 64 - start))
    if kind < 0.95:
        return 8 * rng.randrange(8), 8
    return 0, 64


def write_shape(rng, variant, start, length):
    """INCR at full size, or a narrow INCR when the span is aligned to a smaller size."""
    sizes = [s for s in range(variant.size_full) if start % (1 << s) == 0 and length % (1 << s) == 0]
    if sizes and rng.random() < 0.3:
        return rng.choice(sizes)
    return variant.size_full


def memory_order_problems(bench, writes, memory_writes):
    """Two writes of one AWID to one line take effect in AW order, and memory
    gets the writes of a line in the order they were decided. So where both
    went to memory as write-throughs, the later AW must come second there. A
    memory write is traced to the upstream write whose bytes it carries, and
    only an exact, unique match counts."""
    v = bench.variant
    sources = {}
    for txn in writes:
        if txn.port == 0 and txn.data:
            sources.setdefault(frozenset(txn.data.items()), []).append(txn)
    latest = {}
    problems = []
    traced = 0
    for request in memory_writes:
        if request["slice"] != 0:
            continue
        data = {}
        for beat, (word, strobe) in enumerate(zip(request["data"], request["strobes"])):
            base = request["addr"] + beat * v.beat_bytes
            for lane in range(v.beat_bytes):
                if (strobe >> lane) & 1:
                    data[base + lane] = (word >> (8 * lane)) & 0xFF
        matches = sources.get(frozenset(data.items()), [])
        if len(data) == 64 or len(matches) != 1:
            continue
        txn = matches[0]
        traced += 1
        txn.memory_cycle = request["cycle"]
        key = (request["addr"], txn.awid)
        before = latest.get(key)
        if before is not None and before.seq > txn.seq:
            problems.append(f"line {request['addr']:#x}: the write of AWID {txn.awid} to {txn.addr:#x} "
                            f"({len(txn.data)} bytes, AW at cycle {txn.aw_cycle}, B at {txn.b_cycle}) "
                            f"reached memory at cycle {request['cycle']}, after the write to "
                            f"{before.addr:#x} ({len(before.data)} bytes, AW at {before.aw_cycle}, B at "
                            f"{before.b_cycle}) that follows it, at cycle {before.memory_cycle}")
        if before is None or txn.seq > before.seq:
            latest[key] = txn
    return problems, traced


async def write_order_rounds(bench, rounds):
    """Rounds of partial and whole-line writes of a few IDs to a few lines of one
    slice. At the start of a round every target line is clean in the cache and
    carries an uncorrectable word, so the first partial write there is answered
    ACCEPT_LATE and then RETRY, and partial writes to the other clean lines of
    those sets hold the set lock while their old words are checked.

    All traffic is of PARTID 0. Lines of a PARTID within its guarantee and
    margin are never evicted for another PARTID, so with many PARTIDs the
    target sets would soon be full of such lines, and the reads that should
    install the next round's lines would bypass."""
    v = bench.variant
    rng = bench.rng
    port = bench.ports[0]
    master = port.master
    order_id, lock_ids, read_ids, pressure_ids = 6, (9, 12), (1, 2, 3), (4, 5)
    base = rng.randrange(8, v.sets - 32) & ~3
    target_sets = [base + bank for bank in range(4)]
    pressure_lines = {bank: [bench.address(0, base + 16 + bank, k) for k in range(4)] for bank in range(4)}
    every_pressure_line = [a for lines in pressure_lines.values() for a in lines]
    written = set()
    retries = 0
    planted_total = 0
    write_throughs = 0

    # backpressure on every channel but AR and AW
    bench.memory[0].set_latency(read=(8, 120), write=(4, 80))
    bench.memory[0].set_backpressure(0.2)
    master.write_if.w_channel.set_pause_generator(burst_pause(random.Random(rng.random()), 0.04, 24))
    master.read_if.r_channel.set_pause_generator(random_pause(random.Random(rng.random()), 0.15))
    master.write_if.b_channel.set_pause_generator(random_pause(random.Random(rng.random()), 0.15))

    for round_index in range(rounds):
        tag = 1 + 3 * round_index
        planted_lines = [bench.address(0, s, tag) for s in target_sets]
        lock_lines = [bench.address(0, s, tag + k) for s in target_sets for k in (1, 2)]

        # every line of the round is read in clean
        primed = planted_lines + lock_lines + (every_pressure_line if round_index == 0 else [])
        primes = [port.start_read(a, 64, arid=read_ids[k % 3], partid=0) for k, a in enumerate(primed)]
        for event in primes:
            await event.wait()
        await bench.wait_quiet()

        # one uncorrectable word in each target line
        planted = {}
        for line in planted_lines:
            entry = bench.backdoor.find(line)
            if entry is None or entry.dirty:
                continue
            word = rng.randrange(8)
            bench.backdoor.flip_data(line, rng.sample(range(72), 2), word=word)
            planted[line] = word
        if planted:
            coverage.sample_ecc("data_uncorrectable_clean")
            bench.model.disturb(0, "uncorrectable words in clean lines")
        planted_total += len(planted)
        opened = set()

        async def write(addr, data, awid, size):
            await port.write(addr, data, awid=awid, partid=0, size=size)
            opened.add(addr // 64 * 64)
            written.add(addr // 64 * 64)

        def launch(line, start, length, awid):
            size = write_shape(rng, v, start, length)
            return cocotb.start_soon(write(line + start, bench.random_bytes(length), awid, size))

        # The order ID writes each planted line once inside its bad word, back
        # to back, and after a gap writes the second line again on the same
        # bytes. Reads and whole-line writes on the bank of the second line
        # delay its check, so the RETRYs of one ID come at different
        # distances. The
        # writes after that need not meet the bad words, because per-ID order
        # puts them behind the first writes. Most of them miss the bytes of
        # the first two, so that a write taking effect out of order is still
        # seen in the read-back, and the memory order check sees it anyway.
        firsts = list(planted)
        rng.shuffle(firsts)
        spans = {line: meeting_span(rng, planted[line], True) for line in firsts}
        follow = [(line, spans[line]) for line in firsts[1:2]]
        for _ in range(rng.randint(6, 12)):
            line = rng.choice(firsts) if firsts and rng.random() < 0.8 else rng.choice(planted_lines)
            follow.append((line, any_span(rng)))
        gap = rng.choice([0, rng.randint(1, 48), rng.randint(1, 48)])

        async def order_writer():
            pressure = [a for line in firsts[1:2] for a in pressure_lines[v.set_of(line) % 4]]
            if pressure:
                for k in range(rng.randint(0, 32)):
                    port.start_read(rng.choice(pressure), 64, arid=pressure_ids[k % 2],
                                    partid=0)
            events = [launch(rng.choice(pressure), 0, 64, pressure_ids[k % 2])
                      for k in range(rng.choice([0, rng.randint(1, 6)])) if pressure]
            events += [launch(line, *spans[line], order_id) for line in firsts]
            await bench.cycles(gap)
            for line, span in follow:
                events.append(launch(line, *span, order_id))
                if rng.random() < 0.2:
                    await bench.cycles(rng.randint(1, 12))
            for task in events:
                await task

        async def lock_writer(awid):
            await bench.cycles(rng.randint(0, 20))
            for _ in range(rng.randint(4, 8)):
                if rng.random() < 0.15:
                    line = rng.choice(planted_lines)
                    start, length = meeting_span(rng, planted.get(line, rng.randrange(8)),
                                                 rng.random() < 0.6)
                else:
                    line = rng.choice(lock_lines)
                    start, length = meeting_span(rng, rng.randrange(8), rng.random() < 0.8)
                await write(line + start, bench.random_bytes(length), awid,
                            write_shape(rng, v, start, length))

        async def reader(arid):
            for _ in range(rng.randint(4, 8)):
                choice = rng.random()
                if choice < 0.4:
                    line = rng.choice(every_pressure_line)
                elif choice < 0.7:
                    line = rng.choice(lock_lines)
                else:
                    # a target line only once a write to it has its B, so that a
                    # write, not a read, is the first to meet the bad word
                    line = rng.choice(planted_lines)
                    if line in planted and line not in opened:
                        line = rng.choice(lock_lines)
                offset = rng.randrange(0, 64, v.beat_bytes)
                await port.read(line + offset, rng.randint(1, 64 - offset), arid=arid,
                                partid=0)

        first_aw = len(bench.monitor.aw_log)
        first_memory_write = len(bench.memory_writes)
        tasks = [cocotb.start_soon(order_writer())]
        tasks += [cocotb.start_soon(lock_writer(awid)) for awid in lock_ids]
        tasks += [cocotb.start_soon(reader(arid)) for arid in read_ids]
        for task in tasks:
            await task
        await bench.wait_quiet()

        problems, traced = memory_order_problems(bench, bench.monitor.aw_log[first_aw:],
                                                 bench.memory_writes[first_memory_write:])
        for problem in problems:
            bench.expect(False, f"round {round_index}: {problem}")
        write_throughs += traced

        # each planted word found is one DATA_CLEAN entry
        found = set()
        while (entry := await bench.pop_log()) is not None:
            key = entry["addr"]
            bench.expect(entry["type"] == bench.regs.ERR_DATA_CLEAN and entry["slice"] == 0
                         and key in planted and key not in found,
                         f"round {round_index}: error log entry {entry} is not the first find of a "
                         f"planted word")
            found.add(key)
        retries += len(found)

    # read back every line written, with no backpressure left
    bench.memory[0].set_backpressure(0)
    for channel in (master.read_if.r_channel, master.write_if.b_channel, master.write_if.w_channel):
        channel.clear_pause_generator()
        channel.pause = False
    for line in sorted(written):
        await port.read(line, 64, arid=1, partid=0)
    bench.log.info("write order: %d rounds, %d planted words, %d found, %d write-throughs traced",
                   rounds, planted_total, retries, write_throughs)
    bench.expect(write_throughs >= rounds, f"only {write_throughs} write-throughs traced to their writes")
    bench.expect(planted_total >= 2 * rounds and retries * 4 >= planted_total * 3,
                 f"only {retries} of {planted_total} planted words were found, in {rounds} rounds")


@cocotb.test()
async def test_random_write_order(dut):
    await run(dut, lambda bench: write_order_rounds(bench, 24 * SCALE), budget=200000 * SCALE,
              name="random_write_order")
