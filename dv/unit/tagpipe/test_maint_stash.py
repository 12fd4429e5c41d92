"""Maintenance operations, scope bypass and the stash at T4, against TagModel."""

import random

import cocotb
from cocotb.triggers import FallingEdge

import tagpipe_model as tm
from tagpipe_env import TagpipeEnv
from tagpipe_model import WAYS, Entry

IOP = tm.IOP
SCOPE_ALL, SCOPE_RANGE, SCOPE_PARTID, SCOPE_WAY = 0, 1, 2, 3


async def setup(dut, seed):
    env = TagpipeEnv(dut, seed)
    await env.start()
    await env.wait_init()
    return env


def line_of(env, set_index, tag):
    return env.geometry.line_of(tag, set_index)


def make_set(owners, dirty=(), stashed=(), tag_base=0x200):
    entries = []
    for way, owner in enumerate(owners):
        if owner is None:
            entries.append(Entry())
        else:
            entries.append(Entry(1, 1 if way in dirty else 0, 1 if way in stashed else 0, owner,
                                 tag_base + way))
    return entries


async def walk_set(env, op, set_index, partid=0, limit=64):
    """Play the engine for one set: send from way 0 until an answer has neither more nor retry."""
    way = 0
    answers = []
    for _ in range(limit):
        operation = env.maintenance_op(IOP[op], set_index, way, partid)
        while operation.answer is None:
            await FallingEdge(env.dut.clk)
            env.check_errors()
        acted, more, next_way, retry = operation.answer
        answers.append(operation.answer)
        if retry:
            return answers
        if not more:
            return answers
        way = next_way
    raise AssertionError("set %#x never finished" % set_index)


def count_stash(env, partid):
    """Marked lines of a PARTID in the model's tag state."""
    return sum(1 for entries in env.model.entries.values() for entry in entries
               if entry.valid and entry.stashed and entry.owner == partid)


@cocotb.test()
async def test_clean_and_invalidate(dut):
    """CLEAN, INVAL and CLEAN_INVAL walk a set way by way, with every scope."""
    env = await setup(dut, 21)
    owners = [1, 2, 1, 3, None, 2, 1, 3, 1, 2, None, 1, 3, 2, 1, 2]
    dirty = {0, 3, 5, 8, 11, 14}
    stashed = {2, 8, 13}
    sets = [33, 34, 35, 36, 37, 38]
    for set_index in sets:
        env.preload(set_index, make_set(owners, dirty, stashed), [way % 4 for way in range(WAYS)])
    for partid in (1, 2, 3):
        env.model.stash_occ[partid] = count_stash(env, partid)
        env.stash_count[partid] = env.stash_count_delayed[partid] = env.model.stash_occ[partid]
    await env.cycles(4)

    # clean everything in set 33: six dirty lines, six slots with action
    env.set_command(SCOPE_ALL, op=1)
    answers = await walk_set(env, "CLEAN", 33)
    assert sum(answer[0] for answer in answers) == len(dirty), answers
    assert all(not entry.dirty for entry in env.model.entries[33])
    # a second walk finds nothing to do
    answers = await walk_set(env, "CLEAN", 33)
    assert answers == [(0, 0, answers[0][2], 0)], answers

    # invalidate PARTID 2 in set 34, marked lines count STASH_UNREAD
    env.set_command(SCOPE_PARTID, partid=2, op=2)
    answers = await walk_set(env, "INVAL", 34)
    assert sum(answer[0] for answer in answers) == owners.count(2), answers
    assert not any(entry.valid and entry.owner == 2 for entry in env.model.entries[34])

    # clean and invalidate a range that covers ways 3 to 9 of set 35
    low, high = line_of(env, 35, 0x203), line_of(env, 35, 0x209)
    env.set_command(SCOPE_RANGE, lo=low, hi=high, op=3)
    answers = await walk_set(env, "CLEAN_INVAL", 35)
    valid_in_range = [way for way in range(3, 10) if owners[way] is not None]
    assert sum(answer[0] for answer in answers) == len(valid_in_range), answers
    # a range below its start covers nothing
    env.set_command(SCOPE_RANGE, lo=high, hi=low, op=3)
    answers = await walk_set(env, "CLEAN_INVAL", 36)
    assert sum(answer[0] for answer in answers) == 0, answers

    # way scope takes one way only
    env.set_command(SCOPE_WAY, way=8, op=3)
    answers = await walk_set(env, "CLEAN_INVAL", 37)
    assert [answer[0] for answer in answers] == [1], answers
    assert not env.model.entries[37][8].valid
    env.set_command(None)

    await env.drain()
    env.check_image(sets)
    env.log.info("maintenance answers %s, %s", env.mt_answers, env.summary())
    env.check_errors()


