"""Utility monitor snapshots at the top level against the shadow-tag model."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import run  # noqa: E402
from dv.model.umon_model import DEPTH, ENTRIES, MONITORS, sampled_set  # noqa: E402

# Issue nothing this close to a boundary, so every access is decided inside its epoch
GUARD_BEFORE = 250
GUARD_AFTER = 30


def sampled_sets(variant, count, rng):
    numbers = rng.sample(range(32), count)
    sets = [s for s in range(variant.sets) if sampled_set(variant, s) is not None]
    return [sets[j] for j in numbers]


def set_pool(bench, slice_index, set_index, size, rng):
    """Lines of one set and slice, one pair of them sharing a partial tag."""
    v = bench.variant
    tags = []
    for index in rng.sample(range(1, 100), size):
        tags.append(index * v.num_slices + slice_index)
    first = tags[0] & 0x3FF
    tags.append((first ^ 8) | (8 << 10))
    return [v.line_address(slice_index, set_index, tag) for tag in tags]


async def stream(bench, slice_index, lines, partid, accesses, deadline, rng, ident):
    """Accesses of one PARTID to one set, one at a time so the slice decides them in issue order."""
    port = bench.ports[slice_index]
    recent = []
    for _ in range(accesses):
        if bench.cycle() >= deadline:
            return
        if recent and rng.random() < 0.5:
            line = rng.choice(recent[:4])
        else:
            line = rng.choice(lines)
        if line in recent:
            recent.remove(line)
        recent.insert(0, line)
        pick = rng.random()
        if pick < 0.7:
            await port.read(line, 64, arid=ident, partid=partid)
        elif pick < 0.85:
            await port.write(line + 8 * rng.randrange(8), bench.random_bytes(8), awid=ident, partid=partid)
        else:
            await port.write(line, bench.random_bytes(64), awid=ident, partid=partid)


async def epoch_traffic(bench, partids, sets, deadline):
    rng = bench.rng
    tasks = []
    ident = 0
    for slice_index in bench.slices:
        for set_index in sets:
            for partid in partids:
                lines = set_pool(bench, slice_index, set_index, rng.randint(5, 21), rng)
                tasks.append(cocotb.start_soon(stream(bench, slice_index, lines, partid, rng.randint(20, 60),
                                                      deadline, rng, ident % 16)))
                ident += 1
        # a set that is not sampled
        lines = set_pool(bench, slice_index, sets[0] + 1, 6, rng)
        tasks.append(cocotb.start_soon(stream(bench, slice_index, lines, partids[0], 20, deadline, rng, 15)))
    for task in tasks:
        await task


async def check_snapshots(bench, monitors, label):
    model = bench.model.monitors
    for slice_index in range(bench.variant.num_slices):
        for monitor in monitors:
            seen = await bench.read_snapshot(slice_index, monitor)
            wanted = model.snapshot(slice_index, monitor)
            bench.expect(seen == wanted, f"{label}: slice {slice_index} monitor {monitor} snapshot {seen}, "
                                         f"model {wanted}")
    for monitor in monitors:
        curve = model.miss_curve(monitor)
        bench.log.info("%s: monitor %d sampled misses by sixteenths %s", label, monitor, curve)


async def monitor_curves(bench):
    v = bench.variant
    length = 9000
    partids = [7, 2, 11]
    bindings = [(0, 0)] * MONITORS
    bindings[3] = (1, 7)
    bindings[5] = (1, 2)
    bindings[0] = (1, 11)
    bindings[6] = (0, 7)
    sets = sampled_sets(v, 3, bench.rng)

    await bench.set_epoch(length)
    await bench.bind_monitors(bindings)
    await bench.commit()
    bench.model.monitors.boundary()
    bench.model.monitors.bind(bindings)

    # two epochs of traffic, the stacks carrying over from one to the next
    for epoch in range(2):
        start = bench.cycle()
        boundary = bench.next_boundary(start)
        await bench.wait_until(boundary - length + GUARD_AFTER)
        await epoch_traffic(bench, partids + [9], sets, boundary - GUARD_BEFORE)
        bench.expect(bench.cycle() < boundary, f"epoch {epoch} traffic ran past its boundary")
        await bench.wait_until(boundary + 8)
        bench.model.monitors.boundary()
        await check_snapshots(bench, [0, 3, 5, 6], f"epoch {epoch}")

    summed = bench.model.monitors.summed(3)
    bench.expect(sum(summed[:DEPTH]) > 0 and summed[DEPTH] > 0,
                 f"monitor 3 saw no hits or no misses ({summed}), the traffic is too thin")
    bench.expect(len(summed) == ENTRIES, "snapshot size")


@cocotb.test()
async def test_monitor_curves(dut):
    """Snapshots of bound, unbound and idle monitors in every slice match the shadow-tag model."""
    await run(dut, monitor_curves, budget=120000, slices=(0, 2))
