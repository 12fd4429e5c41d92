"""bll_data against the reference model in data_model.py."""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from data_model import WORD_MASK, WORDS, DataModel, codeword

DOP_READ = 0
DOP_WRITE = 1
DOP_FILL = 2
DOP_EVICT = 3
DOP_SCRUB = 4
IOP_ECC_INVAL = 0
IOP_SCRUB = 1
BANKS = 4
WAYS = 16
IDLE_CYCLES = 40


def random_words():
    return [random.getrandbits(64) for _ in range(WORDS)]


class Bench:
    """Drives operations, plays the line buffer and collects every output."""

    def __init__(self, dut):
        self.dut = dut
        self.data_w = int(dut.DATA_W.value)
        self.set_w = int(dut.SET_W.value)
        self.partid_w = int(dut.PARTID_W.value)
        self.model = DataModel(self.data_w)
        self.beats = self.model.beats
        self.words_beat = self.model.words_beat
        self.beat_w = 2 if self.beats > 2 else 1
        self.cycle = 0
        self.pending = []
        self.line_buffers = {}
        self.lb_request = None
        self.iop_ready_rate = 1.0
        self.stages = []
        self.tagpipe_depth = 0
        self.last_activity = 0
        self.sent = []
        self.expect = []
        self.watch_bank = None
        self.clear_outputs()

    def clear_outputs(self):
        self.rd_beats = []
        self.wdone = []
        self.rmw = []
        self.iop = []
        self.logs = []
        self.wbb_rows = []
        self.fill_done = []
        self.lb_reads = []
        self.ram_log = []

    # RAM backdoor
    def ram(self, bank):
        return self.dut.g_bank[bank].u_ram.g_flops.mem

    def row_index(self, set_index, way, beat):
        return (((set_index >> 2) << 4 | way) << self.beat_w) | beat

    def poke_line(self, set_index, way):
        stored = self.model.lines[(set_index, way)]
        ram = self.ram(set_index % BANKS)
        for beat in range(self.beats):
            value = 0
            for lane in range(self.words_beat):
                value |= stored[beat * self.words_beat + lane] << (72 * lane)
            ram[self.row_index(set_index, way, beat)].value = value

    def peek_line(self, set_index, way):
        ram = self.ram(set_index % BANKS)
        words = []
        for beat in range(self.beats):
            value = int(ram[self.row_index(set_index, way, beat)].value)
            for lane in range(self.words_beat):
                words.append((value >> (72 * lane)) & ((1 << 72) - 1))
        return words

    def install(self, set_index, way, words=None):
        self.model.install(set_index, way, words if words is not None else random_words())
        self.poke_line(set_index, way)

    def flip(self, set_index, way, word, bits):
        stored = self.model.lines[(set_index, way)]
        for bit in bits:
            stored[word] ^= 1 << bit
        self.poke_line(set_index, way)

    def line_of(self, set_index, tag):
        return (tag << self.set_w) | set_index

    # Operations
    def queue(self, op, set_index, way, **fields):
        fields.setdefault("line", self.line_of(set_index, random.getrandbits(10)))
        fields.setdefault("partid", random.getrandbits(self.partid_w))
        fields.setdefault("handle", 0)
        fields.setdefault("mask", 0)
        fields.setdefault("wdata", 0)
        fields.setdefault("clean", 1)
        fields.setdefault("lb", 0)
        fields.setdefault("wbb", 0)
        fields.setdefault("victim_dirty", 0)
        fields.setdefault("victim_line", self.line_of(set_index, random.getrandbits(10)))
        fields.setdefault("victim_partid", random.getrandbits(self.partid_w))
        fields.update(op=op, set=set_index, way=way)
        m = self.model
        if op == DOP_READ or op == DOP_SCRUB:
            result = m.read(set_index, way, fields["line"], fields["partid"], fields["handle"],
                            fields["clean"], scrub=(op == DOP_SCRUB))
        elif op == DOP_WRITE:
            result = m.write(set_index, way, fields["line"], fields["partid"], fields["handle"],
                             fields["mask"], fields["wdata"], fields["clean"])
        elif op == DOP_FILL:
            result = m.fill(set_index, way, fields["lb"], self.line_buffers[fields["lb"]],
                            fields["victim_dirty"], fields["victim_line"], fields["victim_partid"])
        else:
            result = m.evict(set_index, way, fields["victim_line"], fields["victim_partid"])
        fields["result"] = result
        self.pending.append(fields)
        self.expect.append(fields)
        return fields

    # Clock loop
    async def start(self):
        dut = self.dut
        # Reset is applied before the first clock edge, so the checkers never
        # see random state out of reset
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        self.drive_idle()
        dut.dt_iop_ready.value = 0
        dut.lb_rd_data.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def drive_idle(self):
        dut = self.dut
        dut.dop_valid.value = 0
        for name in ("op", "set", "way", "line", "partid", "handle", "mask", "wdata", "clean",
                     "lb", "wbb", "victim_dirty", "victim_line", "victim_partid"):
            getattr(dut, "dop_" + name).value = 0

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample()

            # Line buffer answers one cycle after the request
            if self.lb_request is not None:
                lb, beat = self.lb_request
                words = self.line_buffers[lb]
                dut.lb_rd_data.value = self.model.beat_data(words, beat)
            self.lb_request = None
            if int(dut.lb_rd_valid.value):
                self.lb_request = (int(dut.lb_rd_lb.value), int(dut.lb_rd_beat.value))
                self.lb_reads.append((self.cycle,) + self.lb_request)

            # Next operation. It passes T0 only while its bank is not nearly
            # full and then spends tagpipe_depth more cycles before arriving.
            afull = int(dut.dt_bank_afull.value)
            entering = None
            if self.pending and not (afull >> (self.pending[0]["set"] % BANKS)) & 1:
                entering = self.pending.pop(0)
            self.stages.append(entering)
            arriving = self.stages.pop(0) if len(self.stages) > self.tagpipe_depth else None
            if arriving is not None:
                for name, value in arriving.items():
                    if name != "result":
                        getattr(dut, "dop_" + name).value = int(value)
                dut.dop_valid.value = 1
                arriving["cycle"] = self.cycle
                self.sent.append(arriving)
                self.last_activity = self.cycle
            else:
                dut.dop_valid.value = 0

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        active = False
        if self.watch_bank is not None:
            ram = dut.g_bank[self.watch_bank].u_ram
            if int(ram.en.value):
                self.ram_log.append((cycle, int(ram.we.value), int(ram.addr.value)))
        if int(dut.dt_rd_valid.value):
            self.rd_beats.append((cycle, int(dut.dt_rd_handle.value), int(dut.dt_rd_beat.value),
                                  int(dut.dt_rd_data.value), int(dut.dt_rd_err.value)))
            active = True
        if int(dut.dt_wdone_valid.value):
            self.wdone.append((int(dut.dt_wdone_handle.value), bool(int(dut.dt_wdone_err.value))))
            active = True
        if int(dut.dt_rmw_valid.value):
            self.rmw.append((int(dut.dt_rmw_set.value), int(dut.dt_rmw_way.value),
                             bool(int(dut.dt_rmw_bad.value))))
            active = True
        # Ready is chosen now for the coming edge, so a valid seen now with it
        # is a handshake
        ready = random.random() < self.iop_ready_rate
        if int(dut.dt_iop_valid.value):
            active = True
            if ready:
                op = int(dut.dt_iop_op.value)
                assert op in (IOP_ECC_INVAL, IOP_SCRUB), "dt_iop_op %d" % op
                assert int(dut.dt_iop_write.value) == 0
                name = "ECC_INVAL" if op == IOP_ECC_INVAL else "SCRUB"
                handle = int(dut.dt_iop_handle.value) if op == IOP_ECC_INVAL else None
                self.iop.append((name, int(dut.dt_iop_line.value), int(dut.dt_iop_way.value),
                                 handle))
        dut.dt_iop_ready.value = int(ready)
        if int(dut.err_valid.value):
            self.logs.append((int(dut.err_type.value), int(dut.err_line.value),
                              int(dut.err_partid.value), int(dut.err_way.value),
                              int(dut.err_syndrome.value)))
            active = True
        if int(dut.wbb_wr_valid.value):
            self.wbb_rows.append((cycle, int(dut.wbb_wr_idx.value), int(dut.wbb_wr_beat.value),
                                  int(dut.wbb_wr_data.value), int(dut.wbb_wr_poison.value),
                                  bool(int(dut.wbb_wr_last.value))))
            active = True
        if int(dut.dt_fill_done_valid.value):
            self.fill_done.append(int(dut.dt_fill_done_lb.value))
            active = True
        if active or int(dut.lb_rd_valid.value):
            self.last_activity = cycle

    async def drain(self, limit=20000):
        start = self.cycle
        while (self.pending or any(self.stages)
               or self.cycle - self.last_activity < IDLE_CYCLES):
            await FallingEdge(self.dut.clk)
            assert self.cycle - start < limit, "unit did not go idle"

    # Checks
    def check(self):
        """Compare everything collected since the last check with the model."""
        expect = self.expect
        self.expect = []

        # Hit lines: whole, in beat order, one beat a cycle
        lines = {}
        for cycle, handle, beat, data, err in self.rd_beats:
            lines.setdefault(handle, []).append((cycle, beat, data, err))
        wanted = {f["result"].read[0]: f["result"].read for f in expect if f["result"].read}
        assert set(lines) == set(wanted), "returned handles %s, expected %s" % (
            sorted(lines), sorted(wanted))
        for handle, beats in lines.items():
            _, data, err = wanted[handle]
            assert [b[1] for b in beats] == list(range(self.beats)), "beat order"
            assert [b[0] - beats[0][0] for b in beats] == list(range(self.beats)), "beats not back to back"
            assert [b[2] for b in beats] == data, "read data of handle %d" % handle
            assert all(b[3] == int(err) for b in beats), "dt_rd_err of handle %d" % handle

        def multiset(values):
            return Counter(values)

        assert multiset(self.wdone) == multiset(f["result"].wdone for f in expect if f["result"].wdone)
        assert multiset(self.rmw) == multiset(f["result"].rmw for f in expect if f["result"].rmw)
        assert multiset(self.iop) == multiset(f["result"].iop for f in expect if f["result"].iop)
        assert multiset(self.logs) == multiset(f["result"].log for f in expect if f["result"].log), (
            "log entries %s, expected %s" % (self.logs, [f["result"].log for f in expect if f["result"].log]))
        assert multiset(self.fill_done) == multiset(
            f["result"].fill_done for f in expect if f["result"].fill_done is not None)

        # Victim rows: every entry complete, in beat order, last on the final row
        rows = {}
        for _, index, beat, data, poison, last in self.wbb_rows:
            rows.setdefault(index, []).append((beat, data, poison, last))
        wanted_rows = {f["wbb"]: f["result"].victim for f in expect if f["result"].victim}
        assert set(rows) == set(wanted_rows), "writeback entries written"
        for index, got in rows.items():
            assert got == wanted_rows[index], "victim rows of entry %d" % index

        # Line-buffer reads: beats in order per fill
        fills = [f for f in expect if f["op"] == DOP_FILL]
        reads = [(lb, beat) for _, lb, beat in self.lb_reads]
        assert Counter(reads) == Counter((f["lb"], b) for f in fills for b in range(self.beats))

        # Stored lines
        for (set_index, way), stored in self.model.lines.items():
            got = self.peek_line(set_index, way)
            assert got == stored, "stored line set %d way %d differs in words %s" % (
                set_index, way, [i for i in range(WORDS) if got[i] != stored[i]])

        self.clear_outputs()
        self.sent = []


