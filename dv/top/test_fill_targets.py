"""Read targets of a fill: burst shapes, merges, memory errors and refetches."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
from dv.env.bench import TestFailure, run  # noqa: E402
from dv.model import axi  # noqa: E402
from dv.model.variant import LINE_BYTES  # noqa: E402


class Shape:
    """One read burst inside a line: offset, beats, size and type."""

    def __init__(self, offset, beats, size, burst):
        self.offset = offset
        self.beats = beats
        self.size = size
        self.burst = burst

    def length(self):
        step = 1 << self.size
        if self.burst == axi.WRAP:
            return step * self.beats
        return step * self.beats - self.offset % step

    def rows(self, variant):
        lanes = axi.burst_bytes(self.offset, self.beats, self.size, self.burst, variant.beat_bytes)
        return sorted({addr // variant.beat_bytes for beat in lanes for addr, _ in beat})

    def __str__(self):
        names = {axi.FIXED: "FIXED", axi.INCR: "INCR", axi.WRAP: "WRAP"}
        return f"{names[self.burst]} {self.beats}x{1 << self.size} at {self.offset:#x}"


def wrap_shapes(variant):
    full = variant.size_full
    return [
        Shape(0x20, variant.beats, full, axi.WRAP),
        Shape(0x30, variant.beats, full, axi.WRAP),
        Shape(0x28, 8, 3, axi.WRAP),
        Shape(0x34, 16, 2, axi.WRAP),
        Shape(0x38, 2, 3, axi.WRAP),
        Shape(0x1C, 4, 2, axi.WRAP),
    ]


def narrow_shapes(variant):
    full = variant.size_full
    return [
        Shape(0x14, 1, full, axi.FIXED),
        Shape(0x2A, 1, 2, axi.FIXED),
        Shape(0x3F, 1, 0, axi.FIXED),
        Shape(0x08, 1, 3, axi.FIXED),
        Shape(0x30, 16, 0, axi.INCR),
        Shape(0x17, 5, 1, axi.INCR),
        Shape(0x03, 4, 2, axi.INCR),
        Shape(0x24, 3, 3, axi.INCR),
    ]


def line_address(bench, set_index, tag_index=0):
    # A line at the end of a 4 KiB page would make the master split a WRAP burst
    if set_index % 64 == 63:
        raise TestFailure(f"set {set_index} ends a 4 KiB page")
    return bench.address(0, set_index, tag_index)


def image(bench, addr):
    return bytearray(bench.store.line(addr // LINE_BYTES))


def start(bench, line, shape, arid, partid):
    port = bench.ports[0]
    return port.start_read(line + shape.offset, shape.length(), arid=arid, partid=partid,
                           burst=shape.burst, size=shape.size)


async def accepted(bench, arid, addr, since):
    """The monitor's record of a read, once its AR has been taken."""
    def found():
        return [t for t in bench.read_log[-64:] if t.arid == arid and t.addr == addr and t.ar_cycle >= since]
    await bench.until(lambda: found(), limit=2000, what=f"AR of ID {arid} at {addr:#x}")
    return found()[-1]


def check_data(bench, txn, expected, what):
    """Every byte the burst addresses against the expected line."""
    v = bench.variant
    if txn.resp != axi.OKAY:
        bench.expect(False, f"{what}: RRESP {axi.RESP_NAMES[txn.resp]}, expected OKAY")
        return
    if len(txn.beats) != txn.length:
        bench.expect(False, f"{what}: {len(txn.beats)} beats, expected {txn.length}")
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


def memory_reads_of(bench, line):
    return [r for r in bench.memory_read_log if r["addr"] == line]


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


# (a) and (b): single misses of every shape
async def shapes_on_miss(bench, shapes, first_set, partid):
    v = bench.variant
    bench.memory[0].set_latency(read=(60, 60))
    for index, shape in enumerate(shapes):
        line = line_address(bench, first_set + index)
        expected = image(bench, line)
        since = bench.cycle()
        event = start(bench, line, shape, arid=index % 8, partid=partid)
        txn = await accepted(bench, index % 8, line + shape.offset, since)
        await event.wait()
        bench.expect(len(memory_reads_of(bench, line)) == 1, f"{shape} on a miss: line fetched "
                                                             f"{len(memory_reads_of(bench, line))} times")
        check_data(bench, txn, expected, f"{shape} on a miss (rows {shape.rows(v)})")

        # the installed line serves the same shape and the whole line
        since = bench.cycle()
        event = start(bench, line, shape, arid=8, partid=partid)
        again = await accepted(bench, 8, line + shape.offset, since)
        await event.wait()
        check_data(bench, again, expected, f"{shape} on the hit after the fill")
        since = bench.cycle()
        await bench.ports[0].read(line, LINE_BYTES, arid=9, partid=partid)
        whole = await accepted(bench, 9, line, since)
        check_data(bench, whole, expected, f"whole line after {shape}")
        bench.expect(len(memory_reads_of(bench, line)) == 1, f"{shape}: hits after the fill went to memory")
    await bench.wait_quiet()


