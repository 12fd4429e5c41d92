"""bll_mshr against the harness model: traffic, errors, wake-up, caps, bandwidth."""

import cocotb

from mshr_env import (
    ERR_MEM_POISON,
    ERR_MEM_READ,
    FULL_MASK,
    MshrEnv,
    random_traffic,
)


async def new_env(dut, seed):
    env = MshrEnv(dut, seed * 1000003 + cocotb.RANDOM_SEED)
    await env.start()
    await env.run(5)
    return env


@cocotb.test()
async def test_random_traffic(dut):
    """Reads, merges, write-throughs, full-line writes and evictions over few lines."""
    env = await new_env(dut, 11)
    lines = list(range(0x100, 0x100 + 40))
    await random_traffic(env, 5000, lines, [0, 1, 2, 3], {"issue": 0.7})
    await env.drain()
    env.check_final()
    counts = env.mop_count
    dut._log.info("operations %s, targets served %d, NACKs %d", counts, env.served, env.nacks)
    for op in range(7):
        assert counts.get(op, 0) > 0, "operation %d never issued" % op
    assert env.served > 200


@cocotb.test()
async def test_random_errors(dut):
    """Random traffic with memory read errors, poison and write errors."""
    env = await new_env(dut, 23)
    lines = list(range(0x200, 0x200 + 32))
    env.b_err_lines = set(lines[::5])
    env.read_latency = 40
    await random_traffic(env, 4000, lines, [0, 1, 2, 3, 4], {"issue": 0.7, "error": 0.02})
    await env.drain()
    env.check_final()
    kinds = {entry[0] for entry in env.errors_seen}
    dut._log.info("error entries %d, kinds %s", len(env.errors_seen), sorted(kinds))
    assert ERR_MEM_READ in kinds and ERR_MEM_POISON in kinds