def pick_lines(bench, count):
    used = set()
    lines = []
    while len(lines) < count:
        key = (random.randrange(1 << bench.set_w), random.randrange(WAYS))
        if key not in used:
            used.add(key)
            lines.append(key)
    return lines


def partial_mask(word, low, high):
    mask = 0
    for byte in range(low, high):
        mask |= 1 << (word * 8 + byte)
    return mask


async def setup(dut):
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk)
    return bench


@cocotb.test()
async def test_read_hit(dut):
    """Clean hit reads on every bank, with the op-to-first-beat latency."""
    bench = await setup(dut)
    keys = [(bank + 4 * random.randrange(1, 100), random.randrange(WAYS)) for bank in range(BANKS)]
    for key in keys:
        bench.install(*key)

    # One read on an idle unit
    op = bench.queue(DOP_READ, *keys[0], handle=5)
    await bench.drain()
    first = bench.rd_beats[0][0]
    latency = first - op["cycle"]
    dut._log.info("READ latency: dop_valid to first dt_rd beat = %d cycles (%d beats a line)",
                  latency, bench.beats)
    assert latency <= 4 + (bench.beats - 2), "hit latency %d cycles" % latency
    bench.check()

    # Back-to-back reads over all banks
    handle = 0
    for _ in range(40):
        bench.queue(DOP_READ, *random.choice(keys), handle=handle, clean=random.getrandbits(1))
        handle += 1
    await bench.drain()
    beats = len(bench.rd_beats)
    span = bench.rd_beats[-1][0] - bench.rd_beats[0][0] + 1
    dut._log.info("40 reads: %d beats in %d cycles", beats, span)
    bench.check()


