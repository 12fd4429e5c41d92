"""Requests of a line that has a read miss waiting for an MSHR."""

import cocotb

from mshr_env import (
    ADD_READ,
    ALLOC_LINE,
    ALLOC_READ,
    FILL_DONE,
    FULL_MASK,
    WRITE_THRU,
    initial_line,
    merge,
    random_traffic,
)
from test_wait import ar_cycle, configure, hold_reads, new_env, track_last_beats, waited


def reads_of_line(env, line):
    return [read for read in env.read_log if read["line"] == line]


def served(env, handle, line):
    rows = [entry for entry in env.served_log if entry[1] == handle and entry[2] == line]
    return rows[0] if rows else None


def ops_of(env, op, line):
    return [fields for _, code, fields in env.mop_log if code == op and fields.get("line") == line]


def alloc_ok(env, partid):
    return (env.flags["alloc_ok"] >> partid) & 1


def check_rows(env, entry, rows, value):
    _, handle, line, got = entry
    expected = {beat: env.beat_of(value, beat) for beat in range(env.beats) if (rows >> beat) & 1}
    assert got == expected, "handle %d of line 0x%x got rows %s, expected %s" % (
        handle, line, {beat: hex(data) for beat, data in got.items()},
        {beat: hex(data) for beat, data in expected.items()})


async def wait_for(env, line, partid):
    """A read of line for partid that must queue as a waiting miss."""
    op = env.read(line, partid)
    await env.run_until(lambda: waited(env, line), 200, "the read of 0x%x to wait" % line)
    return op


@cocotb.test()
async def test_adopt_by_read(dut):
    """A read of another PARTID allocates for the line of a waiting miss. The
    waiting handle becomes the MSHR's second target, both are served from one
    memory read under the reader's PARTID, and the MSHR counts for it alone."""
    env = await new_env(dut, 71)
    await configure(env, cap={1: 1, 2: 2})
    env.read_latency = 300
    last = track_last_beats(env)
    await hold_reads(env, [0x1100], 1)
    waiter = await wait_for(env, 0x1101, 1)

    env.read_latency = 700
    reader = env.read(0x1101, 2)
    await env.run_until(lambda: ops_of(env, ALLOC_READ, 0x1101), 100, "the ALLOC_READ of the waiting line")
    assert ops_of(env, ALLOC_READ, 0x1101)[0]["partid"] == 2
    assert 0x1101 not in env.waiting

    # One MSHR of PARTID 2, so one more fits under its cap of 2
    await env.run(3)
    assert alloc_ok(env, 2), "PARTID 2 at its cap after one ALLOC_READ that took a waiting miss along"
    env.read(0x1180, 2)
    await env.run_until(lambda: 0x1180 in env.entries, 100, "the second read of PARTID 2")
    await env.run(3)
    assert not alloc_ok(env, 2), "PARTID 2 below its cap of 2 with two MSHRs"

    # PARTID 1 has nothing left once its holder frees
    await env.run_until(lambda: 0x1100 in last, 600, "the holder's last beat")
    await env.run(3)
    assert 0x1101 not in last, "set-up: the joined read ended before the holder"
    assert alloc_ok(env, 1), "PARTID 1 still charged after its waiting miss joined PARTID 2's MSHR"

    await env.run_until(lambda: served(env, waiter["handle"], 0x1101) and served(env, reader["handle"], 0x1101),
                        2000, "both targets of the line")
    reads = reads_of_line(env, 0x1101)
    assert len(reads) == 1 and reads[0]["partid"] == 2, "memory reads of the line: %s" % [
        (read["ar_cycle"], read["partid"]) for read in reads]
    value = initial_line(0x1101)
    check_rows(env, served(env, waiter["handle"], 0x1101), waiter["rows"], value)
    check_rows(env, served(env, reader["handle"], 0x1101), reader["rows"], value)
    await env.drain(3000)
    env.check_final()


@cocotb.test()
async def test_adopt_by_line(dut):
    """A whole-line write of another PARTID takes the waiting miss as the read
    target of its fill-queue entry. The miss is served the written data and
    the line is never read from memory."""
    env = await new_env(dut, 72)
    await configure(env, cap={1: 1})
    env.read_latency = 300
    last = track_last_beats(env)
    await hold_reads(env, [0x1200], 1)
    waiter = await wait_for(env, 0x1201, 1)

    data = env.rng.getrandbits(512)
    env.write(0x1201, 2, FULL_MASK, data)
    await env.run_until(lambda: served(env, waiter["handle"], 0x1201), 400, "the waiting handle's rows")
    assert ops_of(env, ALLOC_LINE, 0x1201) and ops_of(env, ALLOC_LINE, 0x1201)[0]["partid"] == 2
    assert 0x1200 not in last, "set-up: the holder freed before the write"
    check_rows(env, served(env, waiter["handle"], 0x1201), waiter["rows"], data)

    await env.run_until(lambda: 0x1200 in last, 600, "the holder's last beat")
    await env.run(3)
    assert alloc_ok(env, 1), "PARTID 1 may not allocate after its only waiting miss was served"
    await env.drain(3000)
    env.check_final()
    assert not reads_of_line(env, 0x1201), "the line of the whole-line write was read from memory"


