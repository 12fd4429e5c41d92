"""Same-set hazards against queued tag writes under bank pressure."""

import random

import cocotb
from cocotb.triggers import FallingEdge

import tagpipe_model as tm
from tagpipe_env import TagpipeEnv
from tagpipe_model import WAYS, Entry


@cocotb.test()
async def test_same_set_write_fill_read(dut):
    """Write hit, fill and read of one set back to back while the bank's write queue is busy."""
    env = TagpipeEnv(dut, 21)
    await env.start()
    await env.wait_init()
    rng = random.Random(21)
    geometry = env.geometry
    partids = geometry.partids
    env.guarantee = [0] * partids
    p = 1

    # bank 0 sets: one victim set per alignment, the rest carry background hits
    victim_sets = [4 * (16 + index) for index in range(48)]
    background_sets = [4 * (100 + index) for index in range(64)]
    for set_index in victim_sets:
        entries = [Entry(1, 0, 0, p if way == 0 else 2, 0x300 + way) for way in range(WAYS)]
        env.preload(set_index, entries, [3] * WAYS)
    for set_index in background_sets:
        env.preload(set_index, [Entry(1, 0, 0, 3, 0x500 + way) for way in range(WAYS)], [3] * WAYS)
    await env.cycles(4)

    alignments = []
    index = 0
    for fill_offset in range(-2, 6):
        for read_gap in range(0, 3):
            set_index = victim_sets[index]
            index += 1
            line_a = geometry.line_of(0x300, set_index)
            start = env.cycle + 2
            for _ in range(3):
                background = rng.choice(background_sets)
                request = env.read(geometry.line_of(0x500 + rng.randrange(WAYS), background), 3)
                request.wake = start
            write = env.write(line_a, p, mask=tm.FULL_MASK)
            write.wake = start
            for _ in range(read_gap):
                background = rng.choice(background_sets)
                request = env.write(geometry.line_of(0x500 + rng.randrange(WAYS), background), 3,
                                    mask=tm.FULL_MASK)
                request.wake = start
            read = env.read(line_a, p)
            read.wake = start
            for _ in range(3):
                background = rng.choice(background_sets)
                request = env.read(geometry.line_of(0x500 + rng.randrange(WAYS), background), 3)
                request.wake = start
            fill = env.fill(geometry.line_of(0x3F0, set_index), p, delay=0)
            fill.wake = start + 3 + fill_offset
            await env.drain()
            alignments.append((fill_offset, read_gap, write.final_cycle, fill.decision_cycle, read.final_cycle,
                               fill.decision.mop.get("way"), fill.decision.mop["victim_dirty"]))

    # two fills into the last invalid way of a set, back to back
    twin_set = 4 * 200
    env.preload(twin_set, [Entry(1, 0, 0, 2, 0x600 + way) for way in range(WAYS - 1)] + [Entry()], [3] * WAYS)
    env.guarantee = [1 << 20] * partids
    await env.cycles(4)
    first = env.fill(geometry.line_of(0x6F0, twin_set), 2)
    second = env.fill(geometry.line_of(0x6F1, twin_set), 2)
    await env.drain()

    env.check_image()
    owned = env.owned_lines()
    for fill_offset, read_gap, write_cycle, fill_cycle, read_cycle, way, victim_dirty in alignments:
        order = "".join(name for _, name in sorted([(write_cycle, "W"), (fill_cycle, "F"), (read_cycle, "R")]))
        env.log.info("fill offset %+d, read gap %d: T4 order %s (write %d, fill %d, read %d), fill took way %s, "
                     "victim dirty %d", fill_offset, read_gap, order, write_cycle, fill_cycle, read_cycle, way,
                     victim_dirty)
    env.log.info("twin fills: first %s way %s, second %s way %s", first.decision.note,
                 first.decision.mop.get("way"), second.decision.note, second.decision.mop.get("way"))
    env.log.info("R1: %s", env.summary())
    assert first.decision.mop.get("way") != second.decision.mop.get("way")
    write_first = sum(1 for item in alignments if item[2] < item[3])
    assert write_first >= 3, "only %d alignments put the write hit ahead of the fill" % write_first
    assert env.occ == owned, "occupancy %s, lines held %s" % (env.occ[:4], owned[:4])
    env.check_errors()