@cocotb.test()
async def test_read_errors(dut):
    """Correctable and uncorrectable words under hit reads."""
    bench = await setup(dut)
    clean_key = (4 * 7 + 1, 3)
    dirty_key = (4 * 9 + 2, 5)
    corr_key = (4 * 11 + 3, 6)
    for key in (clean_key, dirty_key, corr_key):
        bench.install(*key)

    # Correctable: data bit in word 5, check bit in word 0
    bench.flip(*corr_key, 5, [17])
    bench.flip(*corr_key, 0, [66])
    bench.queue(DOP_READ, *corr_key, handle=1)
    await bench.drain()
    assert any(log[0] == 3 for log in bench.logs), "no DATA_CORR entry"
    bench.check()

    # Uncorrectable on a clean line: no beat, ECC_INVAL
    bench.flip(*clean_key, 6, [3, 40])
    bench.iop_ready_rate = 0.3
    bench.queue(DOP_READ, *clean_key, handle=2, clean=1)
    # Uncorrectable on a dirty line: every beat flagged
    bench.flip(*dirty_key, 1, [0, 70])
    bench.queue(DOP_READ, *dirty_key, handle=3, clean=0)
    await bench.drain()
    assert len(bench.iop) == 1 and not any(b[1] == 2 for b in bench.rd_beats)
    bench.check()


