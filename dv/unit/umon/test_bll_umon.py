"""bll_umon against the cycle model of umon_model.py."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from umon_model import (DEMAND_KINDS, DROP, ENTRIES, KINDS, MISS, MONITORS, WALK_CYCLES,
                        UmonModel, line_for, partial_tag, sampled_set)

NUM_CNT = 16
OTHER_KINDS = (5, 6, 8, 9)  # FILL, BYPASS, NACK, EVICTED
UNBOUND = (0, False)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.set_w = int(dut.SET_W.value)
        self.partid_w = int(dut.PARTID_W.value)
        self.partids = 1 << self.partid_w
        self.model = UmonModel(self.set_w, self.partid_w)
        self.binds = [UNBOUND] * MONITORS
        self.bus_pending = []
        self.win_pending = None
        self.reads_checked = 0
        self.cycle = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2604, unit="ps").start())
        self.idle_inputs()
        await self.reset()

    def idle_inputs(self):
        dut = self.dut
        dut.ev_valid.value = 0
        dut.ev_partid.value = 0
        dut.ev_line.value = 0
        dut.act_epoch.value = 0
        dut.act_umon_bind.value = self.bind_word()
        dut.win_rd_monitor.value = 0
        dut.win_rd_entry.value = 0
        dut.umon_rd_valid.value = 0
        dut.umon_rd_monitor.value = 0
        dut.umon_rd_entry.value = 0

    def bind_word(self):
        word = 0
        for monitor, (partid, enable) in enumerate(self.binds):
            word |= ((int(enable) << 5) | partid) << (6 * monitor)
        return word

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        self.binds = [UNBOUND] * MONITORS
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.bus_pending = []
        self.win_pending = None

    def drive_event(self, event, other):
        """event is (kind, partid, line) of a demand access, other a
        non-demand event (kind, partid) sent with an unrelated line."""
        valid = 0
        partid = 0
        line = random.getrandbits(34)
        if other is not None:
            valid |= 1 << other[0]
            partid = other[1]
        if event is not None:
            kind, partid, line = event
            valid |= 1 << kind
        word = 0
        for slot in range(NUM_CNT):
            word |= partid << (slot * self.partid_w)
        self.dut.ev_valid.value = valid
        self.dut.ev_partid.value = word
        self.dut.ev_line.value = line

    async def step(self, event=None, epoch=False, other=None, bus=None, window=None):
        """One cycle, from one falling edge to the next."""
        dut = self.dut

        # answers of earlier requests
        if self.win_pending is not None:
            monitor, entry, expect = self.win_pending
            got = int(dut.win_rd_data.value)
            assert got == expect, (
                f"cycle {self.cycle}: window read of monitor {monitor} entry {entry} "
                f"gave {got:#x}, model {expect:#x}")
            self.reads_checked += 1
            self.win_pending = None
        if self.bus_pending and self.bus_pending[0][0] == self.cycle - 2:
            _, monitor, entry, expect = self.bus_pending.pop(0)
            got = int(dut.umon_rd_data.value)
            assert got == expect, (
                f"cycle {self.cycle}: read-out of monitor {monitor} entry {entry} "
                f"gave {got:#x}, model {expect:#x}")
            self.reads_checked += 1

        assert int(dut.init_done.value) == int(self.model.init_done), (
            f"cycle {self.model.cycle} after reset: init_done is {dut.init_done.value}")

        # inputs of this cycle
        self.drive_event(event, other)
        dut.act_epoch.value = int(epoch)
        dut.act_umon_bind.value = self.bind_word()
        if window is not None:
            dut.win_rd_monitor.value = window[0]
            dut.win_rd_entry.value = window[1]
            self.win_pending = (window[0], window[1], self.model.read(*window))
        dut.umon_rd_valid.value = int(bus is not None)
        if bus is not None:
            dut.umon_rd_monitor.value = bus[0]
            dut.umon_rd_entry.value = bus[1]

        demand = None if event is None else (event[1], event[2])
        self.model.step(demand, self.binds, epoch)
        if bus is not None:
            self.bus_pending.append((self.cycle, bus[0], bus[1], self.model.read(*bus)))

        self.cycle += 1
        await FallingEdge(dut.clk)

    async def wait_init(self):
        while not self.model.init_done:
            await self.step()

    async def drain(self, cycles=4):
        """Idle cycles until the model holds no sample, then a few more."""
        for _ in range(200):
            if self.model.idle():
                break
            await self.step()
        assert self.model.idle()
        for _ in range(cycles):
            await self.step()

    async def epoch(self):
        """Pulse once the pipeline is empty, then compare every snapshot."""
        await self.drain()
        await self.step(epoch=True)
        await self.check_snapshots()

    async def check_snapshots(self):
        """Every monitor and entry over the read-out bus and the window."""
        for monitor in range(MONITORS):
            for entry in list(range(KINDS)) + [18, 31]:
                await self.step(bus=(monitor, entry), window=(monitor, entry))
        await self.step()
        await self.step()
        assert not self.bus_pending

    def snapshot(self, monitor):
        return list(self.model.snapshot[monitor])

    def access(self, partid, line, write=False, hit=False):
        kind = (3 if hit else 4) if write else (1 if hit else 2)
        return (kind, partid, line)


async def setup(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.wait_init()
    return bench


def expect_counts(hits=None, miss=0, drop=0):
    counts = [0] * KINDS
    for position, value in (hits or {}).items():
        counts[position] = value
    counts[MISS] = miss
    counts[DROP] = drop
    return counts


@cocotb.test()
async def test_positions(dut):
    """Hits at every stack position, misses and insertion order in one set."""
    bench = await setup(dut)
    partid = 3
    bench.binds[2] = (partid, True)
    await bench.step()
    j = 7
    tags = [0x100 + index for index in range(17)]

    # 16 misses fill the stack, so tags[0] is at position 15
    for tag in tags[:16]:
        await bench.step(bench.access(partid, line_for(bench.set_w, j, tag)))
        await bench.step()

    # cycling through the 16 tags always finds the next one at the bottom
    for index in range(16):
        await bench.step(bench.access(partid, line_for(bench.set_w, j, tags[index]), hit=True))

    # a 17th tag pushes the least recent entry out, and that entry then misses
    await bench.step(bench.access(partid, line_for(bench.set_w, j, tags[16]), write=True))
    await bench.step(bench.access(partid, line_for(bench.set_w, j, tags[0]), write=True))
    await bench.epoch()
    expect = expect_counts({15: 16}, miss=18)
    assert bench.snapshot(2) == expect, bench.snapshot(2)

    # the example of the specification: A B C B A gives three misses and hits
    # at positions 1 and 2 in a fresh set
    for tag in (0xA, 0xB, 0xC, 0xB, 0xA):
        await bench.step(bench.access(partid, line_for(bench.set_w, 9, tag)))
    # one access at each position 0 to 15 in another set
    fresh = [0x200 + index for index in range(16)]
    for tag in fresh:
        await bench.step(bench.access(partid, line_for(bench.set_w, 20, tag)))
    stack = list(reversed(fresh))
    for position in (0, 3, 7, 15, 1, 2, 4, 5, 6, 8, 9, 10, 11, 12, 13, 14):
        tag = stack[position]
        await bench.step(bench.access(partid, line_for(bench.set_w, 20, tag), hit=True))
        stack.pop(position)
        stack.insert(0, tag)
    await bench.epoch()
    expect = expect_counts({position: 1 for position in range(16)}, miss=16 + 3)
    expect[1] += 1
    expect[2] += 1
    assert bench.snapshot(2) == expect, bench.snapshot(2)
    await bench.check_snapshots()


@cocotb.test()
async def test_sampling(dut):
    """Only sampled sets, bound PARTIDs and demand events are sampled, and
    partial tags alias."""
    bench = await setup(dut)
    bench.binds[0] = (1, True)
    bench.binds[5] = (2, True)
    bench.binds[6] = (2, False)
    await bench.step()
    set_w = bench.set_w
    tag_w = 34 - set_w

    # not sampled: neighbouring sets, other PARTIDs, non-demand events
    for set_index in (1, 32, (1 << set_w) - 2, (1 << (set_w - 5)) | 2):
        assert sampled_set(set_w, set_index) is None
        await bench.step(bench.access(1, (0x55 << set_w) | set_index))
    await bench.step(bench.access(3, line_for(set_w, 4, 0x77)))
    for kind in (5, 6, 8, 9):
        await bench.step(other=(kind, 1))
    await bench.epoch()
    assert bench.snapshot(0) == [0] * KINDS

    # every sampled set of both variants
    for j in range(32):
        await bench.step(bench.access(1, line_for(set_w, j, 0x12345), write=(j & 1) == 1))
        await bench.step(bench.access(2, line_for(set_w, j, 0x12345)))
    # two tags with equal partial tags are one line to the monitor
    first = 0x3 | (0x5 << 10)
    second = 0x6
    assert partial_tag(set_w, first << set_w) == partial_tag(set_w, second << set_w)
    assert first < (1 << tag_w)
    await bench.step(bench.access(1, line_for(set_w, 11, first)))
    await bench.step(bench.access(1, line_for(set_w, 11, second), hit=True))
    # a demand event together with an unrelated non-demand event
    await bench.step(bench.access(1, line_for(set_w, 12, 0x1)), other=(9, 1))
    await bench.epoch()
    assert bench.snapshot(0) == expect_counts({0: 1}, miss=34)
    assert bench.snapshot(5) == expect_counts(miss=32)
    assert bench.snapshot(6) == [0] * KINDS
    await bench.check_snapshots()

    # the example address of the specification (srv)
    if set_w == 11:
        line = 0xB38F0A1040 >> 6
        assert sampled_set(11, line & 0x7FF) == 1
        assert partial_tag(11, line) == 0x1F1


@cocotb.test()
async def test_back_to_back(dut):
    """Updates of one row in consecutive cycles and one or two cycles apart."""
    bench = await setup(dut)
    bench.binds[4] = (6, True)
    await bench.step()
    j = 3
    line = lambda tag, set_number=j: line_for(bench.set_w, set_number, tag)
    pattern = [1, 1, 2, 1, 2, 3, 1, 3, 2, 4, 4, 1]
    for tag in pattern:
        await bench.step(bench.access(6, line(tag)))
    # one and two cycles apart, with another set in between
    for tag in (5, 6, 5, 7, 6, 5):
        await bench.step(bench.access(6, line(tag)))
        await bench.step(bench.access(6, line(tag, 30)))
    for tag in (1, 2, 1, 3, 1):
        await bench.step(bench.access(6, line(tag)))
        await bench.step()
        await bench.step(bench.access(6, line(tag + 8)))
    # two monitors on one PARTID served from one queue entry
    await bench.drain()
    bench.binds[1] = (6, True)
    await bench.step()
    for tag in (1, 1, 2, 1):
        await bench.step(bench.access(6, line(tag)))
        await bench.step()
    await bench.epoch()
    assert sum(bench.snapshot(4)) == 38, bench.snapshot(4)
    assert sum(bench.snapshot(1)) == 4, bench.snapshot(1)
    await bench.check_snapshots()


@cocotb.test()
async def test_first_pattern_by_hand(dut):
    """The back-to-back pattern alone, against counts worked out by hand:
    1 m, 1 h0, 2 m, 1 h1, 2 h1, 3 m, 1 h2, 3 h1, 2 h2, 4 m, 4 h0, 1 h3."""
    bench = await setup(dut)
    bench.binds[4] = (6, True)
    await bench.step()
    for tag in [1, 1, 2, 1, 2, 3, 1, 3, 2, 4, 4, 1]:
        await bench.step(bench.access(6, line_for(bench.set_w, 3, tag)))
    await bench.epoch()
    assert bench.snapshot(4) == expect_counts({0: 2, 1: 3, 2: 2, 3: 1}, miss=4)


@cocotb.test()
async def test_queue_drops(dut):
    """Several monitors on one PARTID fill the queue, and drops are counted."""
    bench = await setup(dut)
    for monitor in range(MONITORS):
        bench.binds[monitor] = (5, True)
    await bench.step()
    for index in range(40):
        await bench.step(bench.access(5, line_for(bench.set_w, index % 32, index % 5)))
    await bench.epoch()
    drops = [bench.snapshot(m)[DROP] for m in range(MONITORS)]
    assert all(value > 0 for value in drops), drops
    assert len(set(drops)) == 1
    for monitor in range(MONITORS):
        assert sum(bench.snapshot(monitor)) == 40
    # one monitor per PARTID never drops
    for monitor in range(MONITORS):
        bench.binds[monitor] = (monitor % bench.partids, True)
    await bench.step(epoch=True)
    await bench.drain()
    for index in range(200):
        partid = random.randrange(MONITORS)
        await bench.step(bench.access(partid, line_for(bench.set_w, index % 32, index % 9)))
    await bench.epoch()
    assert all(bench.snapshot(m)[DROP] == 0 for m in range(MONITORS))
    assert bench.model.dropped > 0
    await bench.check_snapshots()


@cocotb.test()
async def test_epoch_boundary(dut):
    """An access decided k cycles before the epoch pulse, for k = 0 to 6."""
    bench = await setup(dut)
    partid = 9 % bench.partids
    bench.binds[7] = (partid, True)
    await bench.step()
    for distance in range(7):
        event = bench.access(partid, line_for(bench.set_w, 1, distance))
        if distance == 0:
            await bench.step(event, epoch=True)
        else:
            await bench.step(event)
            for _ in range(distance - 1):
                await bench.step()
            await bench.step(epoch=True)
        ending = bench.snapshot(7)[MISS]
        await bench.check_snapshots()
        await bench.epoch()
        following = bench.snapshot(7)[MISS]
        # the update lands four cycles after T4, and the pulse copies it when
        # it lands in or before the pulse cycle
        expect = (1, 0) if distance >= 4 else (0, 1)
        assert (ending, following) == expect, (distance, ending, following)

    # drops follow the same rule, checked against the model
    for monitor in range(MONITORS):
        bench.binds[monitor] = (partid, True)
    await bench.step()
    for index in range(6):
        await bench.step(bench.access(partid, line_for(bench.set_w, 2, index)))
    await bench.step(epoch=True)
    await bench.check_snapshots()
    await bench.epoch()
    await bench.check_snapshots()
    assert bench.model.dropped > 0


@cocotb.test()
async def test_rebind(dut):
    """A changed binding clears the stacks and discards samples in flight."""
    bench = await setup(dut)
    bench.binds[0] = (1, True)
    bench.binds[1] = (2, True)
    await bench.step()
    for tag in range(4):
        await bench.step(bench.access(1, line_for(bench.set_w, 0, tag)))
        await bench.step(bench.access(2, line_for(bench.set_w, 0, tag)))
    await bench.drain()

    # traffic up to the apply, then monitor 0 moves to PARTID 2
    for tag in range(4):
        await bench.step(bench.access(1, line_for(bench.set_w, 0, tag), hit=True))
    bench.binds[0] = (2, True)
    await bench.step(bench.access(2, line_for(bench.set_w, 0, 1)), epoch=True)
    for tag in range(4):
        await bench.step(bench.access(2, line_for(bench.set_w, 0, tag)))
    await bench.epoch()
    # monitor 0 started afresh: four misses and one hit under PARTID 2
    assert bench.snapshot(0) == expect_counts({1: 1}, miss=4), bench.snapshot(0)
    assert bench.model.discarded > 0

    # disabling and enabling again also starts afresh
    bench.binds[1] = (2, False)
    await bench.step(epoch=True)
    bench.binds[1] = (2, True)
    await bench.step(epoch=True)
    for tag in range(2):
        await bench.step(bench.access(2, line_for(bench.set_w, 0, tag)))
    await bench.epoch()
    assert bench.snapshot(1) == expect_counts(miss=2)
    await bench.check_snapshots()


@cocotb.test()
async def test_reset(dut):
    """Accesses during the walk are ignored, and a reset in traffic clears all."""
    bench = Bench(dut)
    await bench.start()
    bench.binds[3] = (4, True)
    for cycle in range(WALK_CYCLES + 20):
        await bench.step(bench.access(4, line_for(bench.set_w, cycle % 32, cycle % 20)))
    await bench.epoch()
    assert sum(bench.snapshot(3)) == 20
    for index in range(30):
        await bench.step(bench.access(4, line_for(bench.set_w, 5, index % 3)))
        if index == 20:
            await bench.step(epoch=True)
    await bench.reset()
    await bench.wait_init()
    await bench.check_snapshots()
    assert all(sum(bench.snapshot(m)) == 0 for m in range(MONITORS))


@cocotb.test()
async def test_random(dut):
    """Random traffic, bindings, epochs and reads every cycle."""
    bench = await setup(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED))
    partids = [rng.randrange(bench.partids) for _ in range(4)]
    for monitor in range(MONITORS):
        bench.binds[monitor] = (rng.choice(partids), rng.random() < 0.9)
    tags = [rng.getrandbits(34 - bench.set_w) for _ in range(40)]
    cycles = 6000
    next_epoch = rng.randrange(50, 400)
    for cycle in range(cycles):
        event = None
        if rng.random() < 0.8:
            partid = rng.choice(partids + [rng.randrange(bench.partids)])
            j = rng.randrange(32) if rng.random() < 0.3 else rng.randrange(4)
            tag = rng.choice(tags[:rng.choice((4, 12, 20, 40))])
            line = line_for(bench.set_w, j, tag)
            if rng.random() < 0.1:
                line = rng.getrandbits(34)
            event = (rng.choice(DEMAND_KINDS), partid, line)
        other = (rng.choice(OTHER_KINDS), rng.choice(partids)) if rng.random() < 0.2 else None
        epoch = cycle == next_epoch
        if epoch:
            next_epoch = cycle + rng.randrange(1, 300)
            if rng.random() < 0.4:
                monitor = rng.randrange(MONITORS)
                bench.binds[monitor] = (rng.choice(partids), rng.random() < 0.9)
        bus = (rng.randrange(MONITORS), rng.randrange(32)) if rng.random() < 0.7 else None
        window = (rng.randrange(MONITORS), rng.randrange(KINDS)) if rng.random() < 0.5 else None
        await bench.step(event, epoch=epoch, other=other, bus=bus, window=window)
    await bench.epoch()
    await bench.check_snapshots()
    dut._log.info("sampled %d, dropped %d, discarded %d, reads checked %d",
                  bench.model.sampled, bench.model.dropped, bench.model.discarded,
                  bench.reads_checked)
    assert bench.model.sampled > 1000
    assert bench.model.dropped > 0
    assert bench.model.discarded > 0


@cocotb.test()
async def test_saturation(dut):
    """Counters stop at 0xFFFFFFFF. The counters are preset by backdoor."""
    bench = await setup(dut)
    for monitor in range(MONITORS):
        bench.binds[monitor] = (1, True)
    await bench.step()
    presets = {MISS: 0xFFFFFFFE, DROP: 0xFFFFFFFD, 0: 0x7FFFFFFF}
    for kind, value in presets.items():
        dut.g_monitor[2].g_kind[kind].count_reg.value = value
        bench.model.counts[2][kind] = value
    await bench.step()
    for tag in range(12):
        await bench.step(bench.access(1, line_for(bench.set_w, 8, 0x40 + tag % 4)))
    await bench.epoch()
    assert bench.snapshot(2)[MISS] == 0xFFFFFFFF
    assert bench.snapshot(2)[DROP] == 0xFFFFFFFF
    assert bench.snapshot(2)[0] == 0x7FFFFFFF
    assert bench.model.saturated >= 4