@cocotb.test()
async def test_write_through_holds(dut):
    """Partial writes of the waiting line go to memory as write-throughs, the
    one it waits on without a token. The waiting miss is handed its PARTID's
    free as before, but its memory read follows the B of the youngest
    write-through, and it returns the written bytes."""
    env = await new_env(dut, 73)
    await configure(env, cap={1: 1})
    env.read_latency = 150
    last = track_last_beats(env)
    await hold_reads(env, [0x1300], 1)
    waiter = await wait_for(env, 0x1301, 1)

    env.mw_enable = False
    writes = [(0x00000000FFFF0000, env.rng.getrandbits(512), 2), (0xFF000000000000FF, env.rng.getrandbits(512), 3)]
    mask, data, partid = writes[0]
    env.write(0x1301, partid, mask, data)
    await env.run_until(lambda: ops_of(env, WRITE_THRU, 0x1301), 100, "the first write-through")
    await env.run(10)
    assert (env.mw_urgent >> partid) & 1, "mw_urgent 0x%x: the record a waiting miss waits on needs a token" % (
        env.mw_urgent)
    mask, data, partid = writes[1]
    env.write(0x1301, partid, mask, data)
    await env.run_until(lambda: len(ops_of(env, WRITE_THRU, 0x1301)) == 2, 100, "the second write-through")

    # The holder's free goes to the marked miss, so a read of its line joins that MSHR
    await env.run_until(lambda: 0x1300 in last, 400, "the holder's last beat")
    await env.run(20)
    joining = env.read(0x1301, 4)
    await env.run_until(lambda: joining["handle"] is not None, 100, "the read of the marked line")
    assert ops_of(env, ADD_READ, 0x1301) and not ops_of(env, ALLOC_READ, 0x1301), \
        "the marked waiting miss had no MSHR after its PARTID's free"
    await env.run(200)
    assert ar_cycle(env, 0x1301) is None, "the line was read while two write-throughs waited for B"

    env.mw_enable = True
    await env.run_until(lambda: ar_cycle(env, 0x1301) is not None, 1000, "the read of the line")
    b_cycles = [cycle for cycle, line in env.b_log if line == 0x1301]
    assert len(b_cycles) == 2, "B responses of the line %s" % b_cycles
    assert ar_cycle(env, 0x1301) > b_cycles[-1], "read of the line in cycle %d, last B in %d" % (
        ar_cycle(env, 0x1301), b_cycles[-1])

    await env.run_until(lambda: served(env, waiter["handle"], 0x1301) and served(env, joining["handle"], 0x1301),
                        1000, "the rows of both handles")
    value = initial_line(0x1301)
    for mask, data, _ in writes:
        value = merge(value, data, mask)
    check_rows(env, served(env, waiter["handle"], 0x1301), waiter["rows"], value)
    check_rows(env, served(env, joining["handle"], 0x1301), joining["rows"], value)
    await env.drain(3000)
    env.check_final()
    assert not [entry for entry in env.stage_log if entry[1] == 0x1301], "the marked miss was staged"