@cocotb.test()
async def test_refusals(dut):
    """No writeback-buffer entry, or the owner's downward slack used, gives a retry and changes nothing."""
    env = await setup(dut, 22)
    set_index = 40
    env.preload(set_index, make_set([1, 2, None, 1] + [None] * 12, dirty={0}), [0] * 16)
    await env.cycles(4)
    env.set_command(SCOPE_ALL, op=3)

    env.wbb_ok = lambda: False
    answers = await walk_set(env, "CLEAN_INVAL", set_index)
    assert answers[-1][3] == 1 and answers[-1][0] == 0, answers
    assert env.model.entries[set_index][0].valid

    env.wbb_ok = lambda: True
    env.evict_blocked[1] = 1
    await env.cycles(3)
    answers = await walk_set(env, "CLEAN_INVAL", set_index)
    assert answers[-1][3] == 1, answers
    env.evict_blocked[1] = 0
    await env.cycles(3)
    answers = await walk_set(env, "CLEAN_INVAL", set_index)
    assert sum(answer[0] for answer in answers) == 3 and answers[-1][3] == 0, answers
    env.set_command(None)

    await env.drain()
    env.check_image([set_index])
    env.log.info("maintenance answers %s", env.mt_answers)
    env.check_errors()


@cocotb.test()
async def test_reclaim(dut):
    """RECLAIM takes the requested PARTID's line with the highest RRPV, the lowest way among equals."""
    env = await setup(dut, 23)
    set_index = 44
    owners = [4, 5, 4, 4, 5, 4] + [None] * 10
    rrpv = [1, 3, 2, 2, 3, 0] + [0] * 10
    env.preload(set_index, make_set(owners, dirty={3}, stashed={2}), rrpv)
    env.model.stash_occ[4] = 1
    env.stash_count[4] = env.stash_count_delayed[4] = 1
    await env.cycles(4)
    order = []
    for _ in range(5):
        operation = env.maintenance_op(IOP["RECLAIM"], set_index, way=7, partid=4)
        while operation.answer is None:
            await FallingEdge(dut.clk)
            env.check_errors()
        order.append(operation.answer[0])
    # ways 2 and 3 (RRPV 2), then 0, then 5, then nothing of PARTID 4 is left
    assert order == [1, 1, 1, 1, 0], order
    assert [entry.valid for entry in env.model.entries[set_index][:6]] == [False, True, False, False, True, False]

    env.preload(45, make_set([4, 4] + [None] * 14), [3, 1] + [0] * 14)
    env.evict_blocked[4] = 1
    await env.cycles(3)
    operation = env.maintenance_op(IOP["RECLAIM"], 45, partid=4)
    await env.drain()
    assert operation.answer[3] == 1, operation.answer
    env.evict_blocked[4] = 0
    await env.drain()
    env.check_image([set_index, 45])
    env.check_errors()