@cocotb.test()
async def test_set_held_by_hits(dut):
    """Hits to two lines of one set, one every three cycles for 2,000 cycles, with a fill and a
    write of the set waiting. Neither may wait without bound (design review, S1)."""
    env = TagpipeEnv(dut, 23)
    await env.start()
    await env.wait_init()
    geometry = env.geometry
    env.guarantee = [0] * geometry.partids
    set_index = 4 * 150 + 2
    env.preload(set_index, [Entry(1, 0, 0, 1, 0x700 + way) for way in range(WAYS)], [3] * WAYS)
    await env.cycles(4)

    lines = [geometry.line_of(0x700, set_index), geometry.line_of(0x701, set_index)]
    start = env.cycle + 2
    waiting_since = start + 300
    # The write goes into the model ingress first so that its backlog of hits cannot hold it back
    write = env.write(geometry.line_of(0x702, set_index), 1, slot=20, mask=tm.FULL_MASK)
    write.wake = waiting_since
    hits = []
    for index in range(667):
        request = env.read(lines[index % 2], 1, slot=index % 8)
        request.wake = start + 3 * index
        hits.append(request)
    await env.cycles(300)
    fill = env.fill(geometry.line_of(0x7F0, set_index), 1)
    await env.drain(limit=40000)

    fill_wait = fill.decision_cycle - waiting_since
    write_wait = write.final_cycle - waiting_since
    last_hit = max(request.final_cycle for request in hits)
    env.log.info("S1: fill decided after %d cycles, write after %d, last hit at T4 in cycle %d (hits from %d)",
                 fill_wait, write_wait, last_hit, start)
    assert fill_wait <= 100, "fill of the set waited %d cycles" % fill_wait
    assert write_wait <= 100, "write of the set waited %d cycles" % write_wait
    env.check_image()
    env.check_errors()


@cocotb.test()
async def test_fill_among_hits(dut):
    """One fill while the ingress sends hits to other sets at up to one a cycle. With the fill
    queue below 6 the ingress goes first, and the fill head goes after four lost cycles (design
    review, S2, at unit level)."""
    env = TagpipeEnv(dut, 25)
    await env.start()
    await env.wait_init()
    geometry = env.geometry
    env.guarantee = [0] * geometry.partids
    hit_sets = [4 * (20 + index) + (index % 4) for index in range(64)]
    for set_index in hit_sets:
        env.preload(set_index, [Entry(1, 0, 0, 1, 0x400 + way) for way in range(WAYS)], [3] * WAYS)
    await env.cycles(4)

    start = env.cycle + 2
    for index in range(2000):
        request = env.read(geometry.line_of(0x400 + index % WAYS, hit_sets[index % 64]), 1 + index % 2,
                           slot=index % 16)
        request.wake = start
    await env.cycles(200)
    waiting_since = env.cycle
    fill = env.fill(geometry.line_of(0x4F0, 4 * 200 + 1), 3)
    await env.drain(limit=40000)

    window = [kind for cycle, kind in env.decision_log if waiting_since <= cycle <= waiting_since + 100]
    fill_wait = fill.decision_cycle - waiting_since
    env.log.info("S2: fill decided after %d cycles, %d ingress decisions in the 100 cycles after it arrived",
                 fill_wait, window.count("request"))
    assert window.count("request") >= 80, "the ingress was not loading T0 while the fill waited"
    assert fill_wait <= 20, "fill waited %d cycles behind the ingress" % fill_wait
    env.check_image()
    env.check_errors()
