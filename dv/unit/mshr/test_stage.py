"""Hand-overs staged at the beat before a line's last at the memory port."""

import cocotb

from mshr_env import MshrEnv
from test_wait import ar_cycle, configure, hold_reads, new_env, track_last_beats, waited


def port_last(env, mshr, cycle):
    """Cycle of the first last beat of mshr at the port from cycle on."""
    beats = [c for c, m, beat in env.port_log if m == mshr and beat == env.beats - 1 and c >= cycle]
    return beats[0] if beats else None


def reads_of(env, line):
    return [read for read in env.read_log if read["line"] == line]


@cocotb.test()
async def test_stage_fire_at_last_beat(dut):
    """A PARTID at its cap: the hand-over is staged at the beat before the
    last, and the waiting miss's read is taken with the last beat at the port."""
    env = await new_env(dut, 61)
    await configure(env, cap={1: 1})
    env.read_latency = 150
    last = track_last_beats(env)
    await hold_reads(env, [0x800], 1)
    await hold_reads(env, [0x801], 1)
    assert waited(env, 0x801)
    holder = reads_of(env, 0x800)[0]
    pending = []
    while ar_cycle(env, 0x801) is None:
        await env.step()
        pending.append((env.mr_pending >> 1) & 1)
        assert env.cycle < 2000, "the waiting miss never reached memory"
    # The holder's last beat reaches the unit in the next cycle
    await env.step()
    pending.append((env.mr_pending >> 1) & 1)
    assert [entry[1:4] for entry in env.stage_log] == [(0x801, holder["mshr"], 1)], \
        "stages %s" % env.stage_log
    assert ar_cycle(env, 0x801) == holder["port_last"], "AR of the waiting miss in cycle %d, last beat at " \
        "the port in %d" % (ar_cycle(env, 0x801), holder["port_last"])
    assert holder["port_last"] == last[0x800] - 1
    assert reads_of(env, 0x801)[0]["mshr"] == holder["mshr"], "the staged read went out on another ID"
    assert not any(pending), "the staged MSHR showed as pending to the egress"
    await env.drain(3000)
    env.check_final()


@cocotb.test()
async def test_stage_interleaved(dut):
    """Memory interleaves the beats of several lines. A stage waits for the
    last beat of its own MSHR, whatever comes between."""
    env = await new_env(dut, 62)
    await configure(env, cap={1: 4})
    env.read_latency = 90
    env.r_interleave = 0.6
    lines = list(range(0x900, 0x940))
    for line in lines:
        env.read(line, 1)
    await env.drain(20000)
    env.check_final()
    assert env.stage_log, "no hand-over was staged"
    spread = 0
    for cycle, line, mshr in env.fire_log:
        stage = next(entry for entry in env.stage_log if entry[1] == line)
        expected = port_last(env, mshr, stage[0])
        assert cycle == expected, "line 0x%x staged in cycle %d fired in %d, last beat of MSHR %d in %s" % (
            line, stage[0], cycle, mshr, expected)
        others = [c for c, m, _ in env.port_log if stage[0] < c < cycle and m != mshr]
        spread += bool(others)
    assert spread, "no stage saw another line's beats before its last beat"
    assert len(env.fire_log) == len(env.stage_log)
    dut._log.info("%d staged hand-overs, %d with other lines' beats in between, %d reads",
                  len(env.stage_log), spread, len(lines))


@cocotb.test()
async def test_stage_ar_busy(dut):
    """The AR register is busy when the staged MSHR's last beat passes. The
    staged read goes first once it is free, and no other read goes before."""
    env = await new_env(dut, 63)
    await configure(env, cap={1: 1})
    env.read_latency = 120
    env.ar_busy = 3
    await hold_reads(env, [0xA00], 1)
    await hold_reads(env, [0xA01], 1)
    await hold_reads(env, [0xA80], 2)
    holder = reads_of(env, 0xA00)[0]
    env.read(0xA81, 2)
    await env.run_until(lambda: ar_cycle(env, 0xA01) is not None, 1000, "the staged read")
    assert ar_cycle(env, 0xA01) == holder["port_last"] + 3, "staged read in cycle %d, last beat in %d" % (
        ar_cycle(env, 0xA01), holder["port_last"])
    between = [cycle for cycle, _, _ in env.ar_log if holder["port_last"] <= cycle < ar_cycle(env, 0xA01)]
    assert not between, "reads taken in cycles %s ahead of the staged read" % between
    await env.drain(3000)
    env.check_final()