@cocotb.test()
async def test_lock_t2_to_t4(dut):
    """The MSHR of a PARTID at its cap frees while a read of its oldest
    waiting miss's line is at T2, T3 or T4. The free is counted and goes to no
    younger miss. The oldest joins the read's ALLOC_READ at T4, or takes the
    free after T4 when the read is refused."""
    env = await new_env(dut, 74)
    # PARTID 3 may never allocate, so its reads of a waiting line are refused
    await configure(env, cap={1: 1, 3: 0})
    env.stage_tokens = 0
    last = track_last_beats(env)
    index = 0
    problems = []
    for reader in (2, 3):
        for second in (True, False):
            for stage in (2, 3, 4):
                base = 0x1400 + 0x40 * index
                index += 1
                holder, first, next_line = base, base + 1, base + 2
                env.read_latency = 5000
                await hold_reads(env, [holder], 1)
                await wait_for(env, first, 1)
                if second:
                    await wait_for(env, next_line, 1)
                env.read_latency = 200

                # The holder's last beat reaches the unit in cycle free
                read = next(read for read in env.r_queue if read["line"] == holder)
                read["due"] = env.cycle + 20
                free = read["due"] + env.beats - 1
                t2 = free - (stage - 2)
                request = env.read(first, reader, not_before=t2)
                await env.run_until(lambda: holder in last, 100, "the holder's last beat")
                await env.run(5)
                where = "PARTID %d reads, free at T%d%s" % (
                    reader, stage, " with a second waiting miss" if second else "")
                # A refused read is retried, so its first T2 is the cycle before its first CAM answer
                first_t2 = request["cams"][0][0] - 1 if request.get("cams") else None
                assert last[holder] == free and first_t2 == t2, \
                    "set-up (%s): free in cycle %d for %d, T2 in %s for %d" % (where, last[holder], free, first_t2, t2)
                if ar_cycle(env, next_line) is not None and ar_cycle(env, next_line) <= free + 1:
                    problems.append("%s: the free in cycle %d (T2 in %d) was handed to the younger waiting miss, "
                                    "its read in %d" % (where, free, t2, ar_cycle(env, next_line)))
                joined = [entry for entry in env.adopt_log if entry[1] == first]
                if reader == 2:
                    if not joined or joined[0][0] != t2 + 2:
                        problems.append("%s: the oldest waiting miss did not join the ALLOC_READ" % where)
                    if second:
                        await env.run_until(lambda: ar_cycle(env, next_line) is not None, 100,
                                            "the younger miss to take the counted free")
                    elif not alloc_ok(env, 1):
                        problems.append("%s: the free did not count" % where)
                else:
                    assert not joined and env.refuse_log[-1][1] == first, "set-up (%s): no refusal" % where
                    await env.run_until(lambda: ar_cycle(env, first) is not None, 200,
                                        "the oldest miss to take the counted free")
                    if ar_cycle(env, next_line) is not None:
                        problems.append("%s: the younger miss went first" % where)
                await env.drain(3000)
                if len(reads_of_line(env, first)) != 1:
                    problems.append("%s: memory reads of the line in cycles %s" % (
                        where, [read["ar_cycle"] for read in reads_of_line(env, first)]))
    env.check_final()
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_staged_line_closed(dut):
    """Between the stage of a waiting miss and its line's last beat, a read of
    its line finds a closed entry (NACK_LINE). After the beat the retried read
    joins the miss's MSHR."""
    env = await new_env(dut, 75)
    await configure(env, cap={1: 1})
    env.read_latency = 150
    env.last_beat_delay = 12
    await hold_reads(env, [0x1500], 1)
    await wait_for(env, 0x1501, 1)
    env.read_latency = 400
    await env.run_until(lambda: env.stage is not None, 400, "the stage")
    assert env.stage["line"] == 0x1501
    request = env.read(0x1501, 2)
    await env.run_until(lambda: env.nack_reasons.get("line", 0) > 0, 20, "the refusal of the read")
    first_cam = request["cams"][0][1]
    assert first_cam["hit"] and first_cam["closed"], "CAM %s for a staged waiting miss" % first_cam
    assert env.stage is not None, "set-up: the staged read went out before the answer"

    await env.run_until(lambda: ops_of(env, ADD_READ, 0x1501), 300, "the retried read to join")
    assert ops_of(env, ADD_READ, 0x1501)[0]["partid"] == 2
    assert not ops_of(env, ALLOC_READ, 0x1501), "the read of a staged line allocated an MSHR"
    await env.drain(3000)
    env.check_final()
    assert len(reads_of_line(env, 0x1501)) == 1


@cocotb.test()
async def test_wait_ok_t4(dut):
    """A read that may not allocate finds a waiting miss of its line. The T4
    copy of wait_ok is low for every PARTID, so the read is refused with the
    record flag clear and does not wait a second time. A read of another line
    waits in the same state, and the refused read later joins the miss."""
    env = await new_env(dut, 76)
    await configure(env, cap={1: 1, 2: 1})
    env.read_latency = 300
    await hold_reads(env, [0x1600], 1)
    await hold_reads(env, [0x1680], 2)
    await wait_for(env, 0x1601, 1)

    env.read(0x1601, 2)
    await env.run_until(lambda: any(entry[1] == 0x1601 for entry in env.refuse_log), 50, "the refusal")
    cycle, _, _, alloc, wait, wait_t4 = next(entry for entry in env.decide_log if entry[1:3] == (0x1601, 2))
    assert not (alloc >> 2) & 1 and (wait >> 2) & 1, "set-up: alloc_ok 0x%x, wait_ok 0x%x" % (alloc, wait)
    assert wait_t4 == 0, "mshr_wait_ok_t4 0x%x in cycle %d with a waiting miss of the T4 line" % (wait_t4, cycle)
    refusal = next(entry for entry in env.refuse_log if entry[1] == 0x1601)
    assert refusal[3] == 0, "the refusal was reported as one for a write record"
    assert [entry[1] for entry in env.wait_log].count(0x1601) == 1

    env.read(0x1681, 2)
    await env.run_until(lambda: waited(env, 0x1681), 100, "the read of another line to wait")
    queued = next(entry[0] for entry in env.wait_log if entry[1] == 0x1681)
    _, _, _, _, wait, wait_t4 = next(entry for entry in env.decide_log if entry[:2] == (queued, 0x1681))
    assert wait_t4 == wait and (wait_t4 >> 2) & 1, "wait_ok 0x%x, T4 copy 0x%x" % (wait, wait_t4)

    await env.drain(3000)
    env.check_final()
    joined = ops_of(env, ADD_READ, 0x1601) + ops_of(env, ALLOC_READ, 0x1601)
    assert [fields["partid"] for fields in joined] == [2], "the refused read was accepted as %s" % joined
    assert len(reads_of_line(env, 0x1601)) == 1


