"""Token-bucket regulators of bll_egress against the bucket model."""

import random
from bisect import bisect_left

import cocotb
from cocotb.triggers import FallingEdge

from egress_env import RESET_BW, setup
from regulator_model import ONE, RegulatorModel, bw_word

FULL_MASK = (1 << 64) - 1


class Regulated:
    """Checks every take against the model and keeps take and work history."""

    def __init__(self, bench):
        self.bench = bench
        self.model = RegulatorModel(bench.partids)
        self.read_takes = [[] for _ in range(bench.partids)]
        self.write_takes = [[] for _ in range(bench.partids)]
        self.read_idle = [[] for _ in range(bench.partids)]
        self.write_idle = [[] for _ in range(bench.partids)]
        self.write_stalls = 0
        bench.cycle_hooks.append(self.cycle)

    def cycle(self, cycle, inputs, ar_free, aw_free, read_take, write_take):
        model = self.model
        expected = model.expected_read(inputs) if ar_free else None
        assert read_take == expected, "cycle %d: read take %s, model %s (pending 0x%x, tokens 0x%x)" % (
            cycle, read_take, expected, inputs["mr_pending"], model.reads.tokens(inputs["fill_bw"]))

        # A write take may wait for room in the egress, but never goes to another PARTID
        expected = model.expected_write(inputs)
        if write_take is not None:
            assert write_take == expected, "cycle %d: write take %s, model %s" % (cycle, write_take, expected)
        elif expected is not None and aw_free:
            self.write_stalls += 1

        model.end_cycle(inputs, read_take, write_take)
        for partid in range(self.bench.partids):
            if not inputs["mr_pending"] >> partid & 1:
                self.read_idle[partid].append(cycle)
            if not inputs["mw_pending"] >> partid & 1:
                self.write_idle[partid].append(cycle)
        if read_take is not None:
            self.read_takes[read_take].append(cycle)
        if write_take is not None:
            self.write_takes[write_take].append(cycle)

    def check_windows(self, takes, idle, partid, word, begin, end, sizes, share):
        """The bandwidth bounds of the specification over windows in [begin, end).

        share is the number of PARTIDs with work times the cycles per line,
        and the lower bound needs share x rate to be at most 1.
        """
        rate = (word & 0xFFFF) / ONE
        burst = word >> 16 & 0xFF
        assert share * rate <= 1 and burst >= 2, "setting outside the condition of the lower bound"
        history = takes[partid]
        assert not [c for c in idle[partid] if begin <= c < end], "PARTID %d ran out of work" % partid
        worst_low = worst_high = None
        for size in sizes:
            for start in range(begin, end - size + 1, max(1, size // 7)):
                count = bisect_left(history, start + size) - bisect_left(history, start)
                low = count - rate * size
                high = count - (rate * size + burst)
                worst_low = low if worst_low is None else min(worst_low, low)
                worst_high = high if worst_high is None else max(worst_high, high)
                assert count >= rate * size - 2, (
                    "PARTID %d: %d lines in %d cycles from %d, rate %.4f" % (partid, count, size, start, rate))
                assert count <= rate * size + burst + 1, (
                    "PARTID %d: %d lines in %d cycles from %d, rate %.4f burst %d" % (
                        partid, count, size, start, rate, burst))
        total = bisect_left(history, end) - bisect_left(history, begin)
        self.bench.dut._log.info(
            "PARTID %d rate %.4f burst %d: %d lines in %d cycles (%.4f a cycle), window slack %.2f / %+.2f",
            partid, rate, burst, total, end - begin, total / (end - begin), worst_low, worst_high)


def keep_reads(partids, depth=2):
    def producer(bench):
        for partid in partids:
            while len(bench.reads[partid]) < depth and bench.add_read(partid):
                pass
    return producer


def keep_writes(partids, depth=2):
    def producer(bench):
        for partid in partids:
            while len(bench.writes[partid]) < depth and bench.add_write(partid, FULL_MASK):
                pass
    return producer


def random_reads(partids, chance):
    def producer(bench):
        for partid in partids:
            if random.random() < chance:
                bench.add_read(partid)
    return producer


async def cycles(dut, count):
    for _ in range(count):
        await FallingEdge(dut.clk)


async def regulated_bench(dut):
    bench = await setup(dut)
    bench.r_rate = 1.0
    bench.b_rate = 1.0
    return bench, Regulated(bench)


def rate_word(lines_per_cycle, burst):
    return bw_word(round(lines_per_cycle * ONE), burst)


@cocotb.test()
async def test_read_rates(dut):
    """Three saturating readers with different rates and bursts beside an idle unlimited PARTID."""
    bench, regulated = await regulated_bench(dut)
    settings = {1: rate_word(0.03, 4), 2: rate_word(0.06, 2), 3: rate_word(0.1, 8)}
    for partid, word in settings.items():
        bench.fill_bw[partid] = word
    await cycles(dut, 4)
    bench.producers.append(keep_reads(list(settings)))
    await cycles(dut, 40)
    begin = bench.cycle
    await cycles(dut, 6000)
    end = bench.cycle
    for partid, word in settings.items():
        regulated.check_windows(regulated.read_takes, regulated.read_idle, partid, word, begin, end,
                                (50, 200, 1000, 4000, end - begin), 1)
    bench.producers.clear()
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_write_rates(dut):
    """Three saturating writers with different rates, each line taking BEATS cycles of W."""
    bench, regulated = await regulated_bench(dut)
    settings = {0: rate_word(0.02, 3), 2: rate_word(0.04, 2), 3: rate_word(0.07, 6)}
    for partid, word in settings.items():
        bench.wb_bw[partid] = word
    await cycles(dut, 4)
    bench.producers.append(keep_writes(list(settings)))
    await cycles(dut, 60)
    begin = bench.cycle
    await cycles(dut, 6000)
    end = bench.cycle
    for partid, word in settings.items():
        regulated.check_windows(regulated.write_takes, regulated.write_idle, partid, word, begin, end,
                                (50, 200, 1000, 4000, end - begin), bench.beats * len(settings))
    assert not bench.unregulated_events, "writes went without tokens"
    dut._log.info("cycles with a write ready and AW free but no take: %d", regulated.write_stalls)
    bench.producers.clear()
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_burst(dut):
    """A full bucket lets BURST reads go in consecutive cycles, and the rate follows."""
    bench, regulated = await regulated_bench(dut)
    partid = bench.partids - 1
    bench.fill_bw[partid] = bw_word(0x0400, 10)
    await cycles(dut, 300)
    for _ in range(20):
        assert bench.add_read(partid)
    await cycles(dut, 500)
    takes = regulated.read_takes[partid]
    assert len(takes) >= 14, "only %d reads in 500 cycles" % len(takes)
    assert takes[9] - takes[0] == 9, "burst of 10 not back to back: %s" % takes[:10]
    # Ten tokens spent leave 10/64 of a token, and the rest takes 54 more cycles
    assert takes[10] - takes[9] >= 54, "11th read only %d cycles after the burst" % (takes[10] - takes[9])
    gaps = [b - a for a, b in zip(takes[10:], takes[11:])]
    assert all(gap in (64, 65) or gap == 63 for gap in gaps), "gaps after the burst %s" % gaps
    dut._log.info("burst takes %s, then gaps %s", [t - takes[0] for t in takes[:11]], gaps)
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_unlimited_mix(dut):
    """Unlimited PARTIDs with random demand share the port with regulated saturating ones."""
    bench, regulated = await regulated_bench(dut)
    settings = {1: rate_word(0.05, 3), 3: rate_word(0.08, 2)}
    free = [0, 2]
    for partid, word in settings.items():
        bench.fill_bw[partid] = word
        bench.wb_bw[partid] = rate_word(0.03, 2)
    await cycles(dut, 4)
    bench.producers.append(keep_reads(list(settings)))
    bench.producers.append(random_reads(free, 0.04))

    def random_writes(bench):
        for partid in free + list(settings):
            if random.random() < 0.02:
                bench.add_write(partid, FULL_MASK if random.random() < 0.5 else random.getrandbits(64))
    bench.producers.append(random_writes)
    await cycles(dut, 40)
    begin = bench.cycle
    await cycles(dut, 5000)
    end = bench.cycle
    for partid, word in settings.items():
        regulated.check_windows(regulated.read_takes, regulated.read_idle, partid, word, begin, end,
                                (100, 1000, end - begin), len(settings) + len(free))
    for partid in free:
        assert len(regulated.read_takes[partid]) > 100, "unlimited PARTID %d starved" % partid
    bench.producers.clear()
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_apply_clamp(dut):
    """Rates, bursts and UNLIMITED change while traffic runs, and levels clip at once."""
    bench, regulated = await regulated_bench(dut)
    model = regulated.model
    bench.fill_bw[1] = rate_word(0.05, 16)
    bench.fill_bw[2] = rate_word(0.02, 12)
    bench.fill_bw[3] = rate_word(0.04, 9)
    bench.wb_bw[1] = rate_word(0.03, 12)
    bench.wb_bw[2] = rate_word(0.02, 8)
    await cycles(dut, 4)
    bench.producers.append(keep_reads([1]))
    bench.producers.append(keep_writes([1]))
    await cycles(dut, 700)

    # PARTID 2 sits idle with full buckets, 3 is regulated and 4 unlimited
    assert model.reads.buckets[2].level == 12 * ONE and model.writes.buckets[2].level == 8 * ONE
    bench.fill_bw[1] = rate_word(0.1, 4)
    bench.fill_bw[2] = rate_word(0.02, 2)
    bench.fill_bw[3] = RESET_BW
    bench.fill_bw[4] = rate_word(0.01, 3)
    bench.wb_bw[1] = rate_word(0.06, 2)
    bench.wb_bw[2] = rate_word(0.02, 1)
    apply_cycle = bench.cycle + 1
    await cycles(dut, 2)
    assert model.reads.buckets[2].level <= 2 * ONE and model.writes.buckets[2].level <= ONE
    assert model.reads.buckets[4].level <= 3 * ONE

    # New work after the apply sees the clipped buckets
    bench.producers.append(keep_reads([2, 4]))
    bench.producers.append(random_reads([3], 0.05))
    bench.producers.append(keep_writes([2]))
    await cycles(dut, 1500)
    early = [c for c in regulated.read_takes[2] if c < apply_cycle + 30]
    assert len(early) <= 2, "PARTID 2 issued %d reads right after its burst fell to 2" % len(early)
    early = [c for c in regulated.write_takes[2] if c < apply_cycle + 40]
    assert len(early) <= 1, "PARTID 2 issued %d writes right after its burst fell to 1" % len(early)
    # Three tokens, then about 92 cycles to the next at 0.01 a cycle
    early = [c for c in regulated.read_takes[4] if c > apply_cycle]
    assert len(early) > 3 and early[2] - early[0] <= 8 and early[3] - early[2] >= 80, (
        "PARTID 4 did not start with 3 tokens: %s" % early[:5])
    late = [c for c in regulated.read_takes[3] if c > apply_cycle]
    assert len(late) > 40, "PARTID 3 not served as unlimited after the apply"
    begin = apply_cycle + 200
    for partid in (1, 2):
        regulated.check_windows(regulated.read_takes, regulated.read_idle, partid, bench.fill_bw[partid],
                                begin, bench.cycle - 5, (100, 500), 4)
    bench.producers.clear()
    bench.fill_bw = [RESET_BW] * bench.partids
    bench.wb_bw = [RESET_BW] * bench.partids
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_full_buffer_zero_rate(dut):
    """A writer with no write rate fills the writeback buffer and keeps moving without tokens."""
    bench, regulated = await regulated_bench(dut)
    bench.urgent_when_full = True
    bench.b_rate = 0.3
    slow = 1
    bench.wb_bw[slow] = bw_word(0, 2)
    bench.wb_bw[2] = rate_word(0.05, 4)
    await cycles(dut, 4)

    # Two tokens from the clipped bucket, then nothing while the buffer has room
    for _ in range(5):
        assert bench.add_write(slow, FULL_MASK)
    await cycles(dut, 300)
    assert len(regulated.write_takes[slow]) == 2, "zero-rate writer issued %d of 5 writes" % (
        len(regulated.write_takes[slow]))
    bench.producers.append(keep_writes([slow], depth=64))

    def other_writes(bench):
        if random.random() < 0.05:
            bench.add_write(2, FULL_MASK)
    bench.producers.append(other_writes)
    await cycles(dut, 4000)

    takes = regulated.write_takes[slow]
    gaps = [b - a for a, b in zip(takes, takes[1:])]
    dut._log.info("PARTID %d: %d writes, %d without tokens, longest gap %d cycles", slow, len(takes),
                  regulated.model.unregulated[slow], max(gaps))
    assert len(takes) > 200, "the zero-rate writer made no progress"
    assert max(gaps[5:]) < 300, "the zero-rate writer stopped for %d cycles" % max(gaps[5:])
    assert regulated.model.token_writes[slow] == 2, "zero-rate writer spent %d tokens" % (
        regulated.model.token_writes[slow])
    assert regulated.model.unregulated[slow] == len(takes) - 2

    # Unlimited again, so the writes left over can drain
    bench.producers.clear()
    bench.wb_bw[slow] = RESET_BW
    await bench.drain()
    bench.check()
    assert sum(1 for p in bench.unregulated_events if p == slow) == regulated.model.unregulated[slow]


@cocotb.test()
async def test_apply_during_burst(dut):
    """A lower BURST applied while the PARTID spends a full bucket cuts the burst short."""
    bench, regulated = await regulated_bench(dut)
    partid = 2
    for spent in (1, 3, 6):
        bench.fill_bw[partid] = rate_word(0.05, 20)
        await cycles(dut, 400)
        assert regulated.model.reads.buckets[partid].level == 20 * ONE
        for _ in range(30):
            assert bench.add_read(partid)
        await cycles(dut, spent)
        bench.fill_bw[partid] = rate_word(0.05, 3)
        start = bench.cycle + 1
        await cycles(dut, 40)
        takes = [c for c in regulated.read_takes[partid] if c >= start]
        dut._log.info("after %d reads of the burst: takes %s", spent, [c - start for c in takes])

        # The apply cycle itself may spend one token, then the clipped level
        # holds three at most and gains 0.05 a cycle
        assert takes[0] == start, "burst did not run through the apply"
        assert len(takes) <= 1 + 3 + 2, "%d reads in 40 cycles after the burst fell to 3" % len(takes)
        bench.fill_bw[partid] = RESET_BW
        await bench.drain()
    bench.check()


def write_level(dut, partid):
    return int(dut.g_bucket[partid].u_write_bucket.level_reg.value)


def set_urgent(bench, partid, urgent):
    record = bench.writes[partid][0]
    bench.writes[partid][0] = record[:4] + (urgent,) + record[5:]


@cocotb.test()
async def test_class_at_grant(dut):
    """A write keeps the class of its grant cycle when its record changes class a cycle later.

    PARTID 3's only record is regulated when 3 is granted and urgent in the
    next cycle, as when a miss links to it in the grant cycle. PARTID 5's only
    record is urgent when 5 is granted and regulated in the next cycle, as
    when the writeback buffer stops being full in the grant cycle. By the
    rule of the grant cycle, 3 spends a token and counts no UNREGULATED, and
    5 counts one and spends none. Both write buckets follow the model in
    every cycle.
    """
    bench, regulated = await regulated_bench(dut)
    model = regulated.model
    linked, released = 3, 5
    for partid in (linked, released):
        bench.wb_bw[partid] = bw_word(0x0100, 4)
    levels_off = []

    def compare(cycle, *_):
        for partid in (linked, released):
            level = write_level(dut, partid)
            expected = model.writes.buckets[partid].level
            if level != expected:
                levels_off.append((cycle, partid, level, expected))
    bench.cycle_hooks.append(compare)
    await cycles(dut, 20)

    first = bench.cycle + 3
    second = first + 20

    def producer(bench):
        if bench.cycle == first:
            assert bench.add_write(linked, FULL_MASK)
        elif bench.cycle == first + 1:
            set_urgent(bench, linked, True)
        elif bench.cycle == second:
            assert bench.add_write(released, FULL_MASK, urgent=True)
        elif bench.cycle == second + 1:
            set_urgent(bench, released, False)
    bench.producers.append(producer)
    await cycles(dut, 60)

    assert regulated.write_takes[linked] == [first], "PARTID %d granted at %s, case needs %d" % (
        linked, regulated.write_takes[linked], first)
    assert regulated.write_takes[released] == [second], "PARTID %d granted at %s, case needs %d" % (
        released, regulated.write_takes[released], second)
    assert model.token_writes[linked] == 1 and model.unregulated[linked] == 0
    assert model.token_writes[released] == 0 and model.unregulated[released] == 1
    assert bench.unregulated_events == [released], "UNREGULATED events %s" % bench.unregulated_events
    assert not levels_off, "write bucket levels off the model: %s" % levels_off[:4]
    assert model.writes.buckets[linked].level < model.writes.buckets[released].level, (
        "the token spent by PARTID %d does not show" % linked)
    dut._log.info("levels after the writes: PARTID %d 0x%x, PARTID %d 0x%x", linked, write_level(dut, linked),
                  released, write_level(dut, released))
    bench.producers.clear()
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_urgent_only_order(dut):
    """Two exempt writes of PARTID 3 reach AW before a write of PARTID 9 that holds tokens.

    While PARTID 3 is held out after its grant and is the only one urgent,
    nothing is granted, so AW carries R1, R2 and then PARTID 9's write.
    """
    bench, regulated = await regulated_bench(dut)
    model = regulated.model
    exempt, regulated_partid = 3, 9
    bench.wb_bw[regulated_partid] = bw_word(0x0400, 4)
    await cycles(dut, 20)
    assert model.writes.tokens(bench.wb_bw) >> regulated_partid & 1
    start = bench.cycle + 3
    order = []

    def producer(bench):
        if bench.cycle == start:
            for partid, urgent in ((exempt, True), (exempt, True), (regulated_partid, False)):
                assert bench.add_write(partid, FULL_MASK, urgent=urgent)
                order.append(bench.writes[partid][-1][0])
    bench.producers.append(producer)
    await cycles(dut, 40)

    grants = sorted((cycle, partid) for partid in (exempt, regulated_partid)
                    for cycle in regulated.write_takes[partid])
    assert grants == [(start, exempt), (start + 2, exempt), (start + 4, regulated_partid)], (
        "grants %s from cycle %d" % (grants, start))
    sent = bench.aw_records[-3:]
    assert len(bench.aw_seen) == 3 and sent == order, "AW carried %s, expected %s" % (sent, order)
    assert bench.unregulated_events == [exempt, exempt]
    assert model.token_writes[regulated_partid] == 1
    bench.producers.clear()
    await bench.drain()
    bench.check()
