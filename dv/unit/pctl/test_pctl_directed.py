"""Directed tests of the partition controller.

Expected values are the figures of the interface document: the divider's
definition, the register reset values and the worked example of Partition
controller decisions.
"""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from pctl_bench import (
    PART_CFG_BASE,
    PCTL_BASE_CPI,
    PCTL_CTRL,
    PCTL_CYCLES,
    PCTL_FAIR_SPEEDUP,
    PCTL_MARGIN,
    PCTL_MISS_PENALTY,
    PCTL_QOS,
    PCTL_QOS_LIMIT,
    PCTL_SCHEDULE,
    PCTL_STATUS,
    PctlBench,
    pctl_alloc,
    pctl_tenant,
)

MASK32 = 0xFFFFFFFF
DECISION_LIMIT = 20000


def spec_div(dividend, divisor):
    if divisor == 0 or (dividend >> 32) >= divisor:
        return MASK32
    return dividend // divisor


# Worked example: (I, hits by position, misses) per tenant
EXAMPLE = [
    (4000000, {0: 4000, 1: 2000}, 500),
    (3000000, {d: 600 for d in range(8)}, 800),
    (2000000, {0: 1000, 8: 2500, 9: 2500, 10: 2500, 11: 2500}, 400),
    (2500000, {d: 2000 for d in range(6, 10)}, 600),
]
# Tenants sit on monitors 1, 2, 4 and 6 with these PARTIDs
EXAMPLE_MONITORS = [1, 2, 4, 6]
EXAMPLE_PARTIDS = [9, 7, 30, 2]


async def setup_example(bench, monitors=EXAMPLE_MONITORS, partids=EXAMPLE_PARTIDS, cases=EXAMPLE):
    for monitor, partid, (inst, hits, misses) in zip(monitors, partids, cases):
        sums = [hits.get(d, 0) for d in range(16)] + [misses, 0]
        await bench.load_curve(monitor, sums)
        bench.inst[partid] = inst
        bench.bind[monitor] = (1, partid)
    bench.drive_inputs()


async def run_decision(bench, epochs=1):
    """Enables the controller and waits for the decision's done pulse."""
    dut = bench.dut
    await bench.write(PCTL_CTRL, (epochs << 8) | 1)
    for _ in range(epochs):
        await bench.boundary()
    for cycle in range(DECISION_LIMIT + 100):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.pctl_done.value):
            await RisingEdge(dut.clk)
            return cycle
    raise AssertionError("no decision done within %d cycles" % (DECISION_LIMIT + 100))


