"""bll_tagpipe decisions, replacement, ECC, init walk and throughput."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import tagpipe_model as tm
from tagpipe_env import CheckError, TagpipeEnv
from tagpipe_model import WAYS, Entry


async def setup(dut, seed=1):
    env = TagpipeEnv(dut, seed)
    await env.start()
    await env.wait_init()
    return env


def line_of(env, set_index, tag):
    return env.geometry.line_of(tag, set_index)


@cocotb.test()
async def test_init_walk(dut):
    """The init walk clears both arrays, and no request is taken before it ends."""
    env = TagpipeEnv(dut, 11)
    await env.start()
    geometry = env.geometry
    request = env.read(line_of(env, 5, 0x123), partid=1)
    cycles = await env.wait_init()
    first_taken = None
    for _ in range(10):
        if request.taken:
            first_taken = request.taken[0]
            break
        await FallingEdge(dut.clk)
    await env.drain()
    rows = geometry.rows
    dirty_rows = 0
    for bank in range(4):
        for row in range(rows):
            if int(env.tag_mem(bank)[row].value) or int(env.rrpv_mem(bank)[row].value):
                dirty_rows += 1
    touched = {(5 & 3, 5 >> 2)}
    dirty_rows -= sum(1 for bank, row in touched if int(env.tag_mem(bank)[row].value)
                      or int(env.rrpv_mem(bank)[row].value))
    env.log.info("init walk: init_done %d cycles after reset release (%d rows per bank), first request taken "
                 "at cycle %s, init_done seen at cycle %d, %d rows left non-zero", cycles, rows, first_taken,
                 cycles, dirty_rows)
    assert dirty_rows == 0, "init walk left %d rows non-zero" % dirty_rows
    assert cycles <= rows + 8, "init walk took %d cycles for %d rows" % (cycles, rows)
    assert first_taken is not None, "request never taken after init_done"
    env.check_errors()


@cocotb.test()
async def test_decision_table(dut):
    """Every T4 outcome of the ingress decision table once or more."""
    env = await setup(dut, 2)
    geometry = env.geometry
    p = 1

    # read miss allocates, its fill installs, then read and write hits
    x = line_of(env, 9, 0x11)
    env.read(x, p)
    await env.drain()
    env.read(x, p)
    env.write(x, p, mask=tm.FULL_MASK)
    env.write(x, p, mask=0xFF00)
    env.write(x, p, mask=0x0F)
    await env.drain()

    # no MSHR for PARTID 2, then the level returns
    blocked = {2}
    env.alloc_ok = lambda partid: partid not in blocked
    y = line_of(env, 10, 0x22)
    env.read(y, 2)
    await env.cycles(30)
    blocked.clear()
    await env.drain()

    # write misses: the partial one waits for a WBB entry, the whole-line one for a fill-queue entry
    fq_ok = [False]
    wbb_ok = [False]
    env.fq_ok = lambda: fq_ok[0]
    env.wbb_ok = lambda: wbb_ok[0]
    stats = env.model.stats
    before = {name: stats.get(name, 0) for name in ("WRITE_THRU", "ALLOC_LINE", "NACK_MSHR")}
    env.write(line_of(env, 11, 0x33), p, mask=0xF0)
    env.write(line_of(env, 12, 0x34), p, mask=tm.FULL_MASK)
    await env.cycles(20)
    wbb_ok[0] = True
    await env.cycles(60)
    assert stats.get("WRITE_THRU", 0) == before["WRITE_THRU"] + 1
    assert stats.get("ALLOC_LINE", 0) == before["ALLOC_LINE"]
    assert stats.get("NACK_MSHR", 0) > before["NACK_MSHR"], "whole-line miss was not held for the fill queue"
    fq_ok[0] = True
    await env.drain()
    assert stats.get("WRITE_THRU", 0) == before["WRITE_THRU"] + 1
    assert stats.get("ALLOC_LINE", 0) == before["ALLOC_LINE"] + 1
    env.write(line_of(env, 13, 0x35), p, mask=tm.FULL_MASK)
    await env.drain()

    # nine reads of one pending line: one allocation, seven targets, then a full list
    env.fill_latency = (400, 400)
    z = line_of(env, 14, 0x44)
    for _ in range(10):
        env.read(z, 3)
    env.write(z, 3, mask=0xFF)
    await env.cycles(150)
    env.fill_latency = (8, 30)
    for entry in env.mshr.values():
        if entry["state"] == "open":
            entry["fill_at"] = env.cycle
    await env.drain()

    # a fill that failed closes its entry without installing, later lookups wait
    env.fill_error_rate = 1.0
    w = line_of(env, 15, 0x55)
    env.read(w, p)
    while env.mshr.get(w, {}).get("state") != "closed":
        await FallingEdge(dut.clk)
    env.fill_error_rate = 0.0
    env.read(w, p)
    await env.drain()

    # write records: a partial record gives no copy, a full victim record does
    v = line_of(env, 16, 0x66)
    env.write(v, p, mask=0x3)
    await env.drain()
    env.read(v, p)
    env.records.append({"line": line_of(env, 17, 0x67), "full": 1, "wbb": 21, "expire": env.cycle + 500})
    env.read(line_of(env, 17, 0x67), p)
    await env.drain()
    env.check_image()

    stats = env.model.stats
    env.log.info("decision table: %s", env.summary())
    for name in ("read_hit", "write_hit_full_words", "write_hit_partial_dirty", "ALLOC_READ", "ADD_READ",
                 "NACK_TGT", "NACK_LINE", "NACK_MSHR", "NACK_WBB", "MERGE_WRITE", "WRITE_THRU", "ALLOC_LINE"):
        assert stats.get(name, 0) > 0, "outcome %s never reached" % name
    env.check_errors()


async def fill_and_wait(env, line, partid, dirty=0):
    fill = env.fill(line, partid, dirty=dirty)
    while fill.decision is None:
        await FallingEdge(env.dut.clk)
        env.check_errors()
    return fill.decision


def full_set(owners, tags=None, dirty=None):
    entries = []
    for way, owner in enumerate(owners):
        if owner is None:
            entries.append(Entry())
        else:
            entries.append(Entry(1, dirty[way] if dirty else 0, 0, owner, tags[way] if tags else 0x100 + way))
    return entries


@cocotb.test()
async def test_victim_classes(dut):
    """Victim class order, SRRIP choice and aging, quota flags and the two-cycle window."""
    env = await setup(dut, 3)
    partids = env.geometry.partids
    p, q, r = 1, 2, 3
    results = []

    async def case(name, set_index, owners, rrpv, expect_class, expect_way, guarantee=None, ceiling=None,
                   alloc_blocked=(), evict_blocked=(), dirty=None):
        env.guarantee = [1 << 20] * partids if guarantee is None else guarantee
        env.ceiling = [1 << 30] * partids if ceiling is None else ceiling
        env.alloc_blocked = [1 if x in alloc_blocked else 0 for x in range(partids)]
        env.evict_blocked = [1 if x in evict_blocked else 0 for x in range(partids)]
        env.preload(set_index, full_set(owners, dirty=dirty), rrpv)
        await env.cycles(4)
        decision = await fill_and_wait(env, line_of(env, set_index, 0x7000 + set_index), p)
        await env.drain()
        way = decision.mop.get("way") if decision.mop.get("installed") else None
        results.append((name, decision.note, way))
        assert decision.note == expect_class, "%s: class %s, expected %s" % (name, decision.note, expect_class)
        assert way == expect_way, "%s: way %s, expected %s" % (name, way, expect_way)

    low = [0] * partids
    high = [1 << 20] * partids
    mixed = [q] * 8 + [r] * 8
    await case("invalid ways first, no aging", 40, [q] * 5 + [None] * 11, [1] * 16, "invalid", 5)
    await case("over ceiling first", 41, mixed, [3, 0, 2, 3, 1, 1, 0, 0, 3, 3, 3, 3, 3, 3, 3, 3],
               "over_ceiling", 0, guarantee=low, ceiling=[1 << 30 if x != q else 2 for x in range(partids)])
    await case("over ceiling, aged by one", 42, mixed, [2, 0, 1, 2, 1, 1, 0, 0, 3, 3, 3, 3, 3, 3, 3, 3],
               "over_ceiling", 0, guarantee=low, ceiling=[1 << 30 if x != q else 2 for x in range(partids)])
    await case("over guarantee with requester", 43, [q] * 6 + [p] * 4 + [r] * 6,
               [3] * 6 + [1, 2, 2, 1] + [3] * 6, "over_guarantee", 7,
               guarantee=[0 if x == p else 1 << 20 for x in range(partids)])
    await case("evict blocked owner skipped", 44, mixed, [3] * 8 + [1] * 8, "over_guarantee", 8,
               guarantee=low, evict_blocked=(q,))
    await case("own lines at guarantee (C2)", 45, [q] * 4 + [p] * 3 + [r] * 9, [3] * 4 + [0, 1, 0] + [3] * 9,
               "own_recycle", 5, guarantee=high)
    await case("no own line, bypass", 46, mixed, [3] * 16, "own_recycle_bypass", None, guarantee=high)
    await case("at ceiling keeps to own lines", 47, [q] * 3 + [p] * 2 + [None] * 11, [0, 0, 0, 2, 2] + [0] * 11,
               "own_at_ceiling", 3, ceiling=[1 << 30 if x != p else 0 for x in range(partids)])
    await case("at ceiling, no own line", 48, [q] * 3 + [None] * 13, [0] * 16, "own_at_ceiling_bypass", None,
               ceiling=[1 << 30 if x != p else 0 for x in range(partids)])
    await case("alloc blocked keeps to own lines", 49, [q] * 14 + [p] * 2, [3] * 14 + [1, 1], "own_at_ceiling",
               14, guarantee=low, alloc_blocked=(p,))

    # back-to-back fills of one PARTID use the flags as they are, with no history
    env.guarantee = [1 << 20] * partids
    env.ceiling = [1 << 30] * partids
    env.alloc_blocked = [0] * partids
    env.evict_blocked = [0] * partids
    env.preload(50, full_set([None] * 16), [0] * 16)
    env.preload(51, full_set([q] * 2 + [None] * 14), [0] * 16)
    env.preload(52, full_set([p] + [None] * 15), [0] * 16)
    await env.cycles(4)
    fills = [env.fill(line_of(env, 50, 0x901), p), env.fill(line_of(env, 51, 0x902), p),
             env.fill(line_of(env, 52, 0x903), p)]
    await env.drain()
    results.append(("back-to-back fills", [fill.decision.note for fill in fills],
                    [fill.decision_cycle for fill in fills]))
    assert [fill.decision.note for fill in fills] == ["invalid"] * 3
    assert [fill.decision.mop["way"] for fill in fills] == [0, 2, 1]
    assert fills[2].decision_cycle - fills[0].decision_cycle == 2, "fills were not back to back"

    env.check_image()
    for name, note, way in results:
        env.log.info("victim case %-32s class %-24s way %s", name, note, way)
    env.log.info("victim classes: %s", env.summary())
    env.check_errors()


@cocotb.test()
async def test_recycle_own_lines(dut):
    """A lone PARTID holding all 16 ways of a set caches a seventeenth line (C2)."""
    env = await setup(dut, 4)
    partids = env.geometry.partids
    notes = []
    for label, guarantee in (("guarantee above its count", 1 << 20), ("reset guarantee with margin", 7)):
        env.guarantee = [guarantee] * partids
        set_index = 60 if guarantee > 8 else 61
        for tag in range(17):
            await fill_and_wait(env, line_of(env, set_index, 0x200 + tag), 1)
            await env.cycles(3)
        await env.drain()
        held = [entry.tag for entry in env.model.entries[set_index] if entry.valid]
        notes.append((label, env.victim_classes.copy(), len(held)))
        assert (0x200 + 16) in held, "%s: seventeenth line not installed" % label
        assert len(held) == 16
        env.read(line_of(env, set_index, 0x210), 1)
        await env.drain()
    env.check_image()
    for label, classes, held in notes:
        env.log.info("C2 %s: victim classes so far %s, lines held %d", label, classes, held)
    assert env.events_seen.get("BYPASS", 0) == 0, "a fill bypassed"
    env.check_errors()


@cocotb.test()
async def test_partial_write_check(dut):
    """Partial write hits on clean lines wait for the old-word check (C6)."""
    env = await setup(dut, 5)
    p = 2
    good = line_of(env, 70, 0x31)
    bad = line_of(env, 74, 0x32)
    env.preload(70, full_set([p] + [None] * 15, tags=[0x31] + [0] * 15), [2] + [0] * 15)
    env.preload(74, full_set([p] + [None] * 15, tags=[0x32] + [0] * 15), [2] + [0] * 15)
    env.rmw_delay = (12, 12)
    failing = set()
    env.rmw_bad = lambda request: request.line in failing

    # good result: dirty is set only after it, and the set stays locked until then
    write = env.write(good, p, slot=3, mask=0x0F)
    follower = env.read(good, p, slot=4)
    await env.drain()
    write_rsp = write.responses[0][0]
    follower_rsp = follower.responses[0][0]
    assert write.responses[0][1] == "ACCEPT_LATE", write.responses
    assert follower_rsp - write_rsp >= 12, "read passed the locked set after %d cycles" % (follower_rsp - write_rsp)
    assert env.model.entries[70][0].dirty == 1

    # bad result: RETRY, way invalidated, the retried write misses and writes through
    failing.add(bad)
    first = env.write(bad, p, slot=5, mask=0x0F00)
    second = env.write(bad, p, slot=5, mask=tm.FULL_MASK)
    await env.drain()
    env.check_image()
    env.check_write_order()
    env.log.info("C6 good: write %s, read answered %d cycles after the write", write.responses,
                 follower_rsp - write_rsp)
    env.log.info("C6 bad: first write %s, second write %s", first.responses, second.responses)
    assert [name for _, name in first.responses][:2] == ["ACCEPT_LATE", "RETRY"], first.responses
    assert first.responses[-1][1] == "ACCEPT" and second.responses[-1][1] == "ACCEPT"
    assert second.final_cycle > first.final_cycle
    assert env.model.stats.get("WRITE_THRU", 0) >= 1
    env.check_errors()


@cocotb.test()
async def test_tag_ecc(dut):
    """Correctable tag errors are fixed and written back, uncorrectable ones invalidate the way."""
    env = await setup(dut, 6)
    p = 1
    set_index = 80
    tags = [0x400 + way for way in range(WAYS)]
    env.preload(set_index, full_set([p] * 16, tags=tags), [1] * 16)
    await env.cycles(4)
    cases = [("data bit", 3, [7]), ("check bit", 9, [tm.ENTRY_W + 2]), ("valid bit", 4, [30]),
             ("two data bits", 5, [1, 12]), ("data and check bit", 6, [0, tm.ENTRY_W])]
    log = []
    for label, way, bits in cases:
        env.flip(set_index, way, bits)
        request = env.read(line_of(env, set_index, tags[way]), p)
        await env.drain()
        log.append((label, way, request.responses, env.model.stats.get("TAG_CORR", 0),
                    env.model.stats.get("TAG_FATAL", 0)))
        env.check_image([set_index])

    # errors in ways other than the one looked up, one fatal and one correctable
    env.flip(set_index, 10, [2])
    env.flip(set_index, 12, [3, 4])
    env.read(line_of(env, set_index, tags[0]), p)
    await env.drain()
    env.check_image([set_index])
    for item in log:
        env.log.info("tag ECC %-20s way %2d responses %s, TAG_CORR %d TAG_FATAL %d", *item)
    env.log.info("tag ECC: %s", env.summary())
    assert env.model.stats.get("TAG_CORR", 0) == 3
    assert env.model.stats.get("TAG_FATAL", 0) == 3
    env.check_errors()


@cocotb.test()
async def test_ecc_inval(dut):
    """ECC_INVAL invalidates a clean line that is still there and always answers RETRY."""
    env = await setup(dut, 7)
    set_index = 90
    entries = full_set([1, 2, 3] + [None] * 13, tags=[0x51, 0x52, 0x53] + [0] * 13, dirty=[0, 1, 0] + [0] * 13)
    env.preload(set_index, entries, [0] * 16)
    await env.cycles(4)
    env.ecc_inval(line_of(env, set_index, 0x51), 0)
    env.ecc_inval(line_of(env, set_index, 0x52), 1)
    env.ecc_inval(line_of(env, set_index, 0x99), 2)
    await env.drain()
    env.check_image()
    env.log.info("ECC_INVAL: %s", env.summary())
    assert env.model.stats.get("ecc_inval_done") == 1 and env.model.stats.get("ecc_inval_skipped") == 2
    env.check_errors()


@cocotb.test()
async def test_throughput(dut):
    """One lookup a cycle on random sets, and the T0 to T4 latency."""
    env = await setup(dut, 8)
    rng = random.Random(8)
    geometry = env.geometry
    sets = geometry.sets
    for set_index in range(sets):
        env.preload(set_index, full_set([set_index % 4] * 16, tags=[0x800 + way for way in range(WAYS)]),
                    [0] * 16, count_occupancy=False)
    await env.cycles(4)
    results = []
    for label, rrpv in (("hits with RRPV 0 (no tag write)", 0), ("hits with RRPV 2 (tag write each)", 2)):
        if rrpv:
            for set_index in range(sets):
                env.model.rrpv[set_index] = [rrpv] * 16
                bank, row = geometry.bank_row(set_index)
                env.rrpv_mem(bank)[row].value = sum(rrpv << (2 * way) for way in range(WAYS))
        count = 1500
        start_taken = env.taken_ig
        env.latencies = []
        first_cycle = env.cycle
        for _ in range(count):
            env.read(line_of(env, rng.randrange(sets), 0x800 + rng.randrange(WAYS)), rng.randrange(4))
        while env.taken_ig - start_taken < count:
            await FallingEdge(dut.clk)
            env.check_errors()
        cycles = env.cycle - first_cycle
        await env.drain()
        rate = count / cycles
        results.append((label, count, cycles, rate, min(env.latencies), max(env.latencies),
                        sum(env.latencies) / len(env.latencies)))
        assert min(env.latencies) == 5, "T0 to T4 latency %d" % min(env.latencies)
    for label, count, cycles, rate, low, high, mean in results:
        env.log.info("throughput %s: %d lookups in %d cycles, %.3f a cycle, handshake to T4 latency min %d "
                     "max %d mean %.2f", label, count, cycles, rate, low, high, mean)
    env.check_image(range(0, sets, 97))
    assert results[0][3] >= 0.95, "no-write hits ran at %.3f a cycle" % results[0][3]
    assert results[1][3] >= 0.90, "hits with tag writes ran at %.3f a cycle" % results[1][3]
    env.check_errors()


@cocotb.test()
async def test_ingress_share(dut):
    """The ingress keeps its minimum share of T0 against a stream of fills."""
    env = await setup(dut, 10)
    geometry = env.geometry
    read_base = geometry.sets // 2
    for index in range(64):
        env.preload(read_base + index, full_set([1] * 16, tags=[0x900 + way for way in range(WAYS)]), [0] * 16)
    await env.cycles(4)
    start = env.cycle
    fills = [env.fill(line_of(env, index, 0xA00 + index), 2) for index in range(64)]
    for index in range(160):
        env.read(line_of(env, read_base + index % 64, 0x900 + index % WAYS), 1)
    while any(fill.decision is None for fill in fills):
        await FallingEdge(dut.clk)
        env.check_errors()
    end = env.cycle
    await env.drain()
    window = [kind for cycle, kind in env.decision_log if start <= cycle <= end]
    ingress = window.count("request")
    share = ingress / len(window)
    env.log.info("ingress share: %d of %d decisions in %d cycles while fills were waiting (%.3f), fills %d",
                 ingress, len(window), end - start, share, window.count("fill"))
    assert share >= 0.24, "ingress got %.3f of the slots" % share
    env.check_image()
    env.check_errors()


@cocotb.test()
async def test_random_traffic(dut):
    """Mixed random traffic on a few sets, checked decision by decision."""
    seed = random.getrandbits(32)
    env = await setup(dut, seed)
    rng = random.Random(seed)
    env.log.info("random traffic seed %d", seed)
    partids = env.geometry.partids
    sets = [rng.randrange(env.geometry.sets) for _ in range(24)]
    env.guarantee = [rng.choice([0, 4, 20, 1 << 20]) for _ in range(partids)]
    env.ceiling = [rng.choice([30, 60, 1 << 30]) for _ in range(partids)]
    env.fill_error_rate = 0.03
    env.drain_period = 2
    env.rmw_bad = lambda request: rng.random() < 0.15
    env.alloc_ok = lambda partid: rng.random() < 0.9
    env.fq_ok = lambda: rng.random() < 0.9
    env.wbb_ok = lambda: rng.random() < 0.9
    env.fill_latency = (6, 40)
    masks = [tm.FULL_MASK, 0xFF, 0xFFFF0000, 0x0F, 0x1, 0xFF00FF00FF00FF00, 0x3C00]
    issued = 0
    iops = 0
    target = 2500
    stalled = 0
    while issued < target:
        if len(env.to_issue) < 6:
            set_index = rng.choice(sets)
            line = line_of(env, set_index, rng.randrange(40))
            partid = rng.randrange(4)
            if rng.random() < 0.55:
                request = env.read(line, partid, slot=rng.randrange(8))
            else:
                request = env.write(line, partid, slot=rng.randrange(8), mask=rng.choice(masks))
            if request is not None:
                issued += 1
                stalled = 0
        if rng.random() < 0.01 and not env.iop_queue and env.free_handles[0]:
            set_index = rng.choice(sets)
            entries = env.model.entries.get(set_index)
            if entries:
                way = rng.randrange(WAYS)
                env.ecc_inval(line_of(env, set_index, entries[way].tag), way)
                iops += 1
        await FallingEdge(dut.clk)
        env.check_errors()

        # a stuck pipe never frees the request queue, so bound the wait
        stalled += 1
        if stalled > 4000:
            raise CheckError("no request issued for %d cycles, %d of %d sent, %s" % (
                stalled, issued, target, env.summary()))
    await env.drain(limit=40000)
    env.check_image()
    env.check_write_order()
    owned = env.owned_lines()
    env.log.info("random traffic: %d requests, %d ECC_INVAL, %s", issued, iops, env.summary())
    env.log.info("occupancy from occ events %s, lines held in the model %s", env.occ[:4], owned[:4])
    assert env.occ == owned, "occupancy events do not match the lines held"
    env.check_errors()
