"""Fills that wait at the data banks and at T0 beside streams of hits."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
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
