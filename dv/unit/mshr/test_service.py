"""Target service of the fill queue: rows per target, order, and retirement after the copy."""

import cocotb

from mshr_env import ADD_READ, ALLOC_READ, FILL_DONE, FULL_MASK, MshrEnv


async def new_env(dut, seed):
    env = MshrEnv(dut, seed * 1000003 + cocotb.RANDOM_SEED)
    await env.start()
    await env.run(5)
    return env


def lb_of_fill(env, line):
    """Line buffer of the FILL_DONE of line, from the operation log."""
    for _, op, fields in reversed(env.mop_log):
        if op == FILL_DONE and fields.get("line") == line:
            return fields["lb"]
    return None


def handles_of(env, line):
    """Handles of line in the order they joined."""
    return [fields["handle"] for _, op, fields in env.mop_log
            if op in (ALLOC_READ, ADD_READ) and fields.get("line") == line]


async def guarded_run(env, cycles):
    """Run, and fail if a fill-queue entry retires while the copy engine still works on its buffer."""
    dut = env.dut
    width = 7
    for _ in range(cycles):
        await env.step()
        retire = int(dut.u_table.fq_retire.value)
        if not retire or not int(dut.u_lb.wt_busy_reg.value):
            continue
        copy_lb = int(dut.u_lb.wt_lb_reg.value)
        flat = int(dut.fq_lb_flat.value)
        for index in range(8):
            if (retire >> index) & 1 and ((flat >> (index * width)) & ((1 << width) - 1)) == copy_lb:
                env.fail("line buffer %d retired while its write-through copy was still running" % copy_lb)


@cocotb.test()
async def test_one_target_each_rows(dut):
    """One read per line, once for every non-empty set of rows, with installs and bypasses."""
    env = await new_env(dut, 41)
    env.p_rd_ready = 1.0
    line = 0x800
    masks = list(range(1, 1 << env.beats))
    for rows in masks * 3:
        env.read(line, env.rng.randrange(4), rows=rows)
        line += 1
        await env.run(env.rng.randint(0, 6))
    await env.drain()
    env.check_final()
    sent = len(env.row_log)
    expected = sum(bin(rows).count("1") for rows in masks) * 3
    dut._log.info("targets %d, rows sent %d", env.served, sent)
    assert env.served == len(masks) * 3
    assert sent == expected, "%d rows sent, the bursts read %d" % (sent, expected)


@cocotb.test()
async def test_several_targets(dut):
    """Reads of one line with different rows join while the miss waits, and are served latest first."""
    env = await new_env(dut, 43)
    env.p_rd_ready = 1.0
    env.read_latency = 120
    env.p_install = 0.5
    rounds = 12
    checked = 0
    for number in range(rounds):
        line = 0x900 + number
        count = env.rng.randint(2, 8)
        wanted = [env.rng.randrange(1, 1 << env.beats) for _ in range(count)]
        env.read(line, 1, rows=wanted[0])
        await env.run_until(lambda: line in env.entries, 60, "the miss of line 0x%x" % line)
        for rows in wanted[1:]:
            env.read(line, 2, rows=rows)
            await env.run(2)
        await env.drain()
        handles = handles_of(env, line)
        assert len(handles) == count, "%d targets joined, %d asked" % (len(handles), count)
        rows_out = [(cycle, handle, beat) for cycle, handle, beat in env.row_log if handle in handles]
        total = sum(bin(rows).count("1") for rows in wanted)
        assert len(rows_out) == total, "%d rows sent, the targets read %d" % (len(rows_out), total)

        # latest target first, and no gap between targets with the ingress always ready
        first_seen = []
        for _, handle, _ in rows_out:
            if handle not in first_seen:
                first_seen.append(handle)
        assert first_seen == list(reversed(handles)), "served %s, joined %s" % (first_seen, handles)
        span = rows_out[-1][0] - rows_out[0][0] + 1
        assert span == total, "rows of one entry took %d cycles for %d rows" % (span, total)
        checked += 1
        env.row_log.clear()
    env.check_final()
    assert checked == rounds


@cocotb.test()
async def test_copy_before_retire(dut):
    """A bypassed whole-line write and a bypassed fill with merges and a one-row target, each
    followed by whole-line writes that could take its line buffer."""
    env = await new_env(dut, 47)
    env.p_rd_ready = 1.0
    cases = 0
    for number in range(16):
        first = 0xA00 + number * 0x40
        second = first + 1
        env.force_bypass.update({first, second})
        if number % 2 == 0:
            # two whole-line write misses, so that the second copy waits for the first
            env.write(first, 1, FULL_MASK, env.rng.getrandbits(512))
            env.write(second, 1, FULL_MASK, env.rng.getrandbits(512))
        else:
            env.read_latency = 60
            env.read(first, 1, rows=1 << env.rng.randrange(env.beats))
            env.read(second, 1, rows=1 << env.rng.randrange(env.beats))
            await guarded_run(env, 10)
            env.write(first, 2, env.rng.getrandbits(64) | 1, env.rng.getrandbits(512))
            env.write(second, 2, env.rng.getrandbits(64) | 1, env.rng.getrandbits(512))
        for _ in range(400):
            if lb_of_fill(env, second) is not None:
                break
            await guarded_run(env, 1)
        assert lb_of_fill(env, second) is not None, "no fill pass for line 0x%x" % second
        for offset in range(12):
            env.write(first + 2 + offset, 3, FULL_MASK, env.rng.getrandbits(512))
            await guarded_run(env, 1)
        await guarded_run(env, 200)
        cases += 1
    await env.drain()
    env.check_final()
    bypassed = [line for line in env.force_bypass if env.aw_log and any(entry[1] == line for entry in env.aw_log)]
    dut._log.info("cases %d, bypassed lines written to memory %d", cases, len(bypassed))
    assert len(bypassed) == len(env.force_bypass), "a bypassed line never went to memory"