@cocotb.test()
async def test_divider(dut):
    """Divider corners and random operands against floor division, in both modes."""
    bench = PctlBench(dut)
    await bench.start()
    rng = random.Random(cocotb.RANDOM_SEED)
    cases = [
        (0, 1), (1, 0), (0, 0), (MASK32, 1), (1 << 32, 1), ((1 << 32) - 1, 1),
        ((1 << 64) - 1, MASK32), ((1 << 63), MASK32), (12345678901234, 987654),
        (1 << 32, 0x10000), (1 << 32, 1), (1 << 32, 2), (5 << 32, 5), (5 << 32, 6),
    ]
    cases += [(rng.getrandbits(64), rng.getrandbits(32)) for _ in range(150)]
    cases += [(rng.getrandbits(48), rng.getrandbits(24) + 1) for _ in range(150)]
    for dividend, divisor in cases:
        quotient, cycles = await bench.divide(dividend, divisor)
        expected = spec_div(dividend, divisor)
        assert quotient == expected, "DIV(%#x, %#x) gave %#x, expected %#x" % (
            dividend, divisor, quotient, expected)
        saturated = divisor == 0 or (dividend >> 32) >= divisor
        assert cycles == (1 if saturated else 33), "DIV(%#x, %#x) took %d cycles" % (
            dividend, divisor, cycles)

    # short divisions, whose results are clipped at 0xFFFFFF
    cases += [(0xFFFFFF << 32, 1 << 32 - 1), ((5 << 24) - 1, 5), (5 << 24, 5), (5 << 24, 6),
              (((1 << 32) - 1) << 24, MASK32), ((((1 << 32) - 1) << 24) - 1, MASK32)]
    cases += [(rng.getrandbits(56), rng.getrandbits(32)) for _ in range(100)]
    cases += [(rng.getrandbits(43), rng.getrandbits(27)) for _ in range(100)]
    for dividend, divisor in cases:
        quotient, cycles = await bench.divide(dividend, divisor, short=True)
        clipped = min(0xFFFFFF, spec_div(dividend, divisor))
        assert min(0xFFFFFF, quotient) == clipped, "short DIV(%#x, %#x) gave %#x, clipped %#x" % (
            dividend, divisor, quotient, clipped)
        saturated = divisor == 0 or (dividend >> 24) >= divisor
        assert quotient == (MASK32 if saturated else dividend // divisor), \
            "short DIV(%#x, %#x) gave %#x" % (dividend, divisor, quotient)
        assert cycles == (1 if saturated else 25), "short DIV(%#x, %#x) took %d cycles" % (
            dividend, divisor, cycles)


@cocotb.test()
async def test_register_reset_and_access(dut):
    """Reset values, read-only fields and unmapped addresses."""
    bench = PctlBench(dut)
    await bench.start()
    resets = {
        PCTL_CTRL: 16 << 8, PCTL_MARGIN: 0x0CCD, PCTL_BASE_CPI: 0x0100, PCTL_MISS_PENALTY: 200,
        PCTL_STATUS: 0, PCTL_FAIR_SPEEDUP: 0, PCTL_QOS: 0, PCTL_SCHEDULE: 0, PCTL_CYCLES: 0,
        PCTL_QOS_LIMIT: 0x0CCC,
    }
    for addr, value in resets.items():
        got, error = await bench.reg_access(addr, False)
        assert not error and got == value, "register %#x reads %#x (err %d), reset %#x" % (
            addr, got, error, value)
    for monitor in range(8):
        assert await bench.read(pctl_tenant(monitor)) == 0
        for position in range(8):
            assert await bench.read(pctl_alloc(position, monitor)) == 0

    # RW fields keep their own bits only
    assert await bench.write(PCTL_CTRL, 0xFFFFFFFE) == 0
    assert await bench.read(PCTL_CTRL) == 0xFF00
    assert await bench.write(PCTL_MARGIN, 0xFFFF1234) == 0
    assert await bench.read(PCTL_MARGIN) == 0x1234
    assert await bench.write(PCTL_BASE_CPI, 0xAB, strb=0x1) == 0
    assert await bench.read(PCTL_BASE_CPI) == 0x01AB

    # RO registers and holes get an error
    for addr in (PCTL_STATUS, PCTL_FAIR_SPEEDUP, PCTL_CYCLES, pctl_tenant(3), pctl_alloc(2, 5)):
        assert await bench.write(addr, 1) == 1, "write to RO %#x took no error" % addr
    for addr in (0x8A, 0x8F, 0x98, 0xBF, 0x00, 0x7F):
        value, error = await bench.reg_access(addr, False)
        assert error == 1 and value == 0, "hole %#x reads %#x err %d" % (addr, value, error)
    assert await bench.read(PCTL_STATUS) == 0


@cocotb.test()
async def test_worked_example(dut):
    """The four-tenant worked example, step by step through the result registers."""
    bench = PctlBench(dut)
    await bench.start()
    await setup_example(bench)
    cycles = await run_decision(bench)
    dut._log.info("decision done %d cycles after the boundary", cycles)

    status = await bench.read(PCTL_STATUS)
    assert status & 0x3 == 0x2, "STATUS %#x: BUSY should be clear and VALID set" % status
    assert status & 0x1C == 0, "STATUS %#x: SHORT, ABORTED and REJECTED should be clear" % status
    assert (status >> 8) & 0xF == 4, "STATUS %#x: four tenants" % status
    assert status >> 16 == 1, "STATUS %#x: one decision" % status

    # Step 3: capacities and suppliers
    expected = [(2, 2, 2, True), (4, 8, 0, False), (1, 12, 0, False), (0, 10, 0, False)]
    for monitor, (g, e, s, supplier) in zip(EXAMPLE_MONITORS, expected):
        value = await bench.read(pctl_tenant(monitor))
        want = g | (e << 8) | (s << 16) | (1 << 24) | (int(supplier) << 25)
        assert value == want, "PCTL_TENANT[%d] %#x, expected %#x" % (monitor, value, want)
    for monitor in (0, 3, 5, 7):
        assert await bench.read(pctl_tenant(monitor)) == 0

    # Steps 4 to 7: thrashing set, expanded set, round and estimates
    schedule = await bench.read(PCTL_SCHEDULE)
    tenant_bits = (1 << 2) | (1 << 4) | (1 << 6)
    assert schedule & 0xF == 3 and (schedule >> 4) & 0xF == 3, "SCHEDULE %#x: M 3 N 3" % schedule
    assert (schedule >> 16) & 0xFF == tenant_bits, "SCHEDULE %#x: expanded" % schedule
    assert (schedule >> 24) & 0xFF == tenant_bits, "SCHEDULE %#x: thrashing" % schedule
    fair = await bench.read(PCTL_FAIR_SPEEDUP)
    assert fair == 0x00020407, "FAIR_SPEEDUP %#x, expected 0x20407" % fair
    assert await bench.read(PCTL_QOS) == 0
    rounds = [(2, 8, 6, 0), (2, 0, 12, 2), (2, 4, 0, 10)]
    for position in range(8):
        for index, monitor in enumerate(EXAMPLE_MONITORS):
            value = await bench.read(pctl_alloc(position, monitor))
            want = rounds[position][index] if position < 3 else 0
            assert value == want, "ALLOC[%d][%d] %#x, expected %#x" % (position, monitor, value, want)
    taken = await bench.read(PCTL_CYCLES)
    assert 0 < taken <= DECISION_LIMIT, "PCTL_CYCLES %d" % taken
    dut._log.info("PCTL_CYCLES %d", taken)


@cocotb.test()
async def test_example_updates(dut):
    """The round is applied position by position through shadow writes and GO."""
    bench = PctlBench(dut)
    await bench.start()
    await setup_example(bench)
    await run_decision(bench)
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert len(bench.updates) == 1, "%d updates before the first boundary" % len(bench.updates)
    rounds = [(2, 8, 6, 0), (2, 0, 12, 2), (2, 4, 0, 10)]

    def words(position):
        result = []
        for partid, sixteenths in zip(EXAMPLE_PARTIDS, rounds[position]):
            base = PART_CFG_BASE + 0x20 * partid
            result += [(base, sixteenths * 16384), (base + 4, sixteenths * 16384)]
        return result

    assert bench.updates[0] == words(0), "first update %s" % bench.updates[0]
    # Tenant 1 (PARTID 7) holds 131072 lines in position 0
    assert bench.shadow[PART_CFG_BASE + 0x20 * 7] == 131072
    for epoch in range(6):
        await bench.boundary()
        for _ in range(80):
            await RisingEdge(dut.clk)
        position = (await bench.read(PCTL_SCHEDULE) >> 8) & 0xF
        assert position == epoch % 3, "POSITION %d after apply %d" % (position, epoch)
        assert len(bench.updates) == epoch + 2, "%d updates after %d boundaries" % (
            len(bench.updates), epoch + 1)
        assert bench.updates[-1] == words((epoch + 1) % 3), "update %d: %s" % (
            epoch + 1, bench.updates[-1])


@cocotb.test()
async def test_short_decision(dut):
    """Three tenants make a short decision without a schedule."""
    bench = PctlBench(dut)
    await bench.start()
    await setup_example(bench, EXAMPLE_MONITORS[:3], EXAMPLE_PARTIDS[:3], EXAMPLE[:3])
    await run_decision(bench)
    status = await bench.read(PCTL_STATUS)
    assert status & 0x7 == 0x6, "STATUS %#x: VALID and SHORT" % status
    assert (status >> 8) & 0xF == 3
    assert await bench.read(PCTL_SCHEDULE) == 0
    assert await bench.read(PCTL_FAIR_SPEEDUP) == 0
    assert await bench.read(pctl_tenant(1)) == 0
    for _ in range(50):
        await RisingEdge(dut.clk)
    assert not bench.updates, "a short decision issued an update"


@cocotb.test()
async def test_abort_during_readout(dut):
    """A boundary during the read-out abandons the decision."""
    bench = PctlBench(dut)
    await bench.start()
    await setup_example(bench)
    await bench.write(PCTL_CTRL, (1 << 8) | 1)
    await bench.boundary()
    for _ in range(20):
        await RisingEdge(dut.clk)
    await bench.boundary()
    for _ in range(10):
        await RisingEdge(dut.clk)
    status = await bench.read(PCTL_STATUS)
    assert status & 0x1 == 0 and status & 0x8, "STATUS %#x: ABORTED, not BUSY" % status
    assert status & 0x2 == 0, "STATUS %#x: no decision completed" % status
    # The next boundary runs again and clears ABORTED on completion
    await run_decision(bench)
    status = await bench.read(PCTL_STATUS)
    assert status & 0xB == 0x2, "STATUS %#x after a full decision" % status


@cocotb.test()
async def test_rejected_commit_stops_schedule(dut):
    """A rejected controller COMMIT sets REJECTED and stops the updates."""
    bench = PctlBench(dut)
    await bench.start()
    await setup_example(bench)
    bench.reject_next = True
    await run_decision(bench)
    for _ in range(50):
        await RisingEdge(dut.clk)
    status = await bench.read(PCTL_STATUS)
    assert status & 0x10, "STATUS %#x: REJECTED" % status
    count = len(bench.updates)
    for _ in range(3):
        await bench.boundary()
        for _ in range(50):
            await RisingEdge(dut.clk)
    assert len(bench.updates) == count, "updates went on after a rejection"


@cocotb.test()
async def test_eight_thrashing_tenants(dut):
    """Eight tenants that all pass the thrashing test, one partition each.

    Tenant t has no hits below position 8 and 4000 + 100t hits at each of four
    positions from 8 + t % 4, so thr is flat up to 8 sixteenths: g = 0, s = 0
    and e = 12 + t % 4. Every partition gives its owner e and the next tenant
    in circular order the remaining 16 - e.
    """
    bench = PctlBench(dut)
    await bench.start()
    monitors = list(range(8))
    partids = [3 + 3 * t for t in range(8)]
    for t in range(8):
        hits = {d: 4000 + 100 * t for d in range(8 + t % 4, min(16, 12 + t % 4))}
        sums = [hits.get(d, 0) for d in range(16)] + [1000, 0]
        await bench.load_curve(monitors[t], sums)
        bench.inst[partids[t]] = 10000000 + 1000000 * t
        bench.weight[partids[t]] = 1 + t % 3
        bench.bind[monitors[t]] = (1, partids[t])
    bench.drive_inputs()
    await run_decision(bench)

    status = await bench.read(PCTL_STATUS)
    assert status & 0x1F == 0x2 and (status >> 8) & 0xF == 8, "STATUS %#x" % status
    for t in range(8):
        value = await bench.read(pctl_tenant(t))
        want = (12 + t % 4) << 8 | 1 << 24
        assert value == want, "PCTL_TENANT[%d] %#x, expected %#x" % (t, value, want)
    schedule = await bench.read(PCTL_SCHEDULE)
    assert schedule >> 16 == 0xFFFF, "SCHEDULE %#x: all expanded and thrashing" % schedule
    m_count, n_count = schedule & 0xF, (schedule >> 4) & 0xF
    partitions = []
    for owner in range(8):
        row = [0] * 8
        row[owner] = 12 + owner % 4
        row[(owner + 1) % 8] = 16 - row[owner]
        partitions.append(row)
    for position in range(n_count):
        row = [await bench.read(pctl_alloc(position, t)) for t in range(8)]
        if position < m_count:
            assert row in partitions, "position %d holds %s" % (position, row)
        else:
            assert all(value & 0x100 for value in row), "position %d is not sharing" % position
    taken = await bench.read(PCTL_CYCLES)
    dut._log.info("eight tenants: M %d N %d, PCTL_CYCLES %d", m_count, n_count, taken)
    assert taken <= DECISION_LIMIT, "PCTL_CYCLES %d" % taken
