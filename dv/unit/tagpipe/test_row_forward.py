"""Replacement rows of two hits of one set close together."""

import cocotb

import tagpipe_model as tm
from tagpipe_env import TagpipeEnv
from tagpipe_model import WAYS, Entry

WAY_A = 2
WAY_B = 5
START_RRPV = [(3 * way + 1) % 4 or 3 for way in range(WAYS)]


def promoted_row(row, ways):
    """A hit sets its way to RRPV 0 and ages nothing."""
    expected = list(row)
    for way in ways:
        expected[way] = 0
    return expected


async def run_pair(env, set_index, gap, first_write):
    """X hits line A, and Y (line B) is offered gap cycles after X is taken."""
    geometry = env.geometry
    env.preload(set_index, [Entry(1, 0, 0, 1, 0x800 + way) for way in range(WAYS)], START_RRPV)
    await env.cycles(4)

    line_a = geometry.line_of(0x800 + WAY_A, set_index)
    line_b = geometry.line_of(0x800 + WAY_B, set_index)
    if first_write:
        first = env.write(line_a, 1, slot=3, mask=tm.FULL_MASK)
    else:
        first = env.read(line_a, 1, slot=3)
    second = env.read(line_b, 2, slot=4)
    second.wake = 1 << 30

    def offer(phase):
        if phase == "sample" and first.taken and second.wake == 1 << 30:
            second.wake = first.taken[0] + gap

    env.hooks.append(offer)
    await env.drain()
    env.hooks.remove(offer)

    codes = [first.responses[-1][1], second.responses[-1][1]]
    if codes[0] not in ("ACCEPT", "ACCEPT_LATE") or codes[1] != "ACCEPT":
        env.error("gap %d: responses %s, expected two hits accepted" % (gap, codes))
        env.check_errors()
    bank, row = geometry.bank_row(set_index)
    value = int(env.rrpv_mem(bank)[row].value)
    seen = [(value >> (2 * way)) & 3 for way in range(WAYS)]
    expected = promoted_row(START_RRPV, (WAY_A, WAY_B))
    if seen != expected:
        env.error("gap %d: RRPV row %s, expected %s" % (gap, seen, expected))
    return second.taken[0] - first.taken[0], second.final_cycle - first.final_cycle


async def run_gaps(dut, seed, first_write):
    env = TagpipeEnv(dut, seed)
    await env.start()
    await env.wait_init()
    env.guarantee = [0] * env.geometry.partids
    results = []
    for gap in range(1, 8):
        set_index = 4 * (60 + gap) + gap % 4
        results.append((gap,) + await run_pair(env, set_index, gap, first_write))
    env.log.info("offered gap, taken gap, T4 gap: %s", results)
    if not first_write:
        # Reads of two lines of a set wait for nothing of each other, so the
        # second decides as many cycles after the first as it was offered
        for gap, taken, decided in results:
            if (taken, decided) != (gap, gap):
                env.error("gap %d: taken %d and decided %d cycles after the first read, expected %d"
                          % (gap, taken, decided, gap))
    env.check_image()
    env.check_errors()
    assert env.events_seen.get("READ_HIT", 0) >= 7, "the reads did not hit: %s" % env.events_seen


@cocotb.test()
async def test_two_hits_one_set(dut):
    """Read hits of lines A and B of one set offered 1 to 7 cycles apart are decided that many
    cycles apart and keep both promotions (design review, S3)."""
    await run_gaps(dut, 31, first_write=False)


@cocotb.test()
async def test_write_then_read_hit_one_set(dut):
    """A whole-line write hit of A, then a read hit of B of the same set 1 to 7 cycles later."""
    await run_gaps(dut, 32, first_write=True)
