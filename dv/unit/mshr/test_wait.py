"""Read misses waiting for an MSHR: hand-over, take, fairness, lowered cap and the snapshot."""

import cocotb

from mshr_env import ALLOC_WAIT, MshrEnv


async def new_env(dut, seed):
    env = MshrEnv(dut, seed * 1000003 + cocotb.RANDOM_SEED)
    await env.start()
    await env.run(5)
    return env


async def configure(env, reserve=None, cap=None):
    for partid, value in (reserve or {}).items():
        env.cfg_reserve[partid] = value
        env.res_model.reserve[partid] = value
    for partid, value in (cap or {}).items():
        env.cfg_cap[partid] = value
        env.res_model.cap[partid] = value
    env.cfg_apply_now = True
    await env.run(env.num_partids + 10)


def waited(env, line):
    return any(entry[1] == line for entry in env.wait_log)


def ar_cycle(env, line):
    cycles = [cycle for cycle, ar_line, _ in env.ar_log if ar_line == line]
    return cycles[0] if cycles else None


def track_last_beats(env):
    last = {}
    env.on_last_beat = lambda read: last.setdefault(read["line"], env.cycle)
    return last


async def hold_reads(env, lines, partid, limit=200):
    """Send reads of lines for partid and wait until each is an MSHR or a waiting miss."""
    for line in lines:
        env.read(line, partid)
    await env.run_until(lambda: all(line in env.entries or line in env.waiting for line in lines), limit,
                        "the reads to be taken")


@cocotb.test()
async def test_handover(dut):
    """A PARTID at its cap: its waiting miss gets the MSHR freed at the last R beat, AR one cycle later.
    The egress has no room to stage, so the hand-over is the one in the cycle of the free."""
    env = await new_env(dut, 51)
    env.stage_tokens = 0
    await configure(env, cap={1: 1})
    env.read_latency = 150
    last = track_last_beats(env)
    flags = []
    await hold_reads(env, [0x800], 1)
    await hold_reads(env, [0x801], 1)
    assert waited(env, 0x801), "the second read of a PARTID at its cap did not wait"
    assert not waited(env, 0x800)
    while 0x801 not in [line for _, line, _ in env.ar_log]:
        await env.step()
        flags.append((env.flags["alloc_ok"] >> 1) & 1)
        if env.cycle > 2000:
            raise AssertionError("waiting miss never reached memory")
    assert ar_cycle(env, 0x801) == last[0x800] + 1, "AR of the waiting miss in cycle %d, last R beat in %d" % (
        ar_cycle(env, 0x801), last[0x800])
    assert not any(flags), "alloc_ok rose for a PARTID whose free was handed over"
    await env.drain(3000)
    env.check_final()


@cocotb.test()
async def test_take_older_waiter(dut):
    """A free above the reservation goes to an older waiter of another PARTID by a take."""
    env = await new_env(dut, 52)
    # PARTID 3 reserves all but two MSHRs, so PARTIDs 1 and 2 share a pool of two
    await configure(env, reserve={3: 62})
    env.read_latency = 400
    last = track_last_beats(env)
    await hold_reads(env, [0x900], 1)
    await hold_reads(env, [0x980], 2)
    env.read_latency = 200
    await hold_reads(env, [0x981], 2)
    await hold_reads(env, [0x901], 1)
    assert waited(env, 0x981) and waited(env, 0x901)
    # PARTID 1's MSHR frees first: its own waiter is younger than PARTID 2's
    env.r_queue.sort(key=lambda read: read["due"])
    first = next(read for read in env.r_queue if read["line"] == 0x900)
    first["due"] = env.cycle + 5
    await env.run_until(lambda: ar_cycle(env, 0x981) is not None, 100, "the older waiter's read")
    assert ar_cycle(env, 0x901) is None, "the younger waiter of the freeing PARTID went first"
    assert ar_cycle(env, 0x981) > last[0x900] + 1, "a take cannot be in the cycle after the free"
    await env.drain(3000)
    env.check_final()


@cocotb.test()
async def test_refused_read_first(dut):
    """A read refused while its PARTID is below its cap gets the next free before a waiter of another PARTID."""
    env = await new_env(dut, 53)
    await configure(env, reserve={3: 62})
    env.read_latency = 300
    last = track_last_beats(env)
    await hold_reads(env, [0xA00], 1)
    await hold_reads(env, [0xA80], 2)
    env.read_latency = 600
    # Six entries of PARTID 1 and one each of two more PARTIDs fill the queue
    waiters = list(range(0xA01, 0xA07))
    await hold_reads(env, waiters, 1, limit=400)
    await hold_reads(env, [0xA40], 4)
    await hold_reads(env, [0xA50], 5)
    assert all(waited(env, line) for line in waiters + [0xA40, 0xA50])
    await env.run(2)
    assert int(dut.mshr_wait_ok.value) == 0, "the wait queue is full and still offers room"
    refused = env.read(0xA81, 2)
    await env.run_until(lambda: env.nack_reasons.get("mshr", 0) > 0, 100, "the refusal")
    env.read_latency = 100
    await env.run_until(lambda: 0xA00 in last, 400, "PARTID 1's fill")
    await env.run_until(lambda: ar_cycle(env, 0xA81) is not None, 200, "the refused read's memory read")
    others = waiters + [0xA40, 0xA50]
    first_waiter = min([ar_cycle(env, line) for line in others if ar_cycle(env, line) is not None] or [1 << 30])
    assert ar_cycle(env, 0xA81) < first_waiter, "a waiting miss went before the refused read of PARTID 2"
    assert refused["handle"] is not None
    await env.drain(6000)
    env.check_final()