async def wrap_read_miss(bench):
    await shapes_on_miss(bench, wrap_shapes(bench.variant), 100, partid=2)


@cocotb.test()
async def test_fill_wrap_miss(dut):
    await run(dut, wrap_read_miss, budget=30000)


async def fixed_narrow_miss(bench):
    await shapes_on_miss(bench, narrow_shapes(bench.variant), 130, partid=5)


@cocotb.test()
async def test_fill_fixed_narrow_miss(dut):
    await run(dut, fixed_narrow_miss, budget=30000)


# (c): later reads of other IDs and rows join the miss, early and late
async def merged_targets(bench):
    v = bench.variant
    latency = 60
    bench.memory[0].set_latency(read=(latency, latency))
    wraps, narrows = wrap_shapes(v), narrow_shapes(v)
    firsts = [Shape(0x00, 1, v.size_full, axi.INCR), narrows[6], wraps[1]]

    # Joining reads start this many cycles after the memory AR of the line.
    # The memory data arrives after `latency` cycles and takes BEATS cycles.
    gaps = [4, 30, latency - 3] + list(range(latency, latency + v.beats + 14))
    classes = {}
    for index, gap in enumerate(gaps):
        line = line_address(bench, 200 + index)
        expected = image(bench, line)
        first_shape = firsts[index % len(firsts)]
        second_shape = wraps[index % len(wraps)]
        third_shape = narrows[(index + 3) % len(narrows)]
        watch = InstallWatch(bench, line)
        since = bench.cycle()
        first_event = start(bench, line, first_shape, arid=1, partid=2)
        first = await accepted(bench, 1, line + first_shape.offset, since)
        await bench.until(lambda: memory_reads_of(bench, line), limit=200, what="memory AR of the miss")
        memory_ar = memory_reads_of(bench, line)[0]["cycle"]
        await bench.until(lambda: bench.cycle() >= memory_ar + gap, limit=gap + 10, what="join point")
        since = bench.cycle()
        second_event = start(bench, line, second_shape, arid=2, partid=5)
        await bench.cycles(1)
        third_event = start(bench, line, third_shape, arid=3, partid=2)
        second = await accepted(bench, 2, line + second_shape.offset, since)
        third = await accepted(bench, 3, line + third_shape.offset, since)
        for event in (first_event, second_event, third_event):
            await event.wait()
        await bench.wait_quiet()
        watch.stop = True

        fetch = memory_reads_of(bench, line)
        bench.expect(len(fetch) == 1, f"gap {gap}: line fetched {len(fetch)} times for three reads")
        last_r = fetch[0].get("last_r_cycle")
        for name, txn, shape in (("first", first, first_shape), ("second", second, second_shape),
                                 ("third", third, third_shape)):
            check_data(bench, txn, expected, f"gap {gap}: {name} read, {shape}")
        for txn in (second, third):
            if txn.ar_cycle < fetch[0].get("first_r_cycle", 0):
                kind = "before the memory data"
            elif txn.ar_cycle <= last_r:
                kind = "during the memory data"
            elif watch.cycle is None or txn.ar_cycle < watch.cycle:
                kind = "after the memory data, before the install"
            else:
                kind = "after the install"
            classes[kind] = classes.get(kind, 0) + 1
        print(f"gap {gap}: first AR {first.ar_cycle}, memory AR {memory_ar}, last memory R {last_r}, "
              f"install {watch.cycle}, joining ARs {second.ar_cycle} and {third.ar_cycle}")

    print(f"joining reads by arrival: {classes}")
    for kind in ("before the memory data", "after the memory data, before the install"):
        bench.expect(classes.get(kind, 0) > 0, f"no joining read arrived {kind}, so the sweep missed it")


@cocotb.test()
async def test_fill_merged_targets(dut):
    await run(dut, merged_targets, budget=40000)


