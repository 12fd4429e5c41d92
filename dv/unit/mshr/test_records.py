"""Write records against misses: youngest record decides, B and release around a match, every record in use."""

import cocotb

from mshr_env import ALLOC_READ, ERR_MEM_POISON, EVICT, MshrEnv


async def new_env(dut, seed):
    env = MshrEnv(dut, seed * 1000003 + cocotb.RANDOM_SEED)
    await env.start()
    await env.run(5)
    env.p_install = 1.0
    return env


async def evicted(env, line, owner, value):
    """Make line dirty in the cache stand-in and evict it into a full-line record."""
    env.preload(line, owner, True, value)
    env.evict(line)
    await env.run_until(lambda: env.live_records(line), 20, "the eviction")
    await env.run_until(lambda: env.data_job is None and not env.data_jobs, 40, "victim rows")
    await env.run(2)
    return env.live_records(line)[-1]


@cocotb.test()
async def test_youngest_record_decides(dut):
    """Dirty B evicted to E1, partial write P2 written through, then a read of B."""
    env = await new_env(dut, 41)
    line = 0x700
    env.mw_enable = False
    victim_value = env.rng.getrandbits(512)
    await evicted(env, line, 2, victim_value)
    mask = 0x0000FFFF00000000
    env.write(line, 3, mask, env.rng.getrandbits(512))
    await env.run_until(lambda: len(env.live_records(line)) == 2, 20, "the write-through")
    read = env.read(line, 1)
    await env.run(60)
    cam = read["cam"]
    assert cam["wrec_hit"], "read missed the write records"
    assert not cam["wrec_full"], "read offered a copy of E1 although P2 is younger"
    assert not any(entry[1] == line for entry in env.ar_log), "memory read before the records cleared"
    env.mw_enable = True
    await env.drain()
    b_cycles = [cycle for cycle, b_line in env.b_log if b_line == line]
    ar_cycles = [cycle for cycle, ar_line, _ in env.ar_log if ar_line == line]
    assert len(b_cycles) == 2 and ar_cycles and ar_cycles[0] > max(b_cycles)
    env.check_final()

    # Without P2 the same read copies E1 and sends no memory read
    line = 0x710
    env.mw_enable = False
    await evicted(env, line, 2, env.rng.getrandbits(512))
    read = env.read(line, 1)
    await env.run(30)
    assert read["cam"]["wrec_full"], "full record not offered for a copy"
    env.mw_enable = True
    await env.drain()
    assert not any(entry[1] == line for entry in env.ar_log), "memory read sent although the line was copied"
    env.check_final()


@cocotb.test()
async def test_b_around_match(dut):
    """Release and B of the matched record in each cycle around the match."""
    env = await new_env(dut, 43)
    offsets = {}
    for b_delay, partial in ((1, False), (1, True), (4, False), (4, True)):
        env.b_latency = (b_delay, b_delay)
        for offset in range(-5, 7):
            base = (0x40 if partial else 0) + (0x80 if b_delay > 1 else 0) + offset + 8
            line = 0x800 + base
            rival = 0xA00 + base
            env.mw_enable = False
            if partial:
                env.write(line, 2, 0xFF00, env.rng.getrandbits(512))
                await env.run_until(lambda: env.live_records(line), 20, "the write-through")
                await env.run(4)
            else:
                await evicted(env, line, 2, env.rng.getrandbits(512))
            env.preload(rival, 3, True, env.rng.getrandbits(512))

            # The read enters T2 at start, T3 is start + 1. The egress grants
            # a cycle before take and takes the record at take, W data returns over the following cycles and
            # the release pulse follows the last beat.
            start = env.cycle + 12
            read = env.read(line, 1, not_before=start)
            env.evict(rival, not_before=start + 1)
            take = start + 1 + offset - env.beats - 2
            env.mw_enable_at = take - 1
            await env.run_until(lambda: read.get("t2_cycle") is not None, 40, "the read lookup")
            await env.drain()
            releases = [cycle for cycle, _ in env.release_log if cycle >= take]
            b_cycles = [cycle for cycle, b_line in env.b_log if b_line == line]
            t3 = read["t2_cycle"] + 1
            offsets[(b_delay, partial, offset)] = (releases[0] - t3 if releases else None, b_cycles[-1] - t3, read["cam"])

            # A copy source must not be handed to the rival eviction
            copies = [(cycle, fields) for cycle, op, fields in env.mop_log
                      if op == ALLOC_READ and fields["line"] == line and fields["copy"]]
            if copies:
                cycle, fields = copies[-1]
                rivals = [c for c, op, f in env.mop_log
                          if op == EVICT and f["victim_line"] == rival and f["wbb"] == fields["copy_wbb"]
                          and cycle - 2 <= c <= cycle + 2]
                assert not rivals, "pinned entry %d reused by a new victim" % fields["copy_wbb"]
            env.check_final()
    for key, value in sorted(offsets.items()):
        dut._log.info("partial %d: release %+d, B %+d after T3, wrec_hit %d wrec_full %d",
                      key[1], value[0], value[1], value[2]["wrec_hit"], value[2]["wrec_full"])
    for partial in (False, True):
        released = {value[0] for key, value in offsets.items() if key[1] == partial}
        answered = {value[1] for key, value in offsets.items() if key[1] == partial}
        for want in range(-2, 5):
            assert want in released, "no run with the release %+d cycles after T3" % want
            assert want in answered, "no run with B %+d cycles after T3" % want
    assert any(value[2]["wrec_full"] for key, value in offsets.items() if not key[1]), "no run copied"