@cocotb.test()
async def test_alone_fills_queue(dut):
    """A PARTID with no other PARTID waiting or refused may take all eight entries."""
    env = await new_env(dut, 56)
    await configure(env, cap={1: 1})
    env.read_latency = 600
    await hold_reads(env, [0xE00], 1)
    waiters = list(range(0xE01, 0xE09))
    await hold_reads(env, waiters, 1, limit=400)
    assert all(waited(env, line) for line in waiters)
    await env.run(2)
    assert not (int(dut.mshr_wait_ok.value) >> 1) & 1, "the wait queue is full and still offers room"
    refusals = env.nack_reasons.get("mshr", 0)
    late = env.read(0xE09, 1)
    await env.run_until(lambda: env.nack_reasons.get("mshr", 0) > refusals, 100, "the refusal of a ninth waiter")
    assert not waited(env, 0xE09) and late["handle"] is None
    env.read_latency = 100
    await env.drain(6000)
    env.check_final()


@cocotb.test()
async def test_shared_queue_keeps_two(dut):
    """Beside a waiting miss of another PARTID, a PARTID that waits takes a
    further entry only while three are free, so two stay free."""
    env = await new_env(dut, 57)
    await configure(env, cap={1: 1, 2: 1})
    env.read_latency = 600
    await hold_reads(env, [0xF80], 2)
    await hold_reads(env, [0xF81], 2)
    await hold_reads(env, [0xF00], 1)
    assert waited(env, 0xF81)
    lines = list(range(0xF01, 0xF08))
    for line in lines:
        env.read(line, 1)
    await env.run(300)
    queued = [line for line in lines if waited(env, line)]
    assert len(queued) == 5, "PARTID 1 waits with %d entries beside PARTID 2, expected 5" % len(queued)
    flags = int(dut.mshr_wait_ok.value)
    assert not (flags >> 1) & 1 and (flags >> 3) & 1, "wait_ok 0x%x with two entries free" % flags
    env.read_latency = 100
    await env.drain(8000)
    env.check_final()


@cocotb.test()
async def test_lowered_cap(dut):
    """After a cap is lowered below the count, waiters get MSHRs only once the count is within it."""
    env = await new_env(dut, 54)
    env.stage_tokens = 0
    await configure(env, cap={1: 4})
    env.read_latency = 300
    last = track_last_beats(env)
    holders = [0xB00, 0xB01, 0xB02, 0xB03]
    await hold_reads(env, holders, 1)
    waiters = [0xB10, 0xB11]
    await hold_reads(env, waiters, 1)
    assert all(waited(env, line) for line in waiters)
    env.cfg_cap[1] = 2
    env.res_model.cap[1] = 2
    env.cfg_apply_now = True
    await env.run(3)
    assert not (int(dut.mshr_wait_ok.value) >> 1) & 1, "PARTID 1 may wait above its lowered cap"
    # Free the holders one at a time
    order = sorted((read for read in env.r_queue if read["line"] in holders), key=lambda read: read["due"])
    for number, read in enumerate(order):
        read["due"] = env.cycle + 5 + 40 * number
    await env.run_until(lambda: all(line in last for line in holders), 400, "the holders' fills")
    await env.run_until(lambda: all(ar_cycle(env, line) is not None for line in waiters), 100, "the waiters")
    third = last[holders[2]] if holders[2] in last else None
    ends = sorted(last[line] for line in holders)
    assert ar_cycle(env, waiters[0]) == ends[2] + 1, "first waiter AR %d, frees %s" % (ar_cycle(env, waiters[0]), ends)
    assert ar_cycle(env, waiters[1]) == ends[3] + 1, "second waiter AR %d, frees %s" % (ar_cycle(env, waiters[1]), ends)
    assert third is not None
    await env.drain(3000)
    env.check_final()


@cocotb.test()
async def test_snapshot_waiter(dut):
    """A waiting miss in scope at the snapshot holds mt_drained until its own fill has its data."""
    env = await new_env(dut, 55)
    await configure(env, cap={1: 1})
    env.read_latency = 120
    last = track_last_beats(env)
    await hold_reads(env, [0xC00], 1)
    await hold_reads(env, [0xC01], 1)
    assert waited(env, 0xC01)

    async def snapshot(partid):
        dut.mt_snap.value = 1
        dut.mt_snap_all.value = 0
        dut.mt_snap_partid.value = partid
        await env.step()
        dut.mt_snap.value = 0
        await env.step()

    # Nothing of PARTID 3 is in flight
    await snapshot(3)
    assert int(dut.mt_drained.value), "a snapshot of an idle PARTID waits"
    await snapshot(1)
    assert not int(dut.mt_drained.value), "the snapshot of PARTID 1 found nothing to wait for"
    start = env.cycle
    drained = None
    while drained is None and env.cycle < start + 2000:
        await env.step()
        if int(dut.mt_drained.value):
            drained = env.cycle
    assert drained is not None, "mt_drained never rose"
    assert 0xC01 in last and last[0xC01] < drained, "mt_drained rose in cycle %d before the waiter's data (%s)" % (
        drained, last.get(0xC01))
    assert any(op == ALLOC_WAIT for _, op, _ in env.mop_log)
    await env.drain(3000)
    env.check_final()