# (d): a memory read error fails every merged target, and the line is read again
async def memory_error_targets(bench):
    v = bench.variant
    wraps, narrows = wrap_shapes(v), narrow_shapes(v)
    shapes = [Shape(0x00, 1, v.size_full, axi.INCR), wraps[0], narrows[4], narrows[0], wraps[2]]
    lines = [line_address(bench, 240 + k) for k in range(2)]
    bench.memory[0].set_latency(read=(200, 200))
    bench.model.disturb(0, "memory read error")
    for round_index, line in enumerate(lines):
        expected = image(bench, line)
        bench.memory[0].inject_read_error(line, axi.SLVERR)
        coverage.sample_memory_error("rresp")
        bench.model.expect_read_error(line)
        order = shapes[round_index:] + shapes[:round_index]
        events, txns = [], []
        since = bench.cycle()
        for index, shape in enumerate(order):
            events.append(start(bench, line, shape, arid=1 + index, partid=4 + index))
            txns.append(await accepted(bench, 1 + index, line + shape.offset, since))
            await bench.cycles(7)
        for event in events:
            await event.wait()
        await bench.wait_quiet()

        fetch = memory_reads_of(bench, line)
        bench.expect(len(fetch) == 1, f"line {line:#x}: fetched {len(fetch)} times for {len(order)} reads")
        for shape, txn in zip(order, txns):
            bench.expect(txn.ar_cycle < fetch[0]["first_r_cycle"], f"{shape} accepted after the memory "
                                                                    f"data, so it need not merge")
            resps = {beat[2] for beat in txn.beats}
            bench.expect(resps == {axi.SLVERR} and len(txn.beats) == txn.length,
                         f"line {line:#x} {shape}: RRESP {sorted(resps)} over {len(txn.beats)} beats, "
                         f"every merged target of a failed fill must get SLVERR")
        bench.expect(bench.backdoor.find(line) is None, f"line {line:#x}: failed fill was installed")
        await bench.expect_log(bench.regs.ERR_MEM_READ, slice_index=0, addr=line, partid=4, way=0)
        await bench.expect_log_empty()

        # the error was one-off, so the line is fetched again and then hits
        bench.model.clear_expectation(line)
        for index, shape in enumerate(order):
            since = bench.cycle()
            event = start(bench, line, shape, arid=8 + index, partid=4)
            txn = await accepted(bench, 8 + index, line + shape.offset, since)
            await event.wait()
            check_data(bench, txn, expected, f"line {line:#x} read again, {shape}")
        bench.expect(len(memory_reads_of(bench, line)) == 2,
                     f"line {line:#x}: {len(memory_reads_of(bench, line))} memory reads, expected one "
                     f"for the failed fill and one after it")


@cocotb.test()
async def test_fill_memory_error_targets(dut):
    await run(dut, memory_error_targets, budget=30000)


# (e): a partial write merges into the pending miss, then every row is read
async def merged_write_rows(bench):
    v = bench.variant
    port = bench.ports[0]
    bench.memory[0].set_latency(read=(200, 200))

    # (offset, length) of the merged write: across words and rows, in one word, whole words
    writes = [(0x1C, 8), (0x05, 2), (0x30, 16)]
    for index, (offset, length) in enumerate(writes):
        line = line_address(bench, 260 + index)
        expected = image(bench, line)
        since = bench.cycle()
        first_shape = Shape(0x00, v.beats, v.size_full, axi.INCR)
        first_event = start(bench, line, first_shape, arid=1, partid=3)
        first = await accepted(bench, 1, line, since)
        await bench.until(lambda: memory_reads_of(bench, line), limit=200, what="memory AR of the miss")
        await bench.cycles(10)

        data = bench.random_bytes(length)
        written = await port.write(line + offset, data, awid=4, partid=6)
        b_cycle = bench.cycle()
        expected[offset:offset + length] = data
        bench.expect(written.resp == axi.OKAY, f"merged write at {offset:#x}: BRESP {written.resp}")

        # a read of another ID and row after the write's B joins the same miss
        wrap = Shape((v.beats - 1) * v.beat_bytes, v.beats, v.size_full, axi.WRAP)
        since = bench.cycle()
        second_event = start(bench, line, wrap, arid=2, partid=3)
        second = await accepted(bench, 2, line + wrap.offset, since)
        await first_event.wait()
        await second_event.wait()
        fetch = memory_reads_of(bench, line)
        bench.expect(len(fetch) == 1 and b_cycle < fetch[0]["last_r_cycle"],
                     f"merged write at {offset:#x}: B in {b_cycle}, memory reads {fetch}, expected the "
                     f"B before the one memory read of the line ended")
        check_data(bench, first, expected, f"read target accepted before the merged write at {offset:#x}")
        check_data(bench, second, expected, f"read target after the merged write at {offset:#x}")

        # every row, whole and narrow
        for row in range(v.beats):
            for arid, shape in ((5, Shape(row * v.beat_bytes, 1, v.size_full, axi.INCR)),
                                (6, Shape(row * v.beat_bytes + 3, 2, 2, axi.INCR))):
                since = bench.cycle()
                event = start(bench, line, shape, arid=arid, partid=3)
                txn = await accepted(bench, arid, line + shape.offset, since)
                await event.wait()
                check_data(bench, txn, expected, f"row {row} after the merged write at {offset:#x}, {shape}")
        await bench.wait_quiet()
        bench.expect(len(memory_reads_of(bench, line)) == 1, f"line {line:#x} fetched again")
        entry = bench.backdoor.find(line)
        bench.expect(entry is not None and entry.dirty,
                     f"line {line:#x} with merged bytes is not held dirty ({entry})")
        bench.expect(not any(w["addr"] == line for w in bench.memory_writes),
                     f"merged write at {offset:#x} went to memory as well")