@cocotb.test()
async def test_copy_poisoned_entry(dut):
    """A read copying a victim with a bad word gets SLVERR, and so does a read from memory."""
    env = await new_env(dut, 47)
    line = 0x900
    env.mw_enable = False
    env.preload(line, 2, True, env.rng.getrandbits(512), poison=0x04)
    env.evict(line)
    await env.run_until(lambda: env.live_records(line), 20, "the eviction")
    await env.run_until(lambda: env.data_job is None and not env.data_jobs, 40, "victim rows")
    await env.run(2)
    read = env.read(line, 1)
    await env.run(30)
    assert read["cam"]["wrec_full"], "poisoned victim not offered for a copy"
    env.mw_enable = True
    await env.drain()
    assert (ERR_MEM_POISON, line, 1) in env.errors_seen, "copy of a poisoned entry not logged"
    assert env.mem_poison.get(line) == 0x04, "poison did not reach memory"
    env.read(line, 3)
    await env.drain()
    assert env.errors_seen.count((ERR_MEM_POISON, line, 3)) == 1, "read of a poisoned line not logged"
    env.check_final()


@cocotb.test()
async def test_released_record_not_copied(dut):
    """A record whose entry went to memory and was reused holds no data, so a read of its line is not copied."""
    env = await new_env(dut, 53)
    env.b_latency = (400, 400)
    line = 0xB00
    other = 0xC00
    env.write(line, 2, 0x00FF00FF00000000, env.rng.getrandbits(512))
    await env.run_until(lambda: env.live_records(line), 20, "the write-through")
    record = env.live_records(line)[0]
    await env.run_until(lambda: any(wbb == record.wbb for _, wbb in env.release_log), 60, "the release")

    # B of the write-through is still out, and its entry now takes a whole victim line
    env.mw_enable = False
    victim = await evicted(env, other, 3, env.rng.getrandbits(512))
    assert victim.wbb == record.wbb, "victim took entry %d, released entry was %d" % (victim.wbb, record.wbb)
    assert env.live_records(line), "B of the write-through came back too early"
    read = env.read(line, 1)
    await env.run_until(lambda: read.get("cam") is not None, 40, "the read lookup")
    assert read["cam"]["wrec_hit"], "read missed the write record still waiting for B"
    assert not read["cam"]["wrec_full"], "entry %d offered for a copy after its record was released" % victim.wbb
    env.mw_enable = True
    await env.drain()
    env.check_final()


@cocotb.test()
async def test_b_each_cycle_around_match(dut):
    """A read meets a full-line record whose B lands in each cycle from T3 - 3 to T3 + 5.

    The record's entry is released in each cycle from T3 - 8 to T3 + 3, and a
    dirty eviction of another line follows the read, so an entry freed under
    the read can be taken again at once.
    """
    env = await new_env(dut, 59)
    pinned = {"line": None, "b": None}
    finish_write = env.finish_write

    # Hold the record's B to the cycle the case asks for, never before the
    # cycle after its entry's release
    def finish_pinned(write):
        finish_write(write)
        if write["line"] == pinned["line"]:
            _, wrec, rec = env.b_queue[-1]
            env.b_queue[-1] = (max(pinned["b"], env.cycle + 2), wrec, rec)

    env.finish_write = finish_pinned
    cases = [(release, b) for release in (-8, -4, -2, -1, 0, 1, 2, 3) for b in range(-3, 6) if b > release]
    outcomes = []
    for index, (release, b) in enumerate(cases):
        line = 0x1400 + index
        rival = 0x1800 + index
        env.mw_enable = False
        await evicted(env, line, 2, env.rng.getrandbits(512))
        env.preload(rival, 3, True, env.rng.getrandbits(512))
        start = env.cycle + 24
        t3 = start + 1
        pinned["line"] = line
        pinned["b"] = t3 + b
        take = t3 + release - env.beats - 2
        env.mw_enable_at = take - 1

        # A dirty eviction close behind the read wants a free writeback entry
        read = env.read(line, 1, not_before=start)
        env.evict(rival, not_before=start + index % 3)
        await env.run_until(lambda: read.get("t2_cycle") is not None, 60, "the read lookup")
        await env.run_until(lambda: read["handle"] is not None and read["handle"] not in env.handle_entry,
                            800, "the read to be served (release %+d, B %+d)" % (release, b))
        await env.drain()
        env.check_final()

        seen_t3 = read["t2_cycle"] + 1
        released = [cycle for cycle, _ in env.release_log if cycle >= take][0]
        b_cycle = [cycle for cycle, b_line in env.b_log if b_line == line][0]
        assert (seen_t3, released - seen_t3, b_cycle - seen_t3) == (t3, release, b), (
            "case release %+d B %+d ran as T3 %d, release %+d, B %+d" % (
                release, b, seen_t3, released - seen_t3, b_cycle - seen_t3))
        copied = any(op == ALLOC_READ and fields["line"] == line and fields["copy"]
                     for _, op, fields in env.mop_log)
        reads = [cycle for cycle, ar_line, _ in env.ar_log if ar_line == line]
        if copied:
            assert not reads, "line 0x%x copied and also read from memory" % line
        else:
            assert len(reads) == 1 and reads[0] > b_cycle, (
                "memory reads of line 0x%x at %s, B at %d" % (line, reads, b_cycle))
        outcomes.append((release, b, "copy" if copied else "read %+d" % (reads[0] - seen_t3)))
    for release, b, outcome in outcomes:
        dut._log.info("release %+d, B %+d after T3: %s", release, b, outcome)
    assert any(o[2] == "copy" for o in outcomes) and any(o[2] != "copy" for o in outcomes)


