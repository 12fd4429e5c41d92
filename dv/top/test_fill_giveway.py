"""Fills that wait at the data banks and at T0 beside streams of hits."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import run  # noqa: E402
from dv.model import axi  # noqa: E402
from dv.model.variant import BANKS, LINE_BYTES  # noqa: E402

MEMORY_LATENCY = 60


def report(bench, text):
    bench.log.info(text)
    print(text)


async def set_config(bench, epoch=64, **partids):
    await bench.set_epoch(epoch)
    for key, fields in partids.items():
        await bench.configure(int(key[1:]), **fields)
    status = await bench.commit()
    bench.expect(status & bench.regs.COMMIT_APPLIED, f"configuration not applied, COMMIT {status:#x}")


def image(bench, addr):
    return bytearray(bench.store.line(addr // LINE_BYTES))


def memory_reads_of(bench, line):
    return [r for r in bench.memory_read_log if r["addr"] == line]


def logged_since(bench, arid, addr, first):
    return [t for t in bench.read_log[first:] if t.arid == arid and t.addr == addr]


async def accepted_since(bench, arid, addr, first, limit=3000):
    await bench.until(lambda: logged_since(bench, arid, addr, first), limit=limit,
                      what=f"AR of ID {arid} at {addr:#x}")
    return logged_since(bench, arid, addr, first)[0]


def check_data(bench, txn, expected, what):
    """Every byte the burst addresses against the expected line."""
    v = bench.variant
    if txn.resp != axi.OKAY or len(txn.beats) != txn.length:
        bench.expect(False, f"{what}: RRESP {axi.RESP_NAMES[txn.resp]} over {len(txn.beats)} of "
                            f"{txn.length} beats, expected OKAY")
        return
    base = txn.addr - txn.addr % LINE_BYTES
    layout = axi.burst_bytes(txn.addr, txn.length, txn.size, txn.burst, v.beat_bytes)
    wrong = []
    for index, ((_, data, _, _), lanes) in enumerate(zip(txn.beats, layout)):
        for addr, lane in lanes:
            seen = (data >> (8 * lane)) & 0xFF
            if seen != expected[addr - base]:
                wrong.append(f"beat {index} byte {addr - base:#x} read {seen:#04x} expected "
                             f"{expected[addr - base]:#04x}")
    bench.expect(not wrong, f"{what}: {len(wrong)} bytes wrong, first {wrong[:3]}")


class InstallWatch:
    """Cycle in which a line first shows in the tag RAM."""

    def __init__(self, bench, line):
        self.bench = bench
        self.line = line
        self.cycle = None
        self.stop = False
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while self.cycle is None and not self.stop:
            await RisingEdge(self.bench.dut.clk)
            if self.bench.backdoor.find(self.line) is not None:
                self.cycle = self.bench.cycle()


class HitStream:
    """Reads of one PARTID on lines it already holds, each worker keeping depth reads in flight."""

    def __init__(self, bench, partid, lines, workers, depth, first_arid=16, length=16):
        self.bench = bench
        self.partid = partid
        self.lines = lines
        self.workers = workers
        self.depth = depth
        self.first_arid = first_arid
        self.length = length
        self.stop = []
        self.tasks = []
        self.reads = 0
        self.started = None

    @property
    def in_flight(self):
        return self.workers * self.depth

    async def warm(self):
        port = self.bench.ports[0]
        for k in range(0, len(self.lines), 16):
            events = [port.start_read(addr, LINE_BYTES, arid=j, partid=self.partid)
                      for j, addr in enumerate(self.lines[k:k + 16])]
            for event in events:
                await event.wait()
        await self.bench.wait_quiet()

    def start(self):
        self.started = self.bench.cycle()
        self.tasks = [cocotb.start_soon(self.worker(self.first_arid + k)) for k in range(self.workers)]

    async def worker(self, arid):
        port = self.bench.ports[0]
        rng = self.bench.rng
        while not self.stop:
            events = [port.start_read(rng.choice(self.lines), self.length, arid=arid, partid=self.partid)
                      for _ in range(self.depth)]
            for event in events:
                await event.wait()
            self.reads += self.depth

    async def finish(self):
        self.stop.append(True)
        for task in self.tasks:
            await task
        return self.reads / max(1, self.bench.cycle() - self.started)


class MissStream:
    """Reads of fresh lines of one PARTID in the given sets, to keep fills coming."""

    def __init__(self, bench, partid, sets, workers, first_arid=48, first_tag=200):
        self.bench = bench
        self.partid = partid
        self.sets = sets
        self.workers = workers
        self.first_arid = first_arid
        self.tag = first_tag
        self.stop = []
        self.tasks = []
        self.reads = 0

    def start(self):
        self.tasks = [cocotb.start_soon(self.worker(self.first_arid + k)) for k in range(self.workers)]

    async def worker(self, arid):
        port = self.bench.ports[0]
        while not self.stop:
            set_index = self.sets[self.reads % len(self.sets)]
            self.tag += 1
            self.reads += 1
            await port.read(self.bench.address(0, set_index, self.tag), 16, arid=arid, partid=self.partid)

    async def finish(self):
        self.stop.append(True)
        for task in self.tasks:
            await task


async def counts(bench, partid, names=("READ_HIT", "READ_MISS")):
    return [await bench.apb.counter(0, partid, name) for name in names]


def added_fill_wait(v, hits_in_flight):
    """Cycles that hits of other PARTIDs in the same bank and set may add to a one-row miss."""
    rows = v.beats
    ingress = 2
    t0 = 4 + 4 + 6 + 4
    bank = 4 * rows + 4 * rows + (BANKS - 1) * rows + rows + 2
    fill_row = 16 + hits_in_flight * rows
    r_channel = rows + 2
    return ingress + t0 + bank + fill_row + r_channel


# 1: misses in a bank and set that hits of another PARTID keep busy
async def fill_aged_under_hits(bench):
    """A one-row miss beside hits of its own bank and set may wait, on top of its solo
    latency, for the two-cycle ingress wait of a quiet PARTID, 18 cycles at T0 (four lost
    cycles of source arbitration, four of grace, six of drain and four queued rows), 12
    line reads of rows cycles at the bank (four reads before an update, four give-ways,
    three other banks' fills on the port, its own write) and two for the port request and
    register stage, a fill-row wait of 16 cycles
    plus every row of the hits in flight, and one other burst on R."""
    v = bench.variant
    port = bench.ports[0]
    home = 300
    hits = HitStream(bench, 1, [bench.address(0, home, k) for k in range(8)], workers=16, depth=4)
    await hits.warm()
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    before = await counts(bench, 1)

    # solo miss of the same set
    solo_addr = bench.address(0, home, 100)
    first = len(bench.read_log)
    await port.read(solo_addr, 16, arid=60, partid=3)
    solo = await accepted_since(bench, 60, solo_addr, first)
    solo_latency = solo.done_cycle - solo.ar_cycle
    await bench.wait_quiet()
    bound = solo_latency + added_fill_wait(v, hits.in_flight)

    hits.start()
    await bench.cycles(300)
    latencies = []
    for index in range(6):
        addr = bench.address(0, home, 101 + index)
        expected = image(bench, addr)
        first = len(bench.read_log)
        task = cocotb.start_soon(port.read(addr, 16, arid=60, partid=3))
        txn = await accepted_since(bench, 60, addr, first)
        await bench.until(lambda: task.done(), limit=4 * bound, what=f"miss of set {home} round {index}")
        latency = txn.done_cycle - txn.ar_cycle
        latencies.append(latency)
        check_data(bench, txn, expected, f"miss of set {home} round {index}")
        bench.expect(latency <= bound, f"miss of set {home} round {index} took {latency} cycles from AR, "
                                       f"bound {bound} (solo {solo_latency})")
        await bench.cycles(40)
    rate = await hits.finish()
    await bench.wait_quiet()
    after = await counts(bench, 1)
    report(bench, f"fill aged under hits: solo miss {solo_latency} cycles, bound {bound}, misses under "
                  f"hits {latencies}, hits {rate:.3f} reads a cycle, PARTID 1 hits {after[0] - before[0]} "
                  f"misses {after[1] - before[1]}")
    bench.expect(after[1] == before[1], f"PARTID 1 missed {after[1] - before[1]} times on lines it holds")
    bench.expect(after[0] - before[0] == hits.reads, f"PARTID 1 counted {after[0] - before[0]} hits for "
                                                     f"{hits.reads} reads")


@cocotb.test()
async def test_fill_aged_under_hits(dut):
    await run(dut, fill_aged_under_hits, budget=60000)


# 2: reads of a line in flight and of the way its fill evicts
async def hit_and_fill_same_line(bench):
    v = bench.variant
    port = bench.ports[0]
    owner, reader = 5, 6
    victim_readers = list(range(8, 16))
    home = 400

    # The owner holds one line of the set and sits at its ceiling, so each new
    # line of its own evicts the last one whatever the replacement state says.
    current = bench.address(0, home, 0)
    await port.read(current, LINE_BYTES, arid=1, partid=owner)
    await set_config(bench, p5=dict(ceiling=2))
    await bench.wait_quiet()

    # busy bank, and fills of the other banks on the line-buffer port
    hits = HitStream(bench, 2, [bench.address(0, home + BANKS * s, k) for s in range(1, 5) for k in range(4)],
                     workers=4, depth=2)
    await hits.warm()
    misses = MissStream(bench, 3, [900 + b + BANKS * k for b in range(1, BANKS) for k in range(8)], workers=12)
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    hits.start()
    misses.start()
    await bench.cycles(200)

    offsets = list(range(-8, 25, 3))
    spread = [-12 + 3 * j for j in range(len(victim_readers))]
    hit_before_eviction = []
    read_after_eviction = []
    classes = {}
    for index, offset in enumerate(offsets):
        line = bench.address(0, home, 1 + index)
        victim = current
        expected = image(bench, line)
        expected_victim = image(bench, victim)
        before = {p: await counts(bench, p) for p in victim_readers + [reader]}
        watch = InstallWatch(bench, line)
        first = len(bench.read_log)
        events = [port.start_read(line, LINE_BYTES, arid=1, partid=owner)]
        miss = await accepted_since(bench, 1, line, first)
        await bench.until(lambda: memory_reads_of(bench, line), limit=600, what="memory AR of the miss")
        data_at = memory_reads_of(bench, line)[0]["cycle"] + MEMORY_LATENCY + v.beats

        # reads of the victim every third cycle around the fill, and of the line at the offset
        plan = sorted([(data_at + offset, reader, line)] +
                      [(data_at + offset + s, p, victim) for s, p in zip(spread, victim_readers)])
        for cycle, partid, addr in plan:
            await bench.until(lambda: bench.cycle() >= cycle, limit=200, what="read point")
            events.append(port.start_read(addr, LINE_BYTES, arid=partid, partid=partid))
        txns = [(partid, addr, await accepted_since(bench, partid, addr, first)) for _, partid, addr in plan]
        for event in events:
            await event.wait()
        await bench.cycles(20)
        watch.stop = True

        where = f"round {index} offset {offset}"
        check_data(bench, miss, expected, f"{where}: miss")
        after = {p: await counts(bench, p) for p in victim_readers + [reader]}
        for partid, addr, txn in txns:
            hit = after[partid][0] - before[partid][0]
            if addr == line:
                check_data(bench, txn, expected, f"{where}: read of the filling line, hit {hit}")
                kind = "after the install" if watch.cycle is not None and txn.ar_cycle >= watch.cycle \
                    else "before the install"
                classes[kind] = classes.get(kind, 0) + 1
                continue
            check_data(bench, txn, expected_victim, f"{where}: read of the victim, hit {hit}")
            if hit and watch.cycle is not None and txn.beats and txn.beats[0][0] > watch.cycle:
                hit_before_eviction.append((index, txn.beats[0][0] - watch.cycle))
            if not hit:
                read_after_eviction.append((index, txn.ar_cycle - data_at))
        owned = [e for e in bench.backdoor.set_entries(0, home) if e.valid and e.owner == owner]
        bench.expect(len(owned) == 1 and bench.backdoor.find(line) is not None and
                     bench.backdoor.find(line).owner == owner,
                     f"{where}: owner holds {len(owned)} lines of set {home}, expected only the new one")
        current = line
        print(f"{where}: memory data at {data_at}, install {watch.cycle}, read of the line at "
              f"+{offset}, victim reads {[(p, t.ar_cycle - data_at) for p, a, t in txns if a == victim]}")

    await misses.finish()
    await hits.finish()
    report(bench, f"hit and fill of one line: reads of the filling line {classes}, victim hits whose "
                  f"data came after the install {hit_before_eviction}, victim misses {len(read_after_eviction)}")
    bench.expect(len(classes) == 2, f"reads of the filling line fell only {list(classes)}")
    bench.expect(hit_before_eviction, "no victim hit returned data after the install, so none was queued "
                                      "at the bank just before the fill")
    bench.expect(read_after_eviction, "no victim read came after the eviction")


@cocotb.test()
async def test_hit_and_fill_same_line(dut):
    await run(dut, hit_and_fill_same_line, budget=80000)


# 3: the fill queue fills while hits stream
class WaitingFills:
    """Peak count of lines whose memory data has arrived and that the tag RAM does not show yet."""

    def __init__(self, bench):
        self.bench = bench
        self.peak = 0
        self.stop = False
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        bench = self.bench
        while not self.stop:
            await RisingEdge(bench.dut.clk)
            waiting = [r for r in bench.memory_read_log
                       if "last_r_cycle" in r and bench.backdoor.find(r["addr"]) is None]
            self.peak = max(self.peak, len(waiting))


def miss_rate_bound(v, hits_in_flight):
    """Lines a cycle that the slowest step of the fill path still gives beside the hits."""
    rows = v.beats
    fill_row = 16 + hits_in_flight * rows
    bank = 12 * rows / BANKS
    return 1 / max(fill_row, bank, 5, rows)


async def fill_queue_full_under_hits(bench):
    """Every target reads one row, so a fill-queue entry retires within one fill-row wait
    (16 cycles plus every row of the hits in flight), the banks fill a line each 12 line
    reads per bank, T0 grants a fill within five cycles and memory sends a line each rows
    cycles. The miss rate is at least one over the slowest of these."""
    v = bench.variant
    port = bench.ports[0]
    hits = HitStream(bench, 1, [bench.address(0, 600 + BANKS * s, k) for s in range(16) for k in range(4)],
                     workers=16, depth=2)
    await hits.warm()

    # A long memory latency lets every miss reach memory before the first line
    # returns, so the lines come back at the full R rate.
    bench.memory[0].set_latency(read=(4 * MEMORY_LATENCY, 4 * MEMORY_LATENCY))
    before = await counts(bench, 1)
    hits.start()
    await bench.cycles(200)

    waiting = WaitingFills(bench)
    count = 48
    lines = [bench.address(0, 700 + BANKS * k, 50) for k in range(count)]
    expected = [image(bench, line) for line in lines]
    first = len(bench.read_log)
    events = [port.start_read(line, 16, arid=k % 16, partid=4) for k, line in enumerate(lines)]
    txns = [await accepted_since(bench, k % 16, line, first, limit=6000) for k, line in enumerate(lines)]
    for event in events:
        await event.wait()
    waiting.stop = True
    rate_hits = await hits.finish()
    await bench.wait_quiet()
    after = await counts(bench, 1)

    for k, txn in enumerate(txns):
        check_data(bench, txn, expected[k], f"miss {k} of set {700 + BANKS * k}")
    fetches = [memory_reads_of(bench, line) for line in lines]
    bench.expect(all(len(f) == 1 for f in fetches), f"lines fetched {[len(f) for f in fetches]} times")
    start = min(t.ar_cycle for t in txns)
    end = max(t.done_cycle for t in txns)
    rate = count / max(1, end - start)
    bound = miss_rate_bound(v, hits.in_flight)
    report(bench, f"fill queue under hits: {count} misses at {rate:.4f} lines a cycle over {end - start} "
                  f"cycles (bound {bound:.4f}), up to {waiting.peak} lines waiting for their fill, hits "
                  f"{rate_hits:.3f} reads a cycle")
    bench.expect(rate >= bound, f"miss rate {rate:.4f} below {bound:.4f}")
    # A line whose data has arrived is in the fill queue or waits for room in
    # it, so more than the eight entries plus the rows still on their way to
    # the tag RAM (write stage and four queued rows) means the queue was full.
    bench.expect(waiting.peak > 8 + 1 + 4, f"at most {waiting.peak} lines waited for their fill, so the fill "
                                           f"queue may never have filled")
    bench.expect(after[1] == before[1], f"PARTID 1 missed {after[1] - before[1]} times on lines it holds")


@cocotb.test()
async def test_fill_queue_full_under_hits(dut):
    await run(dut, fill_queue_full_under_hits, budget=60000)


# 4: ECC errors on reads in a bank whose fills give way
async def refetch_under_giveway(bench):
    v = bench.variant
    port = bench.ports[0]
    regs = bench.regs
    partid = 9
    home = 800
    hits = HitStream(bench, 1, [bench.address(0, home + 64 + BANKS * s, k) for s in range(4) for k in range(4)],
                     workers=4, depth=2)
    await hits.warm()
    kinds = ["data_correctable", "data_uncorrectable_clean", "data_uncorrectable_dirty"] * 3
    lines = [bench.address(0, home + BANKS * k, 0) for k in range(len(kinds))]
    for kind, line in zip(kinds, lines):
        if kind == "data_uncorrectable_dirty":
            await port.write(line, bench.random_bytes(LINE_BYTES), awid=1, partid=partid)
        else:
            await port.read(line, LINE_BYTES, arid=1, partid=partid)
    await bench.wait_quiet()
    await bench.expect_log_empty()

    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    bench.model.disturb(0, "ECC errors beside fills")
    miss_sets = [home + 128 + b + BANKS * k for b in range(BANKS) for k in range(8)]
    misses = MissStream(bench, 3, miss_sets, workers=24)
    hits.start()
    misses.start()
    await bench.cycles(200)

    def bank_fill_since(first):
        return [r for r in bench.memory_read_log[first:]
                if "last_r_cycle" in r and v.set_of(r["addr"]) % BANKS == 0 and r["user"] & 0x1F == 3]

    for index, (kind, line) in enumerate(zip(kinds, lines)):
        delay = 2 * index
        where = f"{kind} round {index}, {delay} cycles after a fill's data"
        word = index % 8
        expected = image(bench, line)
        original = bench.backdoor.data_codeword(line, word)
        bits = [(7 * index) % 64] if kind == "data_correctable" else [(7 * index) % 64, 64 + index % 8]
        entry = bench.backdoor.flip_data(line, bits, word=word)
        coverage.sample_ecc(kind)
        fetched = len(memory_reads_of(bench, line))
        if kind == "data_uncorrectable_dirty":
            bench.model.expect_read_error(line)

        # the read reaches T4 about when a fill of the same bank is queued there
        first_fill = len(bench.memory_read_log)
        await bench.until(lambda: bank_fill_since(first_fill), limit=2000, what="memory data of a fill in bank 0")
        fill = bank_fill_since(first_fill)[0]
        await bench.until(lambda: bench.cycle() >= fill["last_r_cycle"] + delay, limit=delay + 2, what="read point")
        first = len(bench.read_log)
        event = port.start_read(line, LINE_BYTES, arid=2, partid=partid)
        txn = await accepted_since(bench, 2, line, first)
        await event.wait()
        await bench.cycles(20)

        refetches = len(memory_reads_of(bench, line)) - fetched
        if kind == "data_uncorrectable_dirty":
            resps = {beat[2] for beat in txn.beats}
            bench.expect(resps == {axi.SLVERR} and len(txn.beats) == txn.length,
                         f"{where}: RRESP {sorted(resps)} over {len(txn.beats)} beats, expected SLVERR on every beat")
            bench.expect(bench.backdoor.find(line) is not None, f"{where}: dirty line with a bad word was dropped")
            bench.expect(refetches == 0, f"{where}: dirty line fetched from memory")
            logged = regs.ERR_DATA_DIRTY
        else:
            check_data(bench, txn, expected, where)
            if kind == "data_uncorrectable_clean":
                # The read is served from the refetch's line buffer, and the
                # bank write of the refetched line may wait as long as the
                # Data banks section allows a fill with give-ways
                fill_wait = 74 if bench.variant.name == "edge" else 42
                for _ in range(fill_wait + bench.variant.beats):
                    if bench.backdoor.data_codeword(line, word) == original:
                        break
                    await RisingEdge(bench.dut.clk)
            bench.expect(bench.backdoor.data_codeword(line, word) == original,
                         f"{where}: word {word} not clean after the read")
            wanted = 1 if kind == "data_uncorrectable_clean" else 0
            bench.expect(refetches == wanted, f"{where}: line fetched {refetches} times, expected {wanted}")
            logged = regs.ERR_DATA_CORR if kind == "data_correctable" else regs.ERR_DATA_CLEAN
        await bench.expect_log(logged, slice_index=0, addr=line, partid=partid, way=entry.way)
        await bench.expect_log_empty()

        # a whole-line write repairs the dirty line
        if kind == "data_uncorrectable_dirty":
            bench.model.clear_expectation(line)
            written = await port.write(line, bench.random_bytes(LINE_BYTES), awid=3, partid=partid)
            bench.expect(written.resp == axi.OKAY, f"{where}: repairing write got {written.resp}")
            result = await port.read(line, LINE_BYTES, arid=2, partid=partid)
            bench.expect(result.resp == axi.OKAY, f"{where}: read after the repairing write got {result.resp}")
        report(bench, f"{where}: fill data at {fill['last_r_cycle']}, read AR {txn.ar_cycle} done "
                      f"{txn.done_cycle}, refetches {refetches}")

    await misses.finish()
    rate = await hits.finish()
    report(bench, f"refetch under give-way: hits {rate:.3f} reads a cycle, fresh misses {misses.reads}")


@cocotb.test()
async def test_refetch_under_giveway(dut):
    await run(dut, refetch_under_giveway, budget=60000)


# Shared pieces of the give-way finding tests
class BankFillWatch:
    """Install cycle of a line and the first cycle in which every data row of its way
    differs from what the way held before the miss. A tag row that reaches the RAM late
    only delays the row check, so the measured fill can only come out longer."""

    def __init__(self, bench, line):
        v = bench.variant
        self.bench = bench
        self.line = line
        self.set_index = v.set_of(line)
        self.ram = bench.backdoor.data_ram(v.slice_of(line), self.set_index % BANKS)
        self.rows = {way: [self.row(way, beat) for beat in range(v.beats)] for way in range(16)}
        self.install = None
        self.written = None
        self.way = None
        self.task = cocotb.start_soon(self.run())

    def row(self, way, beat):
        return int(self.ram[self.bench.backdoor.data_row_index(self.set_index, way, beat)].value)

    async def run(self):
        beats = self.bench.variant.beats
        while self.written is None:
            await RisingEdge(self.bench.dut.clk)
            if self.way is None:
                entry = self.bench.backdoor.find(self.line)
                if entry is None:
                    continue
                self.way = entry.way
                self.install = self.bench.cycle()
            if all(self.row(self.way, beat) != self.rows[self.way][beat] for beat in range(beats)):
                self.written = self.bench.cycle()

    @property
    def took(self):
        return self.written - self.install


def bank_fill_bound(v):
    """Cycles from a fill's install to its last row in the array, today's rules."""
    rows = v.beats
    return rows + 4 * rows + 1 + (BANKS - 1) * rows + rows + 2


def rmw_allowance(v):
    return 2 + 5 + v.beats + 4 + 3


def port_load(bench):
    """Fresh misses in banks 1 to 3, so their fills keep the line-buffer port busy."""
    return MissStream(bench, 3, [700 + b + BANKS * k for b in range(1, BANKS) for k in range(8)], workers=32)


async def warm_lines(bench, lines, partid):
    port = bench.ports[0]
    for k in range(0, len(lines), 16):
        events = [port.start_read(addr, LINE_BYTES, arid=j, partid=partid)
                  for j, addr in enumerate(lines[k:k + 16])]
        for event in events:
            await event.wait()
    await bench.wait_quiet()


async def start_fill(bench, line, arid, partid=4):
    """Miss on line; returns its watch, the read event, and the cycle its memory data completes."""
    v = bench.variant
    watch = BankFillWatch(bench, line)
    first_memory = len(bench.memory_read_log)
    event = bench.ports[0].start_read(line, 16, arid=arid, partid=partid)
    await bench.until(lambda: [r for r in bench.memory_read_log[first_memory:] if r["addr"] == line],
                      limit=600, what=f"memory AR of {line:#x}")
    request = [r for r in bench.memory_read_log[first_memory:] if r["addr"] == line][0]
    return watch, event, request["cycle"] + MEMORY_LATENCY + v.beats


async def at_cycle(bench, cycle):
    await bench.until(lambda: bench.cycle() >= cycle, limit=max(2, cycle - bench.cycle() + 2), what="send point")


def write_of(bench, awid, addr, first):
    found = [t for t in bench.monitor.aw_log[first:] if t.awid == awid and t.addr == addr]
    return found[0] if found else None


async def finish_watch(bench, watch, what):
    await bench.until(lambda: watch.written is not None, limit=2000, what=f"{what}: last row of the fill")


# A2: a fill's port turn against hits timed to land on it
async def fill_bound_port_turns(bench):
    """Fills of banks 1 to 3 keep the line-buffer port busy while a bank-0 fill waits
    and four bank-0 hits arrive at a swept offset from its memory data. From its install
    the fill ends within one read in progress, four reads in a row, the port request from
    the wait state, three other lines on the round-robin port, its own rows and the
    register and write stages, 9 x rows + 3 cycles. A partial write of the line queued
    behind it gets B within that plus 14 + rows (ingress, T0 to T4, its row read, check
    and write, and B)."""
    v = bench.variant
    port = bench.ports[0]
    hit_lines = [bench.address(0, 200 + BANKS * s, 0) for s in range(4)]
    await warm_lines(bench, hit_lines, 2)
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    load = port_load(bench)
    load.start()
    await bench.cycles(200)

    bound = bank_fill_bound(v)
    results = []
    for index, offset in enumerate(range(0, 3 * v.beats + 10, 2)):
        where = f"round {index} offset {offset}"
        line = bench.address(0, 300 + BANKS * index, 40)
        expected = image(bench, line)
        first = len(bench.read_log)
        watch, event, data_at = await start_fill(bench, line, arid=1)
        await at_cycle(bench, data_at + offset)
        hits = [port.start_read(addr, 16, arid=2 + k, partid=2) for k, addr in enumerate(hit_lines)]
        await bench.until(lambda: watch.install is not None, limit=400, what=f"{where}: install")
        first_write = len(bench.monitor.aw_log)
        written = port.start_write(line + 8, bench.random_bytes(8), awid=6, partid=4)
        await event.wait()
        for hit in hits:
            await hit.wait()
        await written.wait()
        await finish_watch(bench, watch, where)
        write = write_of(bench, 6, line + 8, first_write)
        miss = await accepted_since(bench, 1, line, first)
        check_data(bench, miss, expected, f"{where}: miss")
        b_wait = write.b_cycle - watch.install
        results.append((offset, watch.took, b_wait))
        bench.expect(watch.took <= bound, f"{where}: fill took {watch.took} cycles from its install, bound {bound}")
        bench.expect(write.bresp == axi.OKAY and b_wait <= bound + rmw_allowance(v),
                     f"{where}: partial write behind the fill got {axi.RESP_NAMES[write.bresp]} "
                     f"{b_wait} cycles after the install, bound {bound + rmw_allowance(v)}")
        await port.read(line, LINE_BYTES, arid=7, partid=2)
        await bench.cycles(30)
    await load.finish()
    report(bench, f"fill bound on port turns: bound {bound}, partial write bound {bound + rmw_allowance(v)}, "
                  f"(offset, fill, B) {results}")


@cocotb.test()
async def test_fill_bound_port_turns(dut):
    await run(dut, fill_bound_port_turns, budget=60000)


# A4: hits in the grant cycle of a fill and between its rows
async def fill_grant_cycle_hits(bench):
    """One bank-0 hit per round reaches the bank's empty read queue at a swept offset
    from the fill's memory data, covering its grant cycle and each gap between its
    rows, while whole-line writes of other bank-0 lines queue behind the fill. The
    filled line must read back from the array equal to the model, every write must
    get OKAY and read back, and the fill must end within 9 x rows + 3 cycles of its
    install (today's bound, as for the port-turn test)."""
    v = bench.variant
    port = bench.ports[0]
    hit_line = bench.address(0, 204, 0)
    written_lines = [bench.address(0, 208 + BANKS * s, 0) for s in range(6)]
    await warm_lines(bench, [hit_line] + written_lines, 2)
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    load = port_load(bench)
    load.start()
    await bench.cycles(200)

    # The writes go in once the fill is queued, so none of them is ahead of it
    async def writes_after_install(watch):
        await bench.until(lambda: watch.install is not None, limit=400, what="install")
        events = [port.start_write(addr, bench.random_bytes(LINE_BYTES), awid=8 + k, partid=2)
                  for k, addr in enumerate(written_lines)]
        for write in events:
            await write.wait()

    bound = bank_fill_bound(v)
    took = []
    for index, offset in enumerate(range(2, 4 * v.beats + 14)):
        where = f"round {index} offset {offset}"
        line = bench.address(0, 400 + BANKS * index, 40)
        expected = image(bench, line)
        first = len(bench.read_log)
        watch, event, data_at = await start_fill(bench, line, arid=1)
        writer = cocotb.start_soon(writes_after_install(watch))
        await at_cycle(bench, data_at + offset)
        hit = port.start_read(hit_line, LINE_BYTES, arid=2, partid=2)
        await event.wait()
        await hit.wait()
        await writer
        await finish_watch(bench, watch, where)
        took.append(watch.took)
        check_data(bench, await accepted_since(bench, 1, line, first), expected, f"{where}: miss")
        check_data(bench, await accepted_since(bench, 2, hit_line, first), image(bench, hit_line), f"{where}: hit")
        bench.expect(watch.took <= bound, f"{where}: fill took {watch.took} cycles from its install, bound {bound}")
        first = len(bench.read_log)
        await port.read(line, LINE_BYTES, arid=3, partid=2)
        check_data(bench, await accepted_since(bench, 3, line, first), expected, f"{where}: read of the filled line")
        for addr in written_lines:
            await port.read(addr, LINE_BYTES, arid=4, partid=2)
        await bench.cycles(20)
    await load.finish()
    late = [w for w in bench.monitor.aw_log if w.bresp != axi.OKAY]
    bench.expect(not late, f"{len(late)} writes got an error response")
    report(bench, f"grant-cycle hits: fill bound {bound}, fills took {took}")


@cocotb.test()
async def test_fill_grant_cycle_hits(dut):
    await run(dut, fill_grant_cycle_hits, budget=60000)


# A5: a corrected row beside a fill that gives way
async def giveway_corrected_row(bench):
    """A read of line A with a correctable word reaches bank 0 at a swept offset from
    the memory data of a fill of line B in that bank, whose port is kept busy. A's word
    must be clean in the array afterwards, so a second read of A logs nothing more, and B
    must read back equal to the model. In the last round the bad word is in set 0 and the
    scrubber's first step, which checks set 0, is started two cycles after B's memory
    data, with a hit of bank 0 behind it. The bench sees neither the read queue nor the
    step, so the scrub is placed near the fill rather than exactly at the queue head."""
    v = bench.variant
    port = bench.ports[0]
    partid = 9
    lines = [bench.address(0, 520 + BANKS * k, 0) for k in range(8)]
    scrubbed = bench.address(0, 0, 0)
    await warm_lines(bench, lines + [scrubbed], partid)
    await bench.expect_log_empty()
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    load = port_load(bench)
    load.start()
    await bench.cycles(200)

    async def round_checks(where, line, word, original, fill_line, expected, first):
        bench.expect(bench.backdoor.data_codeword(line, word) == original,
                     f"{where}: word {word} of A not clean in the array")
        second = len(bench.read_log)
        await port.read(line, LINE_BYTES, arid=5, partid=partid)
        check_data(bench, await accepted_since(bench, 5, line, second), image(bench, line), f"{where}: second read of A")
        await bench.cycles(20)
        await bench.expect_log_empty()
        check_data(bench, await accepted_since(bench, 1, fill_line, first), expected, f"{where}: miss of B")
        again = len(bench.read_log)
        await port.read(fill_line, LINE_BYTES, arid=6, partid=partid)
        check_data(bench, await accepted_since(bench, 6, fill_line, again), expected, f"{where}: B read back")

    for index, line in enumerate(lines):
        offset = 2 * index
        where = f"demand round {index} offset {offset}"
        word = index % 8
        original = bench.backdoor.data_codeword(line, word)
        entry = bench.backdoor.flip_data(line, [(5 * index + 3) % 64], word=word)
        coverage.sample_ecc("data_correctable")
        fill_line = bench.address(0, 560 + BANKS * index, 40)
        expected = image(bench, fill_line)
        first = len(bench.read_log)
        watch, event, data_at = await start_fill(bench, fill_line, arid=1)
        await at_cycle(bench, data_at + offset)
        read = port.start_read(line, LINE_BYTES, arid=2, partid=partid)
        await event.wait()
        await read.wait()
        await finish_watch(bench, watch, where)
        check_data(bench, await accepted_since(bench, 2, line, first), image(bench, line), f"{where}: read of A")
        await bench.expect_log(bench.regs.ERR_DATA_CORR, slice_index=0, addr=line, partid=partid, way=entry.way)
        await round_checks(where, line, word, original, fill_line, expected, first)
        report(bench, f"{where}: fill took {watch.took} cycles from its install")

    # The scrubber starts at set 0 one interval after it is turned on. The APB write
    # lands a few cycles after it is started, so the step is placed only roughly.
    where = "scrub round"
    word = 3
    original = bench.backdoor.data_codeword(scrubbed, word)
    entry = bench.backdoor.flip_data(scrubbed, [17], word=word)
    coverage.sample_ecc("data_correctable")
    fill_line = bench.address(0, 600, 40)
    expected = image(bench, fill_line)
    first = len(bench.read_log)
    watch, event, data_at = await start_fill(bench, fill_line, arid=1)
    await at_cycle(bench, data_at + 2)
    await mt.set_scrub_interval(bench, 1)
    scrub_on = bench.cycle()
    hit = port.start_read(lines[0], LINE_BYTES, arid=3, partid=partid)
    await bench.cycles(16)
    await mt.set_scrub_interval(bench, 0)
    await event.wait()
    await hit.wait()
    await finish_watch(bench, watch, where)
    await bench.expect_log(bench.regs.ERR_DATA_CORR, slice_index=0, addr=scrubbed, partid=partid, way=entry.way)
    await bench.expect_log_empty()
    await round_checks(where, scrubbed, word, original, fill_line, expected, first)
    report(bench, f"{where}: scrubber on at {scrub_on}, fill data at {data_at}, install {watch.install}, "
                  f"fill took {watch.took}")
    await load.finish()


@cocotb.test()
async def test_giveway_corrected_row(dut):
    await run(dut, giveway_corrected_row, budget=60000)


# A6: fills beside the scrubber at its shortest interval
async def fill_beside_scrubber(bench):
    """The scrubber runs at an interval of 1 over sets whose bank-0 sets hold four
    valid lines each, so its reads keep reaching bank 0, while fills of bank 0 wait for a
    busy port. Scrubs are reads under rule 3, so each fill must still end within
    9 x rows + 3 cycles of its install, today's bound."""
    v = bench.variant
    partid = 10
    scrubbed = [bench.address(0, BANKS * s, k) for s in range(64) for k in range(4)]
    await warm_lines(bench, scrubbed, partid)
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    load = port_load(bench)
    load.start()
    await bench.cycles(100)
    await mt.set_scrub_interval(bench, 1)

    bound = bank_fill_bound(v)
    took = []
    for index in range(12):
        where = f"round {index}"
        line = bench.address(0, 800 + BANKS * index, 40)
        expected = image(bench, line)
        first = len(bench.read_log)
        watch, event, _ = await start_fill(bench, line, arid=1)
        await event.wait()
        await finish_watch(bench, watch, where)
        took.append(watch.took)
        check_data(bench, await accepted_since(bench, 1, line, first), expected, f"{where}: miss")
        bench.expect(watch.took <= bound, f"{where}: fill took {watch.took} cycles from its install, bound {bound}")
        await bench.cycles(20)
    await mt.set_scrub_interval(bench, 0)
    await load.finish()
    await bench.wait_quiet()
    await bench.expect_log_empty()
    report(bench, f"fills beside the scrubber: bound {bound}, fills took {took}")


@cocotb.test()
async def test_fill_beside_scrubber(dut):
    await run(dut, fill_beside_scrubber, budget=60000)


# B1: stash clears started by reads in a fill's grace
class FillAtT4:
    """Cycles in which a fill pass is at T4."""

    def __init__(self, bench):
        self.bench = bench
        self.tagpipe = bench.dut.g_slice[0].u_slice.u_tagpipe
        self.cycles = []
        self.stop = False
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while not self.stop:
            await RisingEdge(self.bench.dut.clk)
            if int(self.tagpipe.t4_valid_reg.value) and int(self.tagpipe.t4_src.value) == 1:
                self.cycles.append(self.bench.cycle())


def grace_bound():
    """Cycles from a fill's last memory R beat to its pass at T4."""
    to_head = 2
    grace, drain, queued_rows, aging = 4, 6, 4, 4
    clears = 4 * 7
    t0_to_t4 = 4
    return to_head + grace + drain + queued_rows + aging + clears + t0_to_t4


async def fill_grace_stash_clears(bench):
    """Four stashed lines of a set are hit in consecutive cycles around the memory data of
    the only fill in flight, a miss of the same set, so reads granted in its grace start
    up to four stash clears. The fill waits at T0 at most the four cycles of grace, the
    drain of six cycles and four queued rows, four lost cycles of source arbitration
    and about 7 cycles for each clear, 46 cycles. With 2 cycles to the head of the fill
    holder and 4 from T0 to T4 its pass reaches T4 within 52 cycles of its last R beat.
    STASH_HIT must count every clear."""
    v = bench.variant
    port = bench.ports[0]
    owner, reader = 3, 5
    bench.stash_used = True
    await set_config(bench, p3=dict(stash_quota=64))
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    at_t4 = FillAtT4(bench)
    bound = grace_bound()
    waits = []
    for index, offset in enumerate(range(-8, 8)):
        where = f"round {index} offset {offset}"
        set_index = 900 + index * 3
        stashed = [bench.address(0, set_index, k) for k in range(4)]
        for k, addr in enumerate(stashed):
            await port.write(addr, bench.random_bytes(LINE_BYTES), awid=1, partid=owner, stash=True)
        await bench.wait_quiet()
        bench.expect(all(bench.backdoor.find(a) is not None and bench.backdoor.find(a).stashed for a in stashed),
                     f"{where}: stash writes did not leave four marked lines")
        before = await bench.apb.counter(0, owner, "STASH_HIT")
        occupancy = await bench.apb.counter(0, owner, "STASH_OCC")

        line = bench.address(0, set_index, 40)
        expected = image(bench, line)
        first = len(bench.read_log)
        first_memory = len(bench.memory_read_log)
        _, event, data_at = await start_fill(bench, line, arid=2, partid=4)
        await at_cycle(bench, data_at + offset)
        reads = [port.start_read(addr, 16, arid=8 + k, partid=reader) for k, addr in enumerate(stashed)]
        await event.wait()
        for read in reads:
            await read.wait()
        await bench.wait_quiet()
        request = [r for r in bench.memory_read_log[first_memory:] if r["addr"] == line][0]
        passes = [c for c in at_t4.cycles if c > request["last_r_cycle"]]
        wait = passes[0] - request["last_r_cycle"] if passes else None
        waits.append(wait)
        check_data(bench, await accepted_since(bench, 2, line, first), expected, f"{where}: miss")
        bench.expect(wait is not None and wait <= bound,
                     f"{where}: fill pass at T4 {wait} cycles after its last R beat, bound {bound}")
        hits = await bench.apb.counter(0, owner, "STASH_HIT") - before
        left = await bench.apb.counter(0, owner, "STASH_OCC")
        bench.expect(hits == 4 and left == occupancy - 4,
                     f"{where}: STASH_HIT went up {hits} and STASH_OCC from {occupancy} to {left}, "
                     f"expected 4 and {occupancy - 4}")
        bench.expect(not any(bench.backdoor.find(a).stashed for a in stashed), f"{where}: a mark was left")
    at_t4.stop = True
    report(bench, f"grace stash clears: bound {bound}, fill waits {waits}")


@cocotb.test()
async def test_fill_grace_stash_clears(dut):
    await run(dut, fill_grace_stash_clears, budget=60000)
