"""Whole-cache ceilings and guarantees under saturating traffic."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import PERIOD_PS, run  # noqa: E402

TENANTS = (1, 2, 3)
SETS_PER_SLICE = 16
FIRST_SET = 64


def margin(bench):
    return 8 * (bench.variant.num_slices - 1)


def report(bench, text):
    bench.log.info(text)
    print(text)


async def set_config(bench, epoch=64, **partids):
    await bench.set_epoch(epoch)
    for key, fields in partids.items():
        await bench.configure(int(key[1:]), **fields)
    status = await bench.commit()
    bench.expect(status & bench.regs.COMMIT_APPLIED, f"configuration not applied, COMMIT {status:#x}")


def all_slices(dut):
    return tuple(range(len(dut.s_axi_arvalid)))


def demand(bench, partid, lines, weights):
    """lines distinct line addresses of one PARTID, dealt to the slices by weight."""
    total = sum(weights)
    addresses = []
    for slice_index, weight in enumerate(weights):
        share = lines * weight // total
        if slice_index == len(weights) - 1:
            share = lines - len(addresses)
        for k in range(share):
            set_index = FIRST_SET + k % SETS_PER_SLICE
            tag_index = partid * 4096 + k // SETS_PER_SLICE
            addresses.append(bench.address(slice_index, set_index, tag_index))
    return addresses


async def saturate(bench, plan, requests, ids=4, write_share=0.25):
    """plan maps a PARTID to its line addresses. Every PARTID keeps ids reads or
    whole-line writes in flight on each slice it has lines on, drawn at random."""
    rng = bench.rng
    v = bench.variant
    per_slice = {}
    for partid, addresses in plan.items():
        for addr in addresses:
            per_slice.setdefault((partid, v.slice_of(addr)), []).append(addr)
    workers = [(partid, s, k) for (partid, s) in sorted(per_slice) for k in range(ids)]
    count = max(1, requests // len(workers))

    async def worker(partid, slice_index, k):
        port = bench.ports[slice_index]
        lines = per_slice[(partid, slice_index)]
        ident = (partid * 8 + k) & 0xFF
        for _ in range(count):
            addr = rng.choice(lines)
            if rng.random() < write_share:
                await port.write(addr, bench.random_bytes(64), awid=ident, partid=partid)
            else:
                await port.read(addr, 64, arid=ident, partid=partid)

    tasks = [cocotb.start_soon(worker(*w)) for w in workers]
    for task in tasks:
        await task


def quota_sizes(bench):
    """Ceilings and demand per tenant: capacity of the used sets is exceeded, and
    each demand is three times its ceiling or more."""
    n = bench.variant.num_slices
    unit = 16 * n
    ceilings = {1: 1 * unit, 2: 2 * unit, 3: 3 * unit}
    return ceilings, 6 * unit


async def quota_run(bench, weights):
    ceilings, lines = quota_sizes(bench)
    await set_config(bench, **{f"p{p}": dict(ceiling=c) for p, c in ceilings.items()})
    for port in bench.memory.values():
        port.set_latency(read=(30, 60), write=(20, 40))
    plan = {p: demand(bench, p, lines, weights) for p in TENANTS}
    bench.watch_occupancy(interval=1)
    await saturate(bench, plan, requests=300 * bench.variant.num_slices)
    await bench.wait_quiet()
    await bench.stop_watch()

    tracker = bench.model.tracker
    bench.expect(tracker.samples > 100, f"only {tracker.samples} occupancy samples")
    for partid, ceiling in ceilings.items():
        peak = tracker.peak.get(partid, 0)
        worst = tracker.worst.get(partid)
        report(bench, f"{bench.name} ({bench.variant.name}): PARTID {partid} ceiling {ceiling}, "
                      f"peak {peak}, worst overshoot {worst} lines, limit {tracker.limit}")
        bench.expect(peak > 0, f"PARTID {partid} never held a line")
    await bench.check_occupancy(views=True)


async def quota_even(bench):
    await quota_run(bench, [1] * bench.variant.num_slices)


@cocotb.test()
async def test_quota_even(dut):
    await run(dut, quota_even, budget=200000, slices=all_slices(dut))


async def quota_skewed(bench):
    n = bench.variant.num_slices
    await quota_run(bench, [n] + [2] + [1] * (n - 2))


@cocotb.test()
async def test_quota_skewed(dut):
    await run(dut, quota_skewed, budget=200000, slices=all_slices(dut))


async def quota_one_slice(bench):
    await quota_run(bench, [1] + [0] * (bench.variant.num_slices - 1))


@cocotb.test()
async def test_quota_one_slice(dut):
    await run(dut, quota_one_slice, budget=200000, slices=all_slices(dut))


# R2 at the whole-cache bound
async def guarantee_margin_two_slices(bench):
    q, p = 1, 2
    guarantee = 8 * bench.variant.num_slices + 32

    # a few lines over the margin, so both slices see q over its guarantee at first
    held = guarantee + margin(bench) + 8
    await set_config(bench, p1=dict(guarantee=guarantee))
    bench.watch_occupancy(interval=1)

    # q fills fresh sets in slices 0 and 1, at most 11 lines a set
    first_set = 200
    for k in range(held):
        slice_index = k % 2
        line = k // 2
        await bench.ports[slice_index].read(bench.address(slice_index, first_set + line // 11, line % 11),
                                            64, arid=1, partid=q)
    await bench.check_occupancy()
    total = bench.model.tracker.totals.get(q, 0)
    bench.expect(total == held, f"q holds {total} lines after its fills, expected {held}")
    sets = (held // 2 + 10) // 11

    # p misses in the same sets of both slices at once
    async def aggressor(slice_index, ident):
        for k in range(48):
            tag = 100 + ident * 100 + k
            await bench.ports[slice_index].read(
                bench.address(slice_index, first_set + k % sets, tag), 64, arid=ident, partid=p)

    tasks = [cocotb.start_soon(aggressor(s, ident)) for s in (0, 1) for ident in range(4)]
    for task in tasks:
        await task
    await bench.check_occupancy()
    await bench.stop_watch()
    tracker = bench.model.tracker
    report(bench, f"R2 margin ({bench.variant.name}): q guarantee {guarantee}, held {held}, "
                  f"left {tracker.totals.get(q, 0)}; {tracker.evictions} evictions by another PARTID")
    bench.expect(tracker.totals.get(q, 0) < held, "q lost no line, so the case was not reached")


@cocotb.test()
async def test_guarantee_margin_two_slices(dut):
    await run(dut, guarantee_margin_two_slices, budget=80000, slices=(0, 1))


# Requirement corner case: a ceiling cut below occupancy while the tenant misses hard
async def quota_cut_whole_cache(bench):
    v = bench.variant
    tenant = 1
    await bench.set_epoch(200)
    for port in bench.memory.values():
        port.set_latency(read=(30, 60), write=(20, 40))
    lines = demand(bench, tenant, 64 * v.num_slices, [1] * v.num_slices)
    bench.watch_occupancy(interval=2)
    stop = []
    misses = [0]

    async def misses_hard(slice_index, ident):
        port = bench.ports[slice_index]
        mine = [a for a in lines if v.slice_of(a) == slice_index]
        k = ident
        while not stop:
            await port.read(mine[k % len(mine)], 64, arid=ident, partid=tenant)
            misses[0] += 1
            k += 7

    workers = [cocotb.start_soon(misses_hard(s, ident)) for s in range(v.num_slices) for ident in range(4)]
    await bench.cycles(1500)

    # the new ceiling is half the present occupancy
    fills = [await bench.apb.counter(s, tenant, "FILL") for s in range(v.num_slices)]
    before = bench.model.tracker.totals.get(tenant, 0)
    ceiling = max(16, before // 2)
    await bench.configure(tenant, ceiling=ceiling)
    await bench.commit()
    at_apply = bench.model.tracker.totals.get(tenant, 0)
    served = misses[0]
    await Timer(1500 * PERIOD_PS, "ps")
    stop.append(True)
    for worker in workers:
        await worker
    await bench.check_occupancy()
    await bench.stop_watch()
    after = [await bench.apb.counter(s, tenant, "FILL") for s in range(v.num_slices)]
    tracker = bench.model.tracker
    bench.expect(sum(after) > sum(fills), "the tenant installed nothing after the cut, where it "
                                          "should replace its own lines")
    report(bench, f"quota cut ({v.name}): {before} lines before, ceiling {ceiling}, {at_apply} at the "
                  f"apply, {tracker.totals.get(tenant, 0)} at the end, {misses[0] - served} reads "
                  f"served after the apply")
    bench.expect(before > ceiling + tracker.limit, f"occupancy {before} was not above the new "
                                                   f"ceiling {ceiling} plus {tracker.limit}")
    bench.expect(misses[0] > served, "no read was served after the ceiling cut")


@cocotb.test()
async def test_quota_cut_whole_cache(dut):
    await run(dut, quota_cut_whole_cache, budget=60000, slices=all_slices(dut))