@cocotb.test()
async def test_scrub(dut):
    """Scrubs of a good line, a correctable line, and uncorrectable clean and dirty lines."""
    bench = await setup(dut)
    good_key, corr_key, clean_key, dirty_key = (1, 2), (6, 9), (11, 0), (16, 15)
    for key in (good_key, corr_key, clean_key, dirty_key):
        bench.install(*key)

    # Two correctable words in different rows make one DATA_CORR entry
    bench.flip(*corr_key, 1, [9])
    bench.flip(*corr_key, 7, [50])
    bench.flip(*clean_key, 3, [4, 33])
    bench.flip(*dirty_key, 5, [12, 60])
    bench.iop_ready_rate = 0.5
    bench.queue(DOP_SCRUB, *good_key, clean=1)
    bench.queue(DOP_SCRUB, *corr_key, clean=0)
    bench.queue(DOP_SCRUB, *clean_key, clean=1, handle=77)
    bench.queue(DOP_SCRUB, *dirty_key, clean=0)
    await bench.drain()
    kinds = sorted(log[0] for log in bench.logs)
    assert kinds == [3, 4, 5], "log types %s, expected DATA_CORR, DATA_CLEAN, DATA_DIRTY" % kinds
    assert [entry[0] for entry in bench.iop] == ["SCRUB"], "invalidations %s" % bench.iop
    assert bench.iop[0][1:3] == (bench.expect[2]["line"], clean_key[1])
    assert not bench.rd_beats, "a scrub returned read beats"
    bench.check()

    # The corrected words were written back, so a second scrub finds nothing
    bench.queue(DOP_SCRUB, *corr_key, clean=0)
    await bench.drain()
    assert not bench.logs, "corrected words were not written back: %s" % bench.logs
    bench.check()