@cocotb.test()
async def test_scrub(dut):
    """SCRUB sends a data scrub for each valid way, tag errors are logged from the corrected entry."""
    env = await setup(dut, 24)
    set_index = 50
    env.preload(set_index, make_set([1, None, 2, 3, None, 1] + [None] * 10, dirty={2}), [0] * 16)
    await env.cycles(4)
    env.flip(set_index, 3, [7])
    answers = await walk_set(env, "SCRUB", set_index)
    assert [answer[0] for answer in answers] == [1, 1, 1, 1], answers

    # an uncorrectable entry reads as invalid and logs the set with PARTID 0
    env.flip(set_index, 5, [1, 9])
    answers = await walk_set(env, "SCRUB", set_index)
    assert [answer[0] for answer in answers] == [1, 1, 1], answers

    # the data unit's scrub invalidation: clean line goes, dirty line stays
    env.scrub_inval(line_of(env, set_index, 0x200), 0)
    env.scrub_inval(line_of(env, set_index, 0x202), 2)
    env.scrub_inval(line_of(env, set_index, 0x2ff), 3)
    await env.drain()
    env.settle_scrubs()
    assert not env.model.entries[set_index][0].valid and env.model.entries[set_index][2].valid
    env.check_image([set_index])
    env.log.info("%s", env.summary())
    env.check_errors()


@cocotb.test()
async def test_walk_bank_full(dut):
    """SCRUB and CLEAN walks while their data bank sits at the almost-full level."""
    env = await setup(dut, 26)
    owners = [1 + way % 3 for way in range(WAYS)]
    dirty = set(range(0, WAYS, 2))
    sets = [0x54, 0x58]
    bank = sets[0] & 3
    for set_index in sets:
        env.preload(set_index, make_set(owners, dirty), [0] * WAYS)
    await env.cycles(4)

    # The bank starts at its afull level and drains slowly, so most
    # operations of the walk arrive at T0 while the flag is up
    env.drain_period = 12
    env.bank_queue[bank] = tm.DEFS["DATA_Q_DEPTH"] - 4
    flagged = {"cycles": 0}

    def watch(phase):
        if phase == "sample" and env.afull_now[bank] and env.mt_pending:
            flagged["cycles"] += 1

    env.hooks.append(watch)

    answers = await walk_set(env, "SCRUB", sets[0])
    assert sum(answer[0] for answer in answers) == WAYS, answers
    env.set_command(SCOPE_ALL, op=1)
    answers = await walk_set(env, "CLEAN", sets[1])
    assert sum(answer[0] for answer in answers) == len(dirty), answers
    env.set_command(None)

    await env.drain()
    env.check_image(sets)
    env.log.info("cycles with the flag up and an operation in flight %d, %s", flagged["cycles"], env.summary())
    assert flagged["cycles"] > 100, flagged
    env.check_errors()


@cocotb.test()
async def test_fill_bypass_in_scope(dut):
    """While a command is busy, fills of lines in scope bypass and others install."""
    env = await setup(dut, 25)
    await env.cycles(4)
    base = 0x60
    env.set_command(SCOPE_RANGE, lo=line_of(env, base, 0x10), hi=line_of(env, base + 3, 0x10), op=1)
    inside = [line_of(env, base + offset, 0x10) for offset in range(4)]
    outside = [line_of(env, base + offset, 0x11) for offset in range(4)]
    for line in inside + outside:
        env.fill(line, partid=2, dirty=1, full=1)
    await env.drain()
    assert all(env.model.lookup(line) is None for line in inside)
    assert all(env.model.lookup(line) is not None for line in outside)

    env.set_command(SCOPE_PARTID, partid=3, op=2)
    env.fill(line_of(env, 0x70, 0x20), partid=3)
    env.fill(line_of(env, 0x71, 0x20), partid=4)
    await env.drain()
    assert env.model.lookup(line_of(env, 0x70, 0x20)) is None
    assert env.model.lookup(line_of(env, 0x71, 0x20)) is not None

    # way scope: the fill bypasses only when its victim is the command's way
    for set_index, old_way in ((0x72, 6), (0x73, 9)):
        rrpv = [0] * 16
        rrpv[old_way] = 3
        env.preload(set_index, make_set([5] * 16), rrpv)
    env.set_command(SCOPE_WAY, way=6, op=3)
    await env.cycles(4)
    env.fill(line_of(env, 0x72, 0x30), partid=5)
    env.fill(line_of(env, 0x73, 0x30), partid=5)
    await env.drain()
    assert env.model.lookup(line_of(env, 0x72, 0x30)) is None
    assert env.model.lookup(line_of(env, 0x73, 0x30)) is not None
    env.set_command(None)
    env.check_image()
    env.log.info("%s", env.summary())
    env.check_errors()