@cocotb.test()
async def test_random_pressure(dut):
    """Every resource runs out: MSHRs, targets, fill queue, writeback buffer."""
    env = await new_env(dut, 31)
    env.read_latency = 150
    env.p_fq_ready = 0.3
    env.p_rd_ready = 0.3
    env.data_stall = 0.5
    env.b_latency = (20, 80)
    env.cfg_cap[2] = 4
    env.cfg_reserve[3] = 6
    env.res_model.cap[2] = 4
    env.res_model.reserve[3] = 6
    env.cfg_apply_now = True
    await env.run(50)
    hot = list(range(0x3000, 0x3004))
    wide = list(range(0x4000, 0x4000 + 400))
    rng = env.rng
    for cycle in range(6000):
        # Slow the egress in bursts so that the writeback buffer fills up
        env.p_mw_take = 0.005 if (cycle // 1500) % 2 else 0.5
        if len(env.pending) < 8:
            line = rng.choice(hot) if rng.random() < 0.3 else rng.choice(wide)
            partid = rng.randrange(6)
            pick = rng.random()
            if pick < 0.6:
                env.read(line, partid)
            elif pick < 0.75:
                env.write(line, partid, FULL_MASK, rng.getrandbits(512))
            elif pick < 0.9:
                env.write(line, partid, rng.getrandbits(64) | 1, rng.getrandbits(512))
            else:
                dirty = [l for l, state in env.cache.items() if state["dirty"]]
                if dirty:
                    env.evict(rng.choice(dirty))
        await env.step()
    env.p_mw_take = 1.0
    await env.drain(40000)
    env.check_final()
    dut._log.info("NACKs by reason %s, copies %d, urgent takes %d, operations %s",
                  env.nack_reasons, env.copies, env.urgent_takes, env.mop_count)
    for reason in ("mshr", "target", "fq", "wbb"):
        assert env.nack_reasons.get(reason, 0) > 0, "no request ever waited for %s" % reason
    assert env.urgent_takes > 0


@cocotb.test()
async def test_fill_error_merged_write(dut):
    """Memory error or poison on a fill that holds merged writes."""
    env = await new_env(dut, 5)
    env.read_latency = 80
    env.p_install = 1.0
    cases = [("err", 0x00FF00FF00000F0F), ("poison", 0x1), ("err", FULL_MASK), ("poison", FULL_MASK)]
    for number, (kind, mask) in enumerate(cases):
        line = 0x400 + number
        env.inject[line] = kind
        env.read(line, 1)
        await env.run_until(lambda: line in env.entries, 50, "the miss")
        await env.run(10)
        env.write(line, 2, mask, env.rng.getrandbits(512))
        await env.run(3)
        env.read(line, 3)
        await env.drain()
        writes = [entry for entry in env.aw_log if entry[1] == line]
        if mask != FULL_MASK:
            assert writes, "merged bytes of a failed fill never went to memory"
        expected_type = ERR_MEM_POISON if kind == "poison" else ERR_MEM_READ
        assert (expected_type, line, 1) in env.errors_seen, "fill error not logged"
        # A later read of the line must see the merged bytes
        env.evict(line)
        await env.drain()
        env.read(line, 4)
        await env.drain()
    env.check_final()


@cocotb.test()
async def test_merge_after_bypass(dut):
    """A write that meets a bypassed fill still serving its targets waits for it."""
    env = await new_env(dut, 7)
    env.read_latency = 60
    line = 0x520
    env.force_bypass = {line}
    env.p_rd_ready = 0.0
    for partid in range(8):
        env.read(line, partid % 4)
    await env.run_until(lambda: line in env.entries, 50, "the miss")
    await env.run_until(lambda: line not in env.entries, 400, "the bypass decision")
    write = env.write(line, 5, 0xF0, env.rng.getrandbits(512))
    await env.run(150)
    cams = write.get("cams", [])
    assert cams, "write never looked up"
    assert all(cam["hit"] and cam["closed"] for _, cam in cams), "closed entry not reported as closed: %s" % cams
    assert len(cams) >= 2, "write not retried while the entry was closed"
    env.p_rd_ready = 1.0
    await env.drain()
    final = write["cams"][-1][1]
    assert not final["hit"], "entry still reported after it retired"
    assert any(entry[1] == line for entry in env.aw_log), "write never reached memory"
    env.check_final()


@cocotb.test()
async def test_merge_while_fill_waits(dut):
    """A write merged while the fill pass waits for the tagpipe leaves the offered request unchanged."""
    env = await new_env(dut, 41)
    env.read_latency = 30
    env.p_fq_ready = 0.0
    line = 0x700
    env.read(line, 1)
    await env.run_until(lambda: int(dut.fq_req_valid.value) == 1, 300, "the fill pass offer")
    offered = env.cycle
    env.write(line, 2, 0xF0, env.rng.getrandbits(512))
    await env.run(80)
    entry = env.entries[line]
    assert entry.last_merge_cycle > offered, "the write did not merge while the fill pass waited"
    env.p_fq_ready = 1.0
    await env.drain()
    env.check_final()


@cocotb.test()
async def test_wake_on_free(dut):
    """alloc_ok of a PARTID at its cap returns in the second cycle after its MSHR frees."""
    env = await new_env(dut, 3)
    # The stand-in refuses instead of queueing, so the free reaches the counts
    env.allow_wait = False
    env.cfg_cap[1] = 1
    env.res_model.cap[1] = 1
    env.cfg_apply_now = True
    await env.run(60)
    env.read_latency = 300
    done = {}
    env.on_last_beat = lambda read: done.setdefault(read["line"], env.cycle)
    env.read(0x600, 1)
    await env.run(6)
    assert not (env.flags["alloc_ok"] >> 1) & 1, "PARTID 1 may allocate past its cap"
    assert (env.flags["alloc_ok"] >> 2) & 1, "PARTID 2 blocked by PARTID 1's cap"
    env.read(0x601, 1)
    await env.run_until(lambda: 0x600 in done, 400, "the first fill")
    assert not (env.flags["alloc_ok"] >> 1) & 1, "flag rose before the last R beat"
    await env.step()
    assert not (env.flags["alloc_ok"] >> 1) & 1, "flag rose in the cycle after the last R beat"
    await env.step()
    assert (env.flags["alloc_ok"] >> 1) & 1, "flag did not return in the second cycle after the last R beat"
    await env.drain(3000)
    env.check_final()


def random_config(env, rng):
    partids = env.num_partids
    reserve = [0] * partids
    cap = [64] * partids
    budget = 64
    for p in rng.sample(range(partids), 6):
        reserve[p] = rng.randint(1, 8)
        budget -= reserve[p]
    for p in rng.sample(range(partids), 6):
        cap[p] = rng.randint(max(1, reserve[p]), max(reserve[p], 12))
    assert budget >= 0
    return reserve, cap


@cocotb.test()
async def test_reservation_arithmetic(dut):
    """alloc_ok against the reservation and cap rule while MSHRs fill and free."""
    env = await new_env(dut, 9)
    # Every allocation must pass through T4, where the model counts it
    env.allow_wait = False
    rng = env.rng
    model = env.res_model
    for round_number in range(3):
        reserve, cap = random_config(env, rng)
        env.cfg_reserve = reserve
        env.cfg_cap = cap
        env.cfg_apply_now = True
        await env.step()
        model.reserve = list(reserve)
        model.cap = list(cap)
        # While the total is rebuilt the flags may only be stricter
        for _ in range(env.num_partids + 4):
            await env.step()
            flags = env.flags["alloc_ok"]
            assert flags & ~model.flags() == 0, "flag set during the rebuild that the rule forbids"
        await env.run(4)
        assert env.flags["alloc_ok"] == model.flags(), "flags after apply 0x%x, model 0x%x" % (
            env.flags["alloc_ok"], model.flags())

        env.read_latency = 1 << 20
        env.on_alloc = lambda partid: model.used.__setitem__(partid, model.used[partid] + 1)
        line = 0x1000 + round_number * 0x200
        checks = 0
        for _ in range(90):
            partid = rng.randrange(env.num_partids)
            if rng.random() < 0.5:
                partid = rng.choice([p for p in range(env.num_partids) if reserve[p] or cap[p] < 64])
            env.read(line, partid)
            line += 1
            await env.run(4)
            env.retry.clear()
            await env.run(3)
            assert env.flags["alloc_ok"] == model.flags(), "flags 0x%x, model 0x%x, used %s" % (
                env.flags["alloc_ok"], model.flags(), model.used)
            checks += 1

        # Free MSHRs one at a time by answering their reads. Requests refused
        # in the last few cycles are dropped so that no new read joins in.
        env.retry.clear()
        await env.run(4)
        env.retry.clear()
        def on_last(read):
            entry_partid = read["partid"]
            model.used[entry_partid] -= 1

        env.on_last_beat = on_last
        for read in env.r_queue:
            read["partid"] = next(e.partid for e in env.entries.values() if e.line == read["line"])
        order = list(env.r_queue)
        rng.shuffle(order)
        for read in order:
            read["due"] = env.cycle + 1
            await env.run(12)
            assert env.flags["alloc_ok"] == model.flags(), "flags 0x%x after a free, model 0x%x" % (
                env.flags["alloc_ok"], model.flags())
            checks += 1
        env.on_last_beat = None
        env.on_alloc = None
        env.read_latency = 40
        await env.drain(4000)
        assert sum(model.used) == 0
        dut._log.info("round %d: %d flag checks", round_number, checks)
    env.check_final()


async def measure_bandwidth(env, latency, cycles, warmup, partids=4):
    """Return lines a cycle, and the mean and worst cycles from the last R beat
    of an MSHR's read (as the unit sees it) to the take of its next read."""
    env.read_latency = latency
    env.unlimited_ways = True
    env.p_install = 1.0
    env.p_fq_ready = 1.0
    env.p_rd_ready = 1.0
    env.data_stall = 0.0
    line = 0x10000 + latency * 0x1000 + partids * 0x100000
    start = env.cycle
    first_read = len(env.read_log)
    while env.cycle < start + warmup + cycles:
        if len(env.pending) < 2:
            env.read(line, line % partids)
            line += 1
        await env.step()
    first = start + warmup
    last = start + warmup + cycles
    lines = sum(1 for cycle, _, _ in env.ar_log if first <= cycle < last)
    # Refused reads stay for their retry, as the ingress keeps them
    env.pending.clear()
    await env.drain(6000)
    # A staged read is taken before its MSHR's last beat reaches the unit
    turnarounds = []
    before = {}
    for read in env.read_log[first_read:]:
        previous = before.get(read["mshr"])
        if previous is not None and first <= read["ar_cycle"] < last:
            turnarounds.append(read["ar_cycle"] - previous["last_cycle"])
        before[read["mshr"]] = read
    return lines / cycles, sum(turnarounds) / len(turnarounds), max(turnarounds)


@cocotb.test()
async def test_miss_bandwidth_unit(dut):
    """Read misses to new lines every cycle, memory answering after a fixed latency."""
    env = await new_env(dut, 1)
    for latency, partids in ((200, 4), (197, 4), (197, 1)):
        rate, overhead, worst = await measure_bandwidth(env, latency, 2000, 700, partids)
        dut._log.info(
            "miss bandwidth with the last R beat %d cycles after AR, %d PARTIDs: %.4f lines a cycle "
            "(target 0.32), an MSHR carries its next read %.2f cycles after its last R beat (worst %d)",
            latency, partids, rate, overhead, worst)
        # With one PARTID every free passes to a waiting miss, most of them
        # staged, so the read goes with the last beat at the port. Several
        # PARTIDs share frees by age, and the budget allows the slice 3 cycles
        # of every round trip. One R channel carries one beat a cycle, which
        # bounds the narrow variant.
        bound = min(64.0 / (latency + overhead), 1.0 / env.beats)
        limit = 1.0 if partids == 1 else 3.0
        assert overhead <= limit, "an MSHR carries its next read %.2f cycles after its last beat" % overhead
        assert rate >= 0.97 * bound, "miss bandwidth %.4f below %.4f" % (rate, bound)
    env.check_final()
