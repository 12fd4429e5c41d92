"""bll_egress against a model of the MSHR unit, the writeback buffer and memory."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from egress_env import NUM_IDS, setup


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


async def until(bench, condition, limit, what):
    start = bench.cycle
    while not condition():
        assert bench.cycle - start < limit, "no %s within %d cycles" % (what, limit)
        await FallingEdge(bench.dut.clk)


def keep_writing(bench, partid, total):
    """A producer that adds writes of one PARTID as buffer entries free, up to total."""
    added = []

    def producer(bench):
        if len(added) < total and bench.add_write(partid, (1 << 64) - 1):
            added.append(bench.cycle)
    bench.producers.append(producer)
    return added


@cocotb.test()
async def test_id_pool_order(dut):
    """Lowest free ID at placement, a write held on AW while no ID is free, its
    ID kept under a low AWREADY, and an ID used again in the cycle after its B
    by a write whose first W beat goes in that same cycle."""
    bench = await setup(dut)
    bench.b_rate = 0.0
    keep_writing(bench, 2, NUM_IDS + 3)

    # With no B every write takes the next ID, and the next write waits
    await until(bench, lambda: len(bench.aw_seen) == NUM_IDS and bench.records_due, 3000, "64 writes")
    for _ in range(20):
        await FallingEdge(dut.clk)
    assert [fields["id"] for _, fields in bench.aw_seen] == list(range(NUM_IDS))
    assert len(bench.aw_seen) == NUM_IDS and not int(dut.m_axi_awvalid.value)
    assert bench.id_waits >= 20

    # B of ID 40 places the waiting write on ID 40 in the next cycle. It keeps
    # 40 under a low AWREADY although ID 12 frees meanwhile.
    bench.ready_rate["aw"] = 0.0
    bench.b_script.append(40)
    await until(bench, lambda: bench.aw_placed and bench.aw_placed[-1][1] == 40, 50, "placement on ID 40")
    placed = bench.aw_placed[-1][0]
    assert placed == bench.b_log[-1][0] + 1, "placed in cycle %d after B in cycle %d" % (
        placed, bench.b_log[-1][0])
    await FallingEdge(dut.clk)
    assert bench.w_seen[NUM_IDS * bench.beats][0] == placed, "first W beat in cycle %d, AWVALID in %d" % (
        bench.w_seen[NUM_IDS * bench.beats][0], placed)
    bench.b_script.append(12)
    await until(bench, lambda: not bench.b_script, 50, "B of ID 12")
    for _ in range(5):
        await FallingEdge(dut.clk)
    assert int(dut.m_axi_awvalid.value) and int(dut.m_axi_awid.value) == 40

    # AWREADY back: the held write goes on 40, the next takes 12, the last waits for 50
    bench.ready_rate["aw"] = 1.0
    await until(bench, lambda: len(bench.aw_seen) == NUM_IDS + 2, 20, "two more AW handshakes")
    assert [fields["id"] for _, fields in bench.aw_seen[NUM_IDS:]] == [40, 12]
    for _ in range(10):
        await FallingEdge(dut.clk)
    assert len(bench.aw_seen) == NUM_IDS + 2 and not int(dut.m_axi_awvalid.value)
    bench.b_script.append(50)
    await until(bench, lambda: len(bench.aw_seen) == NUM_IDS + 3, 20, "the last AW handshake")
    assert bench.aw_seen[-1][1]["id"] == 50 and bench.aw_seen[-1][0] == bench.b_log[-1][0] + 1
    await until(bench, lambda: len(bench.w_seen) > (NUM_IDS + 2) * bench.beats, 20, "the last write's W")
    assert bench.w_seen[(NUM_IDS + 2) * bench.beats][0] == bench.aw_seen[-1][0], "W lags the AW of ID 50"

    bench.b_rate = 1.0
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_b_to_record(dut):
    """Each B reaches the MSHR unit as the record its write carried, whatever the
    order of the B responses and whether the record index fits in the AWID."""
    bench = await setup(dut)
    bench.b_rate = 0.0
    records = [95, 64, 0, 77, 31, 90, 65, 1]
    for wrec in records:
        assert bench.add_write(5, random_mask(bench), wrec=wrec)
    await until(bench, lambda: len(bench.finished_writes) == len(records), 200, "the writes")
    assert [fields["id"] for _, fields in bench.aw_seen] == list(range(len(records)))
    bench.b_script.extend([6, 2, 7, 0, 4, 1, 5, 3])
    await until(bench, lambda: len(bench.mem_b) == len(records), 50, "the B responses")
    assert [wrec for wrec, _ in bench.mem_b] == [records[i] for i in (6, 2, 7, 0, 4, 1, 5, 3)], (
        "mem_b records %s" % [wrec for wrec, _ in bench.mem_b])
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_id_pool_random(dut):
    """Writes on all 96 records with slow, out-of-order B responses, so the IDs
    run out again and again. Every placement is checked against the lowest
    free ID and every B against its record."""
    bench = await setup(dut)
    bench.b_error_rate = 0.1
    for _ in range(4):
        bench.ready_rate = {name: random.choice([1.0, 0.5]) for name in ("ar", "aw", "w")}
        bench.b_rate = random.choice([0.02, 0.1])
        for _ in range(400):
            partid = random.randrange(bench.partids)
            if random.random() < 0.2:
                bench.add_read(partid)
            else:
                bench.add_write(partid, random_mask(bench), urgent=random.random() < 0.2)
            await FallingEdge(dut.clk)
        await bench.drain(limit=60000)
        bench.check()
    used = {wrec for wrec, _ in bench.mem_b}
    dut._log.info("%d writes, %d cycles waiting for an ID, %d records used", len(bench.write_takes),
                  bench.id_waits, len(used))
    assert bench.id_waits > 100, "the IDs never ran out"
    assert max(used) >= NUM_IDS and len(used) > NUM_IDS


@cocotb.test()
async def test_staged_reads(dut):
    """Reads staged at the beat before a line's last go to AR with that
    line's last beat, whatever beats of other IDs come between, or first once
    the AR register is free, and never reuse an ID before its last beat."""
    bench = await setup(dut)
    bench.stage_rate = 0.6
    bench.r_rate = 0.8
    bench.ready_rate = {"ar": 0.6, "aw": 1.0, "w": 1.0}
    for _ in range(200):
        bench.add_read(random.randrange(bench.partids))
        for _ in range(3):
            await FallingEdge(dut.clk)
    await bench.drain()
    bench.check()
    fired = [s for s in bench.stage_log if s["fired"] is not None]
    assert len(fired) == len(bench.stage_log) and fired, "staged reads %d, fired %d" % (
        len(bench.stage_log), len(fired))
    at_last = sum(1 for s in fired if s["fired"] == s["last"])
    later = sum(1 for s in fired if s["fired"] > s["last"])
    spread = sum(1 for s in fired if s["last"] - s["cycle"] > 1)
    assert at_last and later and spread, "staged reads fired at the last beat %d, later %d, interleaved %d" % (
        at_last, later, spread)
    dut._log.info("%d staged reads: %d at the last beat, %d once AR was free, %d with other beats between",
                  len(fired), at_last, later, spread)


@cocotb.test()
async def test_stage_needs_two_tokens(dut):
    """A PARTID whose bucket holds at most one token is never offered a stage."""
    bench = await setup(dut)
    bench.fill_bw[2] = 1 << 16
    for _ in range(40):
        await FallingEdge(dut.clk)
    seen = bench.stage_ok_seen[-20:]
    assert all(not (ok >> 2) & 1 for ok in seen), "stage offered to PARTID 2 with one token"
    others = ((1 << bench.partids) - 1) & ~(1 << 2)
    assert all(ok == others for ok in seen), "stage flags %s" % [hex(ok) for ok in seen[:4]]
