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
    reserve_left = 64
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
    expected, accepted = bench.model.config.expected_commit_status()
    bench.expect(accepted, f"drawn configuration rejected by the model, COMMIT {expected:#x}")
    await bench.commit()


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