@cocotb.test()
async def test_partial_write(dut):
    """Partial writes over good, correctable and bad words, on clean and dirty lines."""
    bench = await setup(dut)
    keys = [(4 * 5 + bank, 2 + bank) for bank in range(BANKS)]
    for key in keys:
        bench.install(*key)
    wdata = random.getrandbits(512)

    # Whole words only, then a partial word over a good word
    bench.queue(DOP_WRITE, *keys[0], handle=10, mask=0xFF << 16, wdata=wdata, clean=1)
    bench.queue(DOP_WRITE, *keys[0], handle=11, mask=partial_mask(3, 2, 5), wdata=wdata, clean=1)
    # Correctable old word under a partial write
    bench.flip(*keys[1], 2, [9])
    bench.queue(DOP_WRITE, *keys[1], handle=12, mask=partial_mask(2, 0, 1) | (0xFF << 56),
                wdata=wdata, clean=0)
    await bench.drain()
    bench.check()

    # Clean line, bad word 3 under a partial write, with whole words elsewhere:
    # nothing is written and no dt_wdone
    bench.flip(*keys[2], 3, [1, 2])
    before = list(bench.model.lines[keys[2]])
    bench.queue(DOP_WRITE, *keys[2], handle=13,
                mask=partial_mask(3, 0, 4) | (0xFF << 0) | (0xFF << 48), wdata=wdata, clean=1)
    # Dirty line, same shape: good bytes written, bad word kept, dt_wdone with error
    bench.flip(*keys[3], 3, [10, 50])
    bad_word = bench.model.lines[keys[3]][3]
    bench.queue(DOP_WRITE, *keys[3], handle=14,
                mask=partial_mask(3, 0, 4) | (0xFF << 0) | partial_mask(6, 1, 2), wdata=wdata,
                clean=0)
    await bench.drain()
    assert bench.peek_line(*keys[2]) == before, "aborted write changed the line"
    assert bench.peek_line(*keys[3])[3] == bad_word, "bad word not kept"
    assert (keys[2][0], keys[2][1], True) in bench.rmw
    assert (14, True) in bench.wdone and all(h != 13 for h, _ in bench.wdone)
    bench.check()


@cocotb.test()
async def test_fill_dirty_victim(dut):
    """Fill over a dirty victim with a poisoned and a corrected word, and an eviction."""
    bench = await setup(dut)
    key = (4 * 20 + 1, 9)
    other = (4 * 21 + 2, 4)
    bench.install(*key)
    bench.install(*other)
    bench.flip(*key, 4, [5, 6])
    bench.flip(*key, 7, [60])
    bench.line_buffers[17] = random_words()
    bench.queue(DOP_FILL, *key, lb=17, wbb=3, victim_dirty=1)
    bench.flip(*other, 1, [33])
    bench.queue(DOP_EVICT, *other, wbb=4)
    bench.queue(DOP_READ, *key, handle=8)
    await bench.drain()
    poison = [row for row in bench.wbb_rows if row[1] == 3 and row[4]]
    assert poison, "no poisoned victim row"
    assert any(log[0] == 6 for log in bench.logs), "no VICTIM entry"
    bench.check()


@cocotb.test()
async def test_bank_order(dut):
    """A read queued before a fill of its way returns the old line."""
    bench = await setup(dut)
    key = (4 * 30 + 2, 11)
    bench.install(*key)
    old = list(bench.model.lines[key])
    bench.line_buffers[40] = random_words()
    bench.queue(DOP_READ, *key, handle=20)
    bench.queue(DOP_FILL, *key, lb=40, wbb=1, victim_dirty=1)
    bench.queue(DOP_READ, *key, handle=21)
    await bench.drain()
    first = [b[3] for b in bench.rd_beats if b[1] == 20]
    assert first == [bench.model.beat_data([w & WORD_MASK for w in old], b)
                     for b in range(bench.beats)], "read before the fill saw new data"
    bench.check()


