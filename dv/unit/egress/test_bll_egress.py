"""bll_egress against a model of the MSHR unit, the writeback buffer and memory."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from egress_env import setup


def random_mask(bench):
    if random.random() < 0.5:
        return (1 << 64) - 1
    return random.getrandbits(64)


@cocotb.test()
async def test_formats(dut):
    """AR, AW and W fields, and W data from the writeback buffer, under back-pressure."""
    bench = await setup(dut)
    bench.ready_rate = {"ar": 0.4, "aw": 0.3, "w": 0.5}
    for _ in range(12):
        assert bench.add_read(random.randrange(bench.partids))
        assert bench.add_write(random.randrange(bench.partids), random_mask(bench))
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_fairness(dut):
    """Round-robin over PARTIDs with work, urgent writes first."""
    bench = await setup(dut)
    bench.r_rate = 1.0
    bench.b_rate = 1.0
    rounds = 64 // bench.partids
    for _ in range(rounds):
        for partid in range(bench.partids):
            assert bench.add_read(partid)
    urgent = [p for p in range(bench.partids) if p % 5 == 3]
    for partid in range(bench.partids):
        assert bench.add_write(partid, random_mask(bench), urgent=partid in urgent)
    await bench.drain()
    bench.check()

    # Reads: every PARTID once in each round of takes
    takes = [t[0] for t in bench.read_takes]
    for start in range(0, len(takes), bench.partids):
        assert sorted(takes[start:start + bench.partids]) == list(range(bench.partids)), (
            "read round %s" % takes[start:start + bench.partids])
    counts = Counter(takes)
    assert max(counts.values()) - min(counts.values()) == 0

    # Writes: urgent PARTIDs go before any other
    order = [t[0] for t in bench.write_takes]
    assert sorted(order[:len(urgent)]) == urgent, "urgent writes not first: %s" % order
    assert sorted(order) == list(range(bench.partids))
    dut._log.info("read take order %s", takes[:bench.partids])
    dut._log.info("write take order %s", order)


@cocotb.test()
async def test_interleaved_r(dut):
    """R beats of two IDs interleaved, with errors and poison, and B errors."""
    bench = await setup(dut)
    bench.r_error_rate = 0.5
    bench.b_error_rate = 0.5
    bench.r_rate = 0.0
    assert bench.add_read(1)
    assert bench.add_read(2)
    for partid in range(4):
        assert bench.add_write(partid, random_mask(bench))
    for _ in range(20):
        await FallingEdge(dut.clk)
    assert len(bench.active_reads) == 2
    first, second = [entry["id"] for entry in bench.active_reads]
    bench.r_script.extend([first, second] * bench.beats)
    await bench.drain()
    rids = [r[0] for r in bench.mem_r]
    assert rids == [first, second] * bench.beats, "beats did not alternate: %s" % rids
    dut._log.info("R beats %s", [(r[0], r[1], r[4], r[5]) for r in bench.mem_r])
    bench.check()


@cocotb.test()
async def test_random_traffic(dut):
    """Mixed reads and writes over all PARTIDs with memory back-pressure and errors."""
    bench = await setup(dut)
    bench.r_error_rate = 0.1
    bench.b_error_rate = 0.1
    for _ in range(6):
        bench.ready_rate = {name: random.choice([1.0, 0.6, 0.2]) for name in ("ar", "aw", "w")}
        bench.r_rate = random.choice([1.0, 0.5])
        bench.b_rate = random.choice([1.0, 0.3])
        for _ in range(80):
            partid = random.randrange(bench.partids)
            if random.random() < 0.5:
                bench.add_read(partid)
            else:
                bench.add_write(partid, random_mask(bench), urgent=random.random() < 0.2)
            if random.random() < 0.5:
                await FallingEdge(dut.clk)
        await bench.drain()
        bench.check()
    errors = sum(1 for r in bench.mem_r if r[4]) + sum(1 for b in bench.mem_b if b[1])
    assert errors > 0 and len(bench.write_takes) > 100 and len(bench.read_takes) > 100