@cocotb.test()
async def test_stash_quota(dut):
    """Stash writes allocate within the quota, back to back, and fall back beyond it."""
    env = await setup(dut, 26)
    await env.cycles(4)
    partid = 3
    env.set_stash_quota(partid, 2)

    # four whole-line stash writes to four sets in consecutive cycles
    lines = [line_of(env, 0x80 + index, 0x40) for index in range(4)]
    writes = [env.write(line, partid, slot=index, stash=1) for index, line in enumerate(lines)]
    # a partial stash write always falls back
    partial = env.write(line_of(env, 0x90, 0x41), partid, slot=9, mask=0xFF, stash=1)
    await env.drain()
    assert env.stash_events["inc"] == 2, env.stash_events
    assert env.events_seen.get("STASH_FALLBACK") == 3, env.events_seen
    assert count_stash(env, partid) == 2
    assert all(write.done for write in writes) and partial.done

    # a read hit on a marked line clears the mark and makes room again
    marked = [line for line in lines if env.model.lookup(line) is not None
              and env.model.entries[env.geometry.set_of(line)][env.model.lookup(line)].stashed]
    assert len(marked) == 2, marked
    env.read(marked[0], partid=1)
    await env.drain()
    assert env.events_seen.get("STASH_HIT") == 1
    again = env.write(line_of(env, 0x88, 0x40), partid, slot=12, stash=1)
    await env.drain()
    assert again.done and count_stash(env, partid) == 2

    # a fill that evicts a marked line counts STASH_UNREAD for its owner
    set_index = env.geometry.set_of(marked[1])
    way = env.model.lookup(marked[1])
    owners = [7] * 16
    entries = make_set(owners)
    entries[way] = env.model.entries[set_index][way].copy()
    rrpv = [0] * 16
    rrpv[way] = 3
    env.preload(set_index, entries, rrpv)
    await env.cycles(4)
    env.fill(line_of(env, set_index, 0x55), partid=partid)
    await env.drain()
    assert env.events_seen.get("STASH_UNREAD") == 1, env.events_seen

    # a stash fill pass that bypasses gives its count back
    env.set_command(SCOPE_ALL, op=1)
    env.stash_count[partid] += 1
    env.stash_count_delayed[partid] += 1
    env.model.stash_occ[partid] += 1
    env.fill(line_of(env, 0xA0, 0x60), partid=partid, dirty=1, full=1, stash=1)
    await env.drain()
    env.set_command(None)
    assert env.model.stash_occ[partid] == count_stash(env, partid)
    env.check_image()
    env.log.info("stash events %s, %s", env.stash_events, env.summary())
    env.check_errors()


@cocotb.test()
async def test_stash_random(dut):
    """Random stash and plain traffic on a few sets, with quotas that bind."""
    env = await setup(dut, 27)
    rng = random.Random(27)
    await env.cycles(4)
    for partid in range(4):
        env.set_stash_quota(partid, rng.choice([0, 1, 2, 3, 6]))
    sets = [0x100 + index for index in range(8)]
    for _ in range(1500):
        line = line_of(env, rng.choice(sets), rng.randrange(24))
        partid = rng.randrange(4)
        if rng.random() < 0.45:
            mask = tm.FULL_MASK if rng.random() < 0.8 else 0xFFFF
            env.write(line, partid, mask=mask, stash=1 if rng.random() < 0.7 else 0)
        else:
            env.read(line, partid)
        if rng.random() < 0.3:
            await FallingEdge(dut.clk)
            env.check_errors()
    await env.drain(limit=100000)
    for partid in range(4):
        assert env.model.stash_occ[partid] == count_stash(env, partid), partid
        assert env.stash_count[partid] == env.model.stash_occ[partid]
    env.check_image()
    env.log.info("stash events %s, %s", env.stash_events, env.summary())
    for name in ("STASH_HIT", "STASH_UNREAD", "STASH_FALLBACK"):
        assert env.events_seen.get(name, 0) > 0, "random traffic never produced %s" % name
    env.check_errors()