@cocotb.test()
async def test_model_bank_cases(dut):
    """The pipeline model's bank cases. A read that arrives behind a fill of its way
    returns the new line, a whole-line write behind a queued read of its way does not
    overtake it after four reads have gone ahead of the write, and reads of one way
    behind a fill that cannot start fill the update queue without overrunning it.
    Operations spend T1 to T4 in the testbench, so that several arrive after the flag
    rises."""
    bench = await setup(dut)
    bench.tagpipe_depth = 4
    bank = 2
    key = (4 * 60 + bank, 5)
    others = [way for way in range(WAYS) if way != key[1]][:7]
    for way in [key[1]] + others:
        bench.install(key[0], way)

    # the bank is busy with a read when the fill and the read of its way arrive
    bench.line_buffers[61] = random_words()
    bench.queue(DOP_READ, key[0], others[0], handle=49)
    bench.queue(DOP_FILL, *key, lb=61, wbb=2, victim_dirty=1)
    bench.queue(DOP_READ, *key, handle=50)
    await bench.drain()
    bench.check()

    # four or more reads of other ways still queued when the write arrives,
    # slowed by a correctable word in each
    for way in others:
        bench.flip(key[0], way, 2, [11])
    for index in range(12):
        bench.queue(DOP_READ, key[0], others[index % len(others)], handle=30 + index)
    bench.queue(DOP_READ, *key, handle=60)
    bench.queue(DOP_WRITE, *key, handle=61, mask=(1 << 64) - 1, wdata=random.getrandbits(512),
                clean=0)
    await bench.drain()
    bench.check()

    # Hit reads held by a stalled internal-operation port, so that only the
    # order rule keeps the write behind the read of its way
    bench.iop_ready_rate = 0.0
    for way in others[:4]:
        bench.flip(key[0], way, 1, [3, 40])
        bench.queue(DOP_READ, key[0], way, handle=20 + way, clean=1)
    bench.queue(DOP_READ, *key, handle=62)
    bench.queue(DOP_WRITE, *key, handle=63, mask=(1 << 64) - 1, wdata=random.getrandbits(512),
                clean=0)
    for _ in range(200):
        await FallingEdge(dut.clk)
    bench.iop_ready_rate = 1.0
    await bench.drain()
    bench.check()

    # Every read of the way goes into the update queue behind a fill that
    # cannot start, so the queue fills up to what the flag lets through.
    bench.iop_ready_rate = 0.0
    for way in others[3:7]:
        bench.flip(key[0], way, 3, [5, 42])
        bench.queue(DOP_READ, key[0], way, handle=20 + way, clean=1)
    bench.queue(DOP_READ, *key, handle=69)
    bench.line_buffers[62] = random_words()
    bench.queue(DOP_FILL, *key, lb=62, wbb=3, victim_dirty=1)
    for handle in range(70, 82):
        bench.queue(DOP_READ, *key, handle=handle)
    for _ in range(200):
        await FallingEdge(dut.clk)
    bench.iop_ready_rate = 1.0
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_reads_pass_fills(dut):
    """Two reads of one line, six cycles apart, behind three fills of other ways of the bank.
    Reads go ahead of updates, so each read lets at most one fill start between its arrival
    and its first beat (design review, S7)."""
    bench = await setup(dut)
    bank = 1
    key = (4 * 40 + bank, 3)
    bench.install(*key)
    other_ways = [way for way in range(WAYS) if way != key[1]]
    for lb in range(50, 53):
        bench.line_buffers[lb] = random_words()
        bench.queue(DOP_FILL, 4 * (41 + lb) + bank, other_ways[lb % len(other_ways)], lb=lb, wbb=lb - 50)
    reads = [bench.queue(DOP_READ, *key, handle=30)]
    while "cycle" not in reads[0]:
        await FallingEdge(dut.clk)
    for _ in range(5):
        await FallingEdge(dut.clk)
    reads.append(bench.queue(DOP_READ, *key, handle=31))
    await bench.drain()

    fill_starts = {}
    for cycle, lb_index, beat in bench.lb_reads:
        if beat == 0:
            fill_starts.setdefault(lb_index, cycle)
    for read in reads:
        first_beat = min(b[0] for b in bench.rd_beats if b[1] == read["handle"])
        passed = [index for index, start in fill_starts.items() if read["cycle"] < start < first_beat]
        dut._log.info("read %d: arrived in cycle %d, first beat in cycle %d, fills started meanwhile %s",
                      read["handle"], read["cycle"], first_beat, passed)
        assert len(passed) <= 1, "read %d waited for fills %s" % (read["handle"], passed)
    bench.check()


