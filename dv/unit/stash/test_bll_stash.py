"""Stash counts and room flags against the rules of the unit interface."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

ROOM_BITS = 5


def room_flags(count, quota):
    """Bit k is set when count + k - 2 < quota."""
    return sum(1 << k for k in range(ROOM_BITS) if count + k - 2 < quota)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.parts = 1 << int(dut.PARTID_W.value)
        self.rng = random.Random(seed)
        self.count = [0] * self.parts
        self.quota = [0] * self.parts
        self.room = [0] * self.parts
        self.errors = []
        self.cycle = 0
        self.seen = {"inc": 0, "dec": 0, "both_same": 0, "room_patterns": set()}

    def error(self, text):
        if len(self.errors) < 10:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    def drive_quota(self):
        value = 0
        for part, quota in enumerate(self.quota):
            value |= quota << (16 * part)
        self.dut.act_stash_quota.value = value

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.stash_inc_valid.value = 0
        self.dut.stash_inc_partid.value = 0
        self.dut.stash_dec_valid.value = 0
        self.dut.stash_dec_partid.value = 0
        self.drive_quota()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)
        self.room = [room_flags(0, quota) for quota in self.quota]

    def check(self):
        occ = int(self.dut.stash_occ.value)
        room = int(self.dut.stash_room.value)
        for part in range(self.parts):
            got = (occ >> (16 * part)) & 0xFFFF
            if got != self.count[part]:
                self.error("PARTID %d count %d, expected %d" % (part, got, self.count[part]))
            flags = (room >> (ROOM_BITS * part)) & 0x1F
            if flags != self.room[part]:
                self.error("PARTID %d room %s, expected %s" % (part, bin(flags), bin(self.room[part])))
            self.seen["room_patterns"].add(flags)

    async def step(self, inc=None, dec=None):
        """One cycle with the given changes, checked after the clock edge."""
        self.dut.stash_inc_valid.value = inc is not None
        self.dut.stash_inc_partid.value = inc or 0
        self.dut.stash_dec_valid.value = dec is not None
        self.dut.stash_dec_partid.value = dec or 0
        self.drive_quota()
        # flags are formed from this cycle's count and quota
        next_room = [room_flags(self.count[part], self.quota[part]) for part in range(self.parts)]
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if inc is not None:
            self.count[inc] += 1
            self.seen["inc"] += 1
        if dec is not None:
            self.count[dec] -= 1
            self.seen["dec"] += 1
        if inc is not None and inc == dec:
            self.seen["both_same"] += 1
        self.room = next_room
        self.check()

    def finish(self):
        assert not self.errors, "%d mismatches, first: %s" % (len(self.errors), self.errors[0])


@cocotb.test()
async def test_reset_values(dut):
    """After reset every count is 0 and, with quota 0, only room[0] and room[1] are set."""
    bench = Bench(dut, 1)
    await bench.start()
    for _ in range(4):
        await bench.step()
    for part in range(bench.parts):
        assert bench.room[part] == 0b00011, "model sanity"
    bench.finish()


@cocotb.test()
async def test_quota_edges(dut):
    """Walk one PARTID's count across a quota of 2 and check each flag flip."""
    bench = Bench(dut, 2)
    bench.quota[3] = 2
    await bench.start()
    await bench.step()
    await bench.step()
    expected = {1: 0b00111, 2: 0b00011, 3: 0b00001, 4: 0b00000}
    for count in range(1, 5):
        await bench.step(inc=3)
        await bench.step()
        assert bench.room[3] == expected[count], "count %d flags %s" % (count, bin(bench.room[3]))
    for _ in range(4):
        await bench.step(dec=3)
    await bench.step()
    assert bench.count[3] == 0
    bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random increments, decrements and quota changes for every PARTID."""
    bench = Bench(dut, 3)
    for part in range(bench.parts):
        bench.quota[part] = bench.rng.choice([0, 1, 2, 3, 5, 40, 0xFFFF])
    await bench.start()
    for _ in range(6000):
        rng = bench.rng
        inc = rng.randrange(bench.parts) if rng.random() < 0.6 else None
        candidates = [part for part in range(bench.parts) if bench.count[part] > 0]
        if inc is not None and rng.random() < 0.1:
            dec = inc
        elif candidates and rng.random() < 0.5:
            dec = rng.choice(candidates)
        else:
            dec = None
        if rng.random() < 0.01:
            part = rng.randrange(bench.parts)
            bench.quota[part] = rng.choice([0, 1, 2, bench.count[part], bench.count[part] + 1,
                                            bench.count[part] + 2, rng.randrange(0x10000)])
        await bench.step(inc=inc, dec=dec)
    dut._log.info("increments %d, decrements %d, same-PARTID pairs %d, room patterns %s",
                  bench.seen["inc"], bench.seen["dec"], bench.seen["both_same"],
                  sorted(bench.seen["room_patterns"]))
    assert bench.seen["both_same"] > 0
    assert len(bench.seen["room_patterns"]) == 6, "not every room pattern was reached"
    bench.finish()


@cocotb.test()
async def test_large_count(dut):
    """A count past 255 and a quota above it, to catch a narrow counter."""
    bench = Bench(dut, 4)
    bench.quota[1] = 300
    await bench.start()
    for _ in range(299):
        await bench.step(inc=1)
    await bench.step()
    assert bench.room[1] == 0b00111, bin(bench.room[1])
    await bench.step(inc=1)
    await bench.step()
    assert bench.count[1] == 300
    bench.finish()