@cocotb.test()
async def test_take_as_granted(dut):
    """A miss links the PARTID's other record in the grant cycle, and the take follows the grant cycle.

    PARTID 3 holds write-throughs A and B, and a read of B's line already
    waits, so B alone is urgent. A read of A's line links A in the cycle in
    which the egress grants PARTID 3. The take must hand over B, the urgent
    record of the grant cycle, and A follows.
    """
    env = await new_env(dut, 61)
    env.mw_enable = False
    first, second = 0xD00, 0xD40
    env.write(first, 3, 0xFF00, env.rng.getrandbits(512))
    await env.run_until(lambda: env.live_records(first), 20, "the first write-through")
    env.write(second, 3, 0x00FF, env.rng.getrandbits(512))
    await env.run_until(lambda: env.live_records(second), 20, "the second write-through")
    env.read(second, 1)
    await env.run_until(lambda: any(op == ALLOC_READ and fields["line"] == second
                                    for _, op, fields in env.mop_log), 40, "the miss on B")
    await env.run(4)

    # The read of A is decided at T4, two cycles after T2, which is the grant cycle
    start = env.cycle + 6
    read = env.read(first, 2, not_before=start)
    env.mw_enable_at = start + 2
    await env.run_until(lambda: len([entry for entry in env.aw_log if entry[0] > start]) >= 2, 80,
                        "both writes")
    links = [cycle for cycle, op, fields in env.mop_log if op == ALLOC_READ and fields["line"] == first]
    assert read["t2_cycle"] == start and links == [start + 2], (
        "case not built: T2 at %s, link at %s, grant at %d" % (read["t2_cycle"], links, start + 2))
    sent = [(line, wrec) for cycle, line, wrec, _ in env.aw_log if cycle > start]
    wrec_of = {line: wrec for line, wrec in sent}
    assert wrec_of[first] < wrec_of[second], "record A is not the lower index, so the case shows nothing"
    assert [line for line, _ in sent] == [second, first], (
        "take order %s, the grant cycle had only B urgent" % ["0x%x" % line for line, _ in sent])
    env.mw_enable = True
    await env.drain()
    env.check_final()


@cocotb.test()
async def test_every_record(dut):
    """Write-throughs of distinct lines while memory holds every B take each
    record once, the next one waits while all are held, and B frees them."""
    env = await new_env(dut, 71)
    records = int(dut.NUM_WREC.value)
    hold = 4000
    env.b_latency = (hold, hold)
    lines = [0x20000 + 0x40 * k for k in range(records + 4)]
    for line in lines:
        env.write(line, line % 7, 0x00FF00FF00FF00FF, env.rng.getrandbits(512))
    await env.run_until(lambda: sum(len(env.live_records(line)) for line in lines) >= records, 40 * records,
                        "a write-through on every record")
    await env.run(200)
    live = sum(len(env.live_records(line)) for line in lines)
    sent = sorted(wrec for _, _, wrec, _ in env.aw_log)
    assert live == records, "%d write-throughs hold records, %d records" % (live, records)
    assert sent == list(range(records)), "records sent: %s" % sent
    assert not int(dut.mshr_wbb_ok.value), "WRITE_THRU allowed with every record held"

    # The writes that waited take records freed by B
    await env.drain(limit=3 * hold)
    assert sum(1 for _ in env.b_log) == len(lines)
    reused = [wrec for _, _, wrec, _ in env.aw_log[records:]]
    assert len(reused) == 4 and len(set(reused)) == 4 and max(reused) < records
    env.check_final()