@cocotb.test()
async def test_random_mix(dut):
    """Random operations and injected errors on a small pool of lines."""
    bench = await setup(dut)
    keys = pick_lines(bench, 16)
    for key in keys:
        bench.install(*key)
    seen = Counter()
    for phase in range(16):
        bench.iop_ready_rate = random.choice([1.0, 0.5, 0.1])
        # T0 to T4 of the tagpipe in odd phases
        bench.tagpipe_depth = 4 * (phase % 2)
        # Errors go into words that are still good
        for _ in range(random.randrange(2, 9)):
            key = random.choice(keys)
            word = random.randrange(WORDS)
            stored = bench.model.lines[key][word]
            if stored != codeword(stored & WORD_MASK):
                continue
            bits = random.sample(range(72), random.choice([1, 2]))
            bench.flip(*key, word, bits)

        handle = 0
        wbb = 0
        lb = 0
        for _ in range(60):
            key = random.choice(keys)
            choice = random.random()
            if choice < 0.45:
                bench.queue(DOP_READ, *key, handle=handle, clean=random.getrandbits(1))
            elif choice < 0.75:
                mask = 0
                for word in range(WORDS):
                    kind = random.random()
                    if kind < 0.3:
                        mask |= 0xFF << (8 * word)
                    elif kind < 0.55:
                        low = random.randrange(8)
                        mask |= partial_mask(word, low, random.randrange(low, 8) + 1)
                bench.queue(DOP_WRITE, *key, handle=handle, mask=mask,
                            wdata=random.getrandbits(512), clean=random.getrandbits(1))
            elif choice < 0.85 and wbb < 32:
                bench.queue(DOP_EVICT, *key, wbb=wbb)
                wbb += 1
            elif choice < 0.95 and wbb < 32:
                bench.line_buffers[lb] = random_words()
                bench.queue(DOP_FILL, *key, lb=lb, wbb=wbb, victim_dirty=random.getrandbits(1))
                wbb += 1
                lb += 1
            else:
                bench.queue(DOP_SCRUB, *key)
            handle += 1
        await bench.drain()
        seen.update(log[0] for log in bench.logs)
        seen["iop"] += len(bench.iop)
        seen["rmw_bad"] += sum(1 for r in bench.rmw if r[2])
        seen["wdone_err"] += sum(1 for w in bench.wdone if w[1])
        bench.check()
    dut._log.info("random mix covered %s", dict(seen))
    for name in (3, 4, 5, 6, "iop", "rmw_bad", "wdone_err"):
        assert seen[name] > 0, "random mix never produced %s" % name


# Fills that wait for the line-buffer port
def port_load(bench, bank, count, first_lb):
    """Fills of fresh lines in every bank but one, so that a fill there waits
    for the line-buffer port."""
    for index in range(count):
        for other in range(BANKS):
            if other == bank:
                continue
            lb = first_lb + index * BANKS + other
            bench.line_buffers[lb] = random_words()
            key = (4 * (100 + index) + other, (index + other) % WAYS)
            bench.install(*key)
            bench.queue(DOP_FILL, *key, lb=lb, wbb=0)


def first_access(bench, set_index, way, beat, write, after=0):
    row = bench.row_index(set_index, way, beat)
    return min((cycle for cycle, we, addr in bench.ram_log
                if addr == row and we == write and cycle > after), default=None)


def reads_ahead(bench, fill, reads):
    """Reads whose last row left the RAM before the fill wrote its first row."""
    fill_write = first_access(bench, fill["set"], fill["way"], 0, 1)
    assert fill_write is not None, "the fill wrote no row"
    ahead = []
    for read in reads:
        done = first_access(bench, read["set"], read["way"], bench.beats - 1, 0, after=read["cycle"] - 1)
        assert done is not None, "read %d read no row" % read["handle"]
        if done < fill_write:
            ahead.append(read["handle"])
    return ahead, fill_write


async def wait_sent(bench, op):
    while "cycle" not in op:
        await FallingEdge(bench.dut.clk)