@cocotb.test()
async def test_fill_merged_write_rows(dut):
    await run(dut, merged_write_rows, budget=30000)


# (f): an uncorrectable word on a clean line is refetched for reads of every row
async def refetch_targets(bench):
    v = bench.variant
    port = bench.ports[0]
    regs = bench.regs
    wraps, narrows = wrap_shapes(v), narrow_shapes(v)
    shapes = [Shape(0x00, v.beats, v.size_full, axi.INCR), wraps[1], narrows[3], narrows[4],
              Shape((v.beats - 1) * v.beat_bytes, 1, v.size_full, axi.FIXED)]
    bench.memory[0].set_latency(read=(80, 80))
    bench.model.disturb(0, "uncorrectable data on a clean line")
    for round_index, word in enumerate((0, 5)):
        line = line_address(bench, 280 + round_index)
        await port.read(line, LINE_BYTES, arid=1, partid=7)
        await bench.wait_quiet()
        expected = image(bench, line)
        original = bench.backdoor.data_codeword(line, word)
        entry = bench.backdoor.flip_data(line, [3, 40], word=word)
        coverage.sample_ecc("data_uncorrectable_clean")
        reads_before = len(memory_reads_of(bench, line))

        # all reads are in flight together, two of them once the refetch is under way
        events, txns = [], []
        since = bench.cycle()
        for index, shape in enumerate(shapes[:3]):
            events.append(start(bench, line, shape, arid=2 + index, partid=7))
            txns.append((shape, await accepted(bench, 2 + index, line + shape.offset, since)))
        await bench.until(lambda: len(memory_reads_of(bench, line)) > reads_before, limit=400,
                          what="refetch of the line")
        for index, shape in enumerate(shapes[3:]):
            events.append(start(bench, line, shape, arid=5 + index, partid=7))
            txns.append((shape, await accepted(bench, 5 + index, line + shape.offset, since)))
        for event in events:
            await event.wait()
        await bench.wait_quiet()

        refetch = memory_reads_of(bench, line)[reads_before:]
        bench.expect(1 <= len(refetch) <= len(shapes),
                     f"word {word}: {len(refetch)} memory reads after the error, expected a refetch")
        bench.expect(txns[-1][1].ar_cycle < refetch[0]["last_r_cycle"],
                     f"word {word}: the last read came after the refetch data, so it did not wait on it")
        for shape, txn in txns:
            check_data(bench, txn, expected, f"word {word} bad, {shape}")
        bench.expect(bench.backdoor.data_codeword(line, word) == original,
                     f"word {word}: codeword not clean after the refetch")
        entries = 0
        while True:
            logged = await bench.pop_log()
            if logged is None:
                break
            entries += 1
            bench.expect(logged["type"] == regs.ERR_DATA_CLEAN and logged["addr"] == line and
                         logged["partid"] == 7 and logged["way"] == entry.way,
                         f"word {word}: log entry {logged}, expected DATA_CLEAN of {line:#x} way {entry.way}")
        bench.expect(1 <= entries <= 3, f"word {word}: {entries} log entries for reads of one bad line")

        # the refetched line now hits
        reads_before = len(memory_reads_of(bench, line))
        since = bench.cycle()
        await port.read(line, LINE_BYTES, arid=9, partid=7)
        txn = await accepted(bench, 9, line, since)
        check_data(bench, txn, expected, f"word {word}: hit after the refetch")
        bench.expect(len(memory_reads_of(bench, line)) == reads_before,
                     f"word {word}: the refetched line was not installed")


@cocotb.test()
async def test_fill_refetch_targets(dut):
    await run(dut, refetch_targets, budget=30000)