@cocotb.test()
async def test_stage_no_token(dut):
    """Without two tokens of the PARTID nothing is staged. The free is handed
    over in its cycle and the read is taken in the next."""
    env = await new_env(dut, 64)
    await configure(env, cap={1: 1, 2: 1})
    env.read_latency = 150
    env.stage_tokens = ~(1 << 1) & ((1 << env.num_partids) - 1)
    last = track_last_beats(env)
    await hold_reads(env, [0xB00], 1)
    await hold_reads(env, [0xB01], 1)
    await hold_reads(env, [0xB80], 2)
    await hold_reads(env, [0xB81], 2)
    await env.run_until(lambda: ar_cycle(env, 0xB01) is not None and ar_cycle(env, 0xB81) is not None, 1000,
                        "both waiting misses' reads")
    assert [entry[1] for entry in env.stage_log] == [0xB81], "stages %s" % env.stage_log
    assert ar_cycle(env, 0xB01) == last[0xB00] + 1, "plain hand-over read in %d, last beat in %d" % (
        ar_cycle(env, 0xB01), last[0xB00])
    await env.drain(3000)
    env.check_final()


@cocotb.test()
async def test_stage_fill_queue_full(dut):
    """Fill passes are held back until the fill queue fills. A stage needs
    only the fill-queue entry it reserves, so stages are also made while the
    queue holds six or more entries, and every reservation is there when its
    MSHR moves."""
    env = await new_env(dut, 65)
    await configure(env, cap={1: 6})
    env.read_latency = 60
    env.p_fq_ready = 0.0
    lines = list(range(0xC00, 0xC20))
    for line in lines:
        env.read(line, 1)
    await env.run(600)
    assert not int(dut.mshr_fq_ok.value), "the fill queue did not fill"
    env.p_fq_ready = 0.3
    await env.drain(20000)
    env.check_final()
    assert env.stage_log, "no hand-over was staged"
    crowded = [entry for entry in env.stage_log if entry[4]]
    assert crowded, "no stage while the fill queue held 6 or more entries: %s" % env.stage_log
    dut._log.info("%d staged hand-overs, %d with 6 or more fill-queue entries used", len(env.stage_log),
                  len(crowded))


@cocotb.test()
async def test_stage_reset(dut):
    """A reset between the stage and the last beat clears the stage, and the
    unit works from the reset state afterwards."""
    env = await new_env(dut, 66)
    await configure(env, cap={1: 1})
    env.read_latency = 150
    await hold_reads(env, [0xD00], 1)
    await hold_reads(env, [0xD01], 1)
    await env.run_until(lambda: env.stage is not None, 400, "the stage")
    assert env.stage["due"] is None
    fresh = MshrEnv(dut, 67 * 1000003 + cocotb.RANDOM_SEED)
    await fresh.reset()
    await fresh.run(5)
    assert int(dut.mr_stage.value) == 0 and int(dut.mr_pending.value) == 0
    assert int(dut.mt_drained.value), "state from before the reset is still in flight"
    assert int(dut.mshr_fq_ok.value), "a fill-queue reservation survived the reset"
    await configure(fresh, cap={1: 1})
    fresh.read_latency = 150
    await hold_reads(fresh, [0xD00], 1)
    await hold_reads(fresh, [0xD01], 1)
    await fresh.drain(3000)
    fresh.check_final()
    assert [entry[1] for entry in fresh.stage_log] == [0xD01], "stages after the reset %s" % fresh.stage_log


@cocotb.test()
async def test_stage_beside_free(dut):
    """Lines of one PARTID back to back at the port, with the egress refusing
    about half the stages. A line that is not staged frees in the cycle of the
    next line's stage beat and is handed over to the oldest waiting miss, and
    that stage then goes to the second oldest."""
    env = await new_env(dut, 68)
    await configure(env, cap={1: 8})
    env.read_latency = 80
    if env.beats > 2:
        # Four-beat lines meet the free of the line before only when beats interleave
        env.r_interleave = 0.5
    tokens = env.stage_tokens
    lines = list(range(0xE40, 0xEC0))
    for line in lines:
        env.read(line, 1)
    for _ in range(2500):
        env.stage_tokens = tokens if env.rng.random() < 0.5 else 0
        await env.step()
    env.stage_tokens = tokens
    await env.drain(20000)
    env.check_final()
    assert env.stage_seconds > 0, "no stage went to the second waiting miss beside a hand-over (%d stages)" % (
        len(env.stage_log))
    dut._log.info("%d staged hand-overs, %d of them to the second waiting miss", len(env.stage_log),
                  env.stage_seconds)