@cocotb.test()
async def test_snapshot_keeps_joined(dut):
    """A waiting miss in scope of a PARTID snapshot joins an MSHR and then a
    fill-queue entry of another PARTID. mt_drained stays low through the join
    until the entry's fill, and does not wait for the MSHRs of PARTIDs out of
    scope."""
    env = await new_env(dut, 77)
    # PARTID 4 holds the whole shared pool, so PARTID 1 waits below its cap
    await configure(env, reserve={3: 60, 2: 2})
    env.read_latency = 4000
    await hold_reads(env, [0x1700, 0x1701], 4)
    drained = []

    async def run_logged(condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await env.step()
            drained.append((env.cycle, env.drained))
        assert condition(), "timed out waiting for %s" % what

    for kind, line in (("read", 0x1710), ("line", 0x1711)):
        await env.run(3)
        assert not alloc_ok(env, 1), "set-up: PARTID 1 may allocate"
        waiter = await wait_for(env, line, 1)
        env.snapshot(1)
        await env.run(3)
        assert not env.drained, "the snapshot of PARTID 1 found nothing to wait for"
        snap = env.snap_cycle
        drained.clear()
        if kind == "read":
            env.read_latency = 300
            env.read(line, 2)
        else:
            # The fill pass is held back, so the entry stays in the fill queue
            env.p_fq_ready = 0.0
            env.write(line, 2, FULL_MASK, env.rng.getrandbits(512))
        await run_logged(lambda: any(entry[1] == line for entry in env.adopt_log), 100, "the join")
        if kind == "line":
            for _ in range(150):
                await env.step()
                drained.append((env.cycle, env.drained))
            env.p_fq_ready = 1.0
        await run_logged(lambda: served(env, waiter["handle"], line), 1500, "the waiting handle's rows")
        served_cycle = served(env, waiter["handle"], line)[0]
        fill_done = [cycle for cycle, code, fields in env.mop_log if code == FILL_DONE and fields["line"] == line][-1]
        early = [cycle for cycle, value in drained if value and snap < cycle <= fill_done]
        assert not early, "%s: mt_drained set in cycles %s, before the joined miss's FILL_DONE in %d" % (
            kind, early[:4], fill_done)
        await run_logged(lambda: env.drained, 200, "mt_drained")
        rise = min(cycle for cycle, value in drained if value) if any(value for _, value in drained) else env.cycle
        dut._log.info("%s: snapshot in cycle %d, FILL_DONE in %d, last row of the joined miss in %d, mt_drained "
                      "from %d", kind, snap, fill_done, served_cycle, rise)
        assert [read["line"] for read in env.r_queue if read["line"] in (0x1700, 0x1701)], \
            "set-up: PARTID 4's reads ended"

    for read in env.r_queue:
        read["due"] = env.cycle + 5
    env.read_latency = 100
    await env.drain(3000)
    env.check_final()


@cocotb.test()
async def test_random_waiting_lines(dut):
    """Reads and writes of four PARTIDs at a cap of one over a few lines, so
    that most lines meet a waiting miss of another PARTID."""
    env = await new_env(dut, 78)
    await configure(env, cap={1: 1, 2: 1, 3: 1, 4: 1})
    env.read_latency = 120
    env.b_latency = (10, 60)
    lines = list(range(0x1800, 0x1810))
    await random_traffic(env, 5000, lines, [1, 2, 3, 4], {"issue": 0.6, "read": 0.7, "full": 0.1})
    await env.drain(20000)
    env.check_final()
    kinds = [entry[2] for entry in env.adopt_log]
    dut._log.info("waiting misses %d, joined a read %d, joined a whole-line write %d, held by a write-through %d, "
                  "stages %d", len(env.wait_log), kinds.count("read"), kinds.count("write"), len(env.hold_log),
                  len(env.stage_log))
    assert kinds.count("read") and kinds.count("write") and env.hold_log, "a case of a waiting line never came up"