@cocotb.test()
async def test_fill_gives_way(dut):
    """Two reads of other ways arrive while a fill waits for the line-buffer port. Both start
    ahead of it (rule 5), the fill then writes its line, and a read of its way queued after it
    returns the new line (rule 1)."""
    bench = await setup(dut)
    bank = 1
    bench.watch_bank = bank
    key = (4 * 70 + bank, 6)
    others = [(4 * 71 + bank, 2), (4 * 72 + bank, 9)]
    for line in [key] + others:
        bench.install(*line)
    port_load(bench, bank, 3, 0)
    bench.line_buffers[90] = random_words()
    fill = bench.queue(DOP_FILL, *key, lb=90, wbb=0)
    reads = [bench.queue(DOP_READ, *line, handle=40 + index) for index, line in enumerate(others)]
    after = bench.queue(DOP_READ, *key, handle=45)
    await bench.drain()

    ahead, fill_write = reads_ahead(bench, fill, reads)
    dut._log.info("fill wrote its first row in cycle %d, reads ahead of it %s", fill_write, ahead)
    assert ahead == [40, 41], "reads that went ahead of the waiting fill: %s" % ahead
    behind, _ = reads_ahead(bench, fill, [after])
    assert not behind, "the read of the fill's way went ahead of it"
    bench.check()


@cocotb.test()
async def test_fill_holds_after_four(dut):
    """Eight reads of other ways stream into a bank behind a fill that waits for the port.
    The fill gives way to four reads counted from its start (rule 6) and then holds the bank,
    so the other four read after its rows are written."""
    bench = await setup(dut)
    bank = 2
    bench.watch_bank = bank
    key = (4 * 80 + bank, 3)
    others = [(4 * (81 + index) + bank, (5 + index) % WAYS) for index in range(8)]
    for line in [key] + others:
        bench.install(*line)
    port_load(bench, bank, 4, 0)
    bench.line_buffers[95] = random_words()
    fill = bench.queue(DOP_FILL, *key, lb=95, wbb=0)
    reads = [bench.queue(DOP_READ, *line, handle=50 + index, clean=index % 2)
             for index, line in enumerate(others)]
    await bench.drain()

    ahead, fill_write = reads_ahead(bench, fill, reads)
    grant = min(cycle for cycle, lb, beat in bench.lb_reads if lb == 95 and beat == 0)
    dut._log.info("fill arrived in cycle %d, port granted in cycle %d, first row written in "
                  "cycle %d, reads ahead %s", fill["cycle"], grant, fill_write, ahead)
    assert ahead == [50, 51, 52, 53], "reads that went ahead of the waiting fill: %s" % ahead
    bench.check()


@cocotb.test()
async def test_fill_victim_gives_way(dut):
    """A fill over a dirty victim reads the victim out, then waits for the port and gives way to
    two reads. The victim rows are read from the RAM and sent to the writeback buffer exactly
    once, with the old line, and the fill's line is stored afterwards."""
    bench = await setup(dut)
    bank = 3
    bench.watch_bank = bank
    key = (4 * 90 + bank, 12)
    others = [(4 * 91 + bank, 1), (4 * 92 + bank, 14)]
    for line in [key] + others:
        bench.install(*line)
    bench.flip(*key, 2, [7])
    port_load(bench, bank, 3, 0)
    bench.line_buffers[99] = random_words()
    fill = bench.queue(DOP_FILL, *key, lb=99, wbb=21, victim_dirty=1)
    await wait_sent(bench, fill)
    reads = [bench.queue(DOP_READ, *line, handle=60 + index) for index, line in enumerate(others)]
    await bench.drain()

    ahead, fill_write = reads_ahead(bench, fill, reads)
    dut._log.info("fill wrote its first row in cycle %d, reads ahead of it %s", fill_write, ahead)
    assert ahead == [60, 61], "reads that went ahead of the waiting fill: %s" % ahead
    for beat in range(bench.beats):
        row = bench.row_index(fill["set"], fill["way"], beat)
        victim_reads = [cycle for cycle, we, addr in bench.ram_log
                        if addr == row and not we and fill["cycle"] <= cycle < fill_write]
        assert len(victim_reads) == 1, "victim row %d read in cycles %s" % (beat, victim_reads)
    rows = [row for row in bench.wbb_rows if row[1] == 21]
    assert len(rows) == bench.beats, "%d victim rows sent for %d beats" % (len(rows), bench.beats)
    bench.check()

    # the new line is read back
    bench.queue(DOP_READ, *key, handle=65)
    await bench.drain()
    bench.check()
