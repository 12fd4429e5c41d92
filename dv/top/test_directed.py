"""Directed top-level tests of the data path."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import gather

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import run  # noqa: E402
from dv.model import axi  # noqa: E402


def line_of(bench, slice_index, set_index, tag_index):
    return bench.address(slice_index, set_index, tag_index)


async def read_write_hit_miss(bench):
    port = bench.ports[0]
    a = line_of(bench, 0, 5, 0)
    b = line_of(bench, 0, 6, 0)

    # read miss, then hit
    first = await port.read(a, 64, arid=1, partid=3)
    reads_before = len(bench.memory_reads)
    second = await port.read(a, 64, arid=2, partid=3)
    bench.expect(first.data == second.data, "read hit differs from the miss that filled it")
    bench.expect(len(bench.memory_reads) == reads_before, "read hit went to memory")

    # write hit, read back
    data = bench.random_bytes(64)
    await port.write(a, data, awid=4, partid=3)
    back = await port.read(a, 64, arid=1, partid=3)
    bench.expect(back.data == data, "read after a write hit does not return the written line")

    # partial write hit inside one word and across words
    await port.write(a + 3, bench.random_bytes(2), awid=4, partid=3)
    await port.write(a + 13, bench.random_bytes(7), awid=4, partid=3)
    await port.read(a, 64, arid=1, partid=3)

    # full-line write miss allocates, read hits
    await port.write(b, bench.random_bytes(64), awid=5, partid=4)
    await port.read(b, 64, arid=6, partid=4)
    bench.expect(not any(addr == b for _, addr, _, _ in bench.memory_reads),
                 "whole-line write miss read the line from memory")


@cocotb.test()
async def test_read_write_hit_miss(dut):
    await run(dut, read_write_hit_miss, budget=20000)


async def eviction_writeback(bench):
    port = bench.ports[0]
    set_index = 9

    # 16 lines of PARTID 1, every other one dirty
    lines = [line_of(bench, 0, set_index, k) for k in range(17)]
    for k, addr in enumerate(lines[:16]):
        if k % 2:
            await port.write(addr, bench.random_bytes(64), awid=1, partid=1)
        else:
            await port.read(addr, 64, arid=1, partid=1)

    # hits on ways 0 to 3 so SRRIP prefers the others
    for addr in lines[:4]:
        await port.read(addr, 32, arid=2, partid=1)

    # two more lines evict two victims, then the victims come back from memory
    await port.read(lines[16], 64, arid=3, partid=1)
    await port.write(line_of(bench, 0, set_index, 17), bench.random_bytes(64), awid=3, partid=1)
    await bench.wait_quiet()
    written = {w["addr"] for w in bench.memory_writes if w["full"]}
    expected = set(bench.model.exact[0].writebacks)
    bench.expect(written == expected, f"writebacks {sorted(map(hex, written))}, expected "
                                      f"{sorted(map(hex, expected))}")
    for addr in lines[:16]:
        await port.read(addr, 64, arid=4, partid=1)


@cocotb.test()
async def test_eviction_writeback(dut):
    await run(dut, eviction_writeback, budget=30000)


async def partial_write_miss(bench):
    port = bench.ports[0]
    a = line_of(bench, 0, 20, 0)
    data = bench.random_bytes(5)

    # write-through with byte strobes, no allocation
    await port.write(a + 9, data, awid=2, partid=6)
    await bench.wait_quiet()
    through = [w for w in bench.memory_writes if w["addr"] == a]
    bench.expect(len(through) == 1 and not through[0]["full"],
                 f"partial write miss should reach memory once with byte strobes, saw {through}")
    if through:
        beat = 9 // bench.variant.beat_bytes
        lane = 9 % bench.variant.beat_bytes
        strobes = through[0]["strobes"]
        wanted = [0] * bench.variant.beats
        for k in range(5):
            offset = 9 + k
            wanted[offset // bench.variant.beat_bytes] |= 1 << (offset % bench.variant.beat_bytes)
        bench.expect(strobes == wanted, f"write-through strobes {list(map(hex, strobes))}, "
                                        f"expected {list(map(hex, wanted))} (beat {beat}, lane {lane})")
        bench.expect(through[0]["partid"] == 6, "write-through AWUSER does not carry the writer's PARTID")
    back = await port.read(a, 64, arid=3, partid=6)
    bench.expect(back.data[9:14] == data, "read after a write-through misses the written bytes")


@cocotb.test()
async def test_partial_write_miss(dut):
    await run(dut, partial_write_miss, budget=20000)


async def wrap_and_narrow(bench):
    port = bench.ports[0]
    v = bench.variant
    a = line_of(bench, 0, 33, 0)
    b = line_of(bench, 0, 34, 0)
    await port.read(a, 64, arid=1, partid=2)

    # WRAP bursts whose window is at least one beat, so AxiMaster lane order matches
    for size in range(3, v.size_full + 1):
        for length in (2, 4, 8, 16):
            window = (1 << size) * length
            if window > 64 or window < v.beat_bytes:
                continue
            for start in range(0, window, 1 << size):
                await port.read(a + start, window, arid=2, partid=2, burst=axi.WRAP, size=size)
            await port.write(b + (1 << size), bench.random_bytes(window), awid=3, partid=2,
                             burst=axi.WRAP, size=size)
            await port.read(b, 64, arid=2, partid=2)

    # narrow INCR reads and writes of every size, aligned and not
    for size in range(0, v.size_full + 1):
        step = 1 << size
        for offset in (0, step // 2 if step > 1 else 0, 64 - 2 * step):
            await port.read(a + offset, 2 * step - (offset % step), arid=4, partid=2, size=size)
            await port.write(a + offset, bench.random_bytes(2 * step - (offset % step)), awid=5,
                             partid=2, size=size)
    await port.read(a, 64, arid=4, partid=2)


@cocotb.test()
async def test_wrap_and_narrow(dut):
    await run(dut, wrap_and_narrow, budget=40000)


async def merge_into_pending_miss(bench):
    port = bench.ports[0]
    bench.memory[0].set_latency(read=(300, 300))
    x = line_of(bench, 0, 40, 0)
    data = bench.random_bytes(6)

    # the write merges while the miss waits for memory
    read_task = cocotb.start_soon(port.read(x, 64, arid=1, partid=5))
    await bench.cycles(60)
    await port.write(x + 20, data, awid=2, partid=7)
    later_task = cocotb.start_soon(port.read(x, 64, arid=3, partid=5))
    first, later = await gather(read_task, later_task)
    bench.expect(first.data[20:26] == data, "a read target of the miss does not return the merged bytes")
    bench.expect(later.data[20:26] == data, "a read after the merged write's B misses its bytes")
    reads = [r for r in bench.memory_reads if r[1] == x]
    bench.expect(len(reads) == 1, f"line fetched {len(reads)} times, expected once")


@cocotb.test()
async def test_merge_into_pending_miss(dut):
    await run(dut, merge_into_pending_miss, budget=20000)


async def hit_under_miss(bench):
    port = bench.ports[0]
    hit_line = line_of(bench, 0, 50, 0)
    miss_line = line_of(bench, 0, 51, 0)
    await port.read(hit_line, 64, arid=1, partid=1)
    bench.memory[0].set_latency(read=(400, 400))

    # the hit of ID 2 overtakes the miss of ID 1
    finished = []

    async def timed(name, coroutine):
        await coroutine
        finished.append((name, bench.cycle()))

    miss = cocotb.start_soon(timed("miss", port.read(miss_line, 64, arid=1, partid=1)))
    await bench.cycles(20)
    hit = cocotb.start_soon(timed("hit", port.read(hit_line, 64, arid=2, partid=1)))
    await gather(miss, hit)
    bench.expect([name for name, _ in finished] == ["hit", "miss"],
                 f"completion order {finished}, a hit of another ID must not wait for the miss")


@cocotb.test()
async def test_hit_under_miss(dut):
    await run(dut, hit_under_miss, budget=20000)


async def same_id_order_miss_first(bench):
    port = bench.ports[0]
    hit_line = line_of(bench, 0, 60, 0)
    miss_line = line_of(bench, 0, 61, 0)
    await port.read(hit_line, 64, arid=1, partid=1)
    bench.memory[0].set_latency(read=(300, 300), write=(300, 300))

    # same ARID: miss then hit must return in AR order
    finished = []

    async def timed(name, coroutine):
        await coroutine
        finished.append(name)

    miss = cocotb.start_soon(timed("miss", port.read(miss_line, 64, arid=9, partid=1)))
    await bench.cycles(5)
    hit = cocotb.start_soon(timed("hit", port.read(hit_line, 32, arid=9, partid=1)))
    await gather(miss, hit)
    bench.expect(finished == ["miss", "hit"], f"same-ID reads completed as {finished}")

    # same AWID: write-through miss then write hit, B in AW order and AW order of effect
    other = line_of(bench, 0, 62, 0)
    finished.clear()
    first = cocotb.start_soon(timed("through", port.write(other + 8, bench.random_bytes(4), awid=7, partid=1)))
    second = cocotb.start_soon(timed("hit", port.write(hit_line, bench.random_bytes(64), awid=7, partid=1)))
    await gather(first, second)
    bench.expect(finished == ["through", "hit"], f"same-ID writes completed as {finished}")
    await port.read(other, 64, arid=2, partid=1)


@cocotb.test()
async def test_same_id_order_miss_first(dut):
    await run(dut, same_id_order_miss_first, budget=20000)


async def error_bursts(bench):
    port = bench.ports[0]
    v = bench.variant
    a = line_of(bench, 0, 70, 0)
    await port.write(a, bench.random_bytes(64), awid=1, partid=1)
    reads_before = len(bench.memory_reads)
    writes_before = len(bench.memory_writes)

    cases = [
        dict(addr=a + 48, length=32, burst=axi.INCR, size=v.size_full),
        dict(addr=a + 60, length=8, burst=axi.INCR, size=2),
        dict(addr=a, length=16, burst=axi.FIXED, size=3),
        dict(addr=a, length=128, burst=axi.WRAP, size=v.size_full if v.beat_bytes == 32 else 4),
        dict(addr=a + 4, length=32, burst=axi.WRAP, size=3),
    ]
    for case in cases:
        result = await port.read(case["addr"], case["length"], arid=2, partid=1,
                                 burst=case["burst"], size=case["size"])
        bench.expect(result.resp == axi.SLVERR, f"error read {case} got {result.resp}")
        result = await port.write(case["addr"], bench.random_bytes(case["length"]), awid=3, partid=1,
                                  burst=case["burst"], size=case["size"])
        bench.expect(result.resp == axi.SLVERR, f"error write {case} got {result.resp}")

    # FIXED of one beat is served
    result = await port.read(a + 8, 8, arid=2, partid=1, burst=axi.FIXED, size=3)
    bench.expect(result.resp == axi.OKAY, "single-beat FIXED read refused")
    await bench.wait_quiet()
    bench.expect(len(bench.memory_reads) == reads_before and len(bench.memory_writes) == writes_before,
                 "an error burst reached memory")
    await port.read(a, 64, arid=4, partid=1)


@cocotb.test()
async def test_error_bursts(dut):
    await run(dut, error_bursts, budget=30000)


async def fixed_full_width(bench):
    port = bench.ports[0]
    v = bench.variant
    a = line_of(bench, 0, 72, 0)
    data = bytearray(bench.random_bytes(64))
    await port.write(a, data, awid=1, partid=2)

    # A single-beat FIXED burst at full size carries the bytes from its start
    # address to the end of its beat, as the first beat of an INCR burst does.
    for beat in range(v.beats):
        for offset in sorted({0, 1, 8, v.beat_bytes - 3, v.beat_bytes - 1}):
            start = beat * v.beat_bytes + offset
            length = v.beat_bytes - offset
            result = await port.read(a + start, length, arid=2, partid=2, burst=axi.FIXED, size=v.size_full)
            bench.expect(result.resp == axi.OKAY and result.data == data[start:start + length],
                         f"FIXED read at offset {start} returned {result.resp} {result.data.hex()}")
        start = beat * v.beat_bytes + bench.rng.randrange(v.beat_bytes)
        payload = bench.random_bytes(v.beat_bytes - start % v.beat_bytes)
        result = await port.write(a + start, payload, awid=3, partid=2, burst=axi.FIXED, size=v.size_full)
        bench.expect(result.resp == axi.OKAY, f"FIXED write at offset {start} got {result.resp}")
        data[start:start + len(payload)] = payload
    result = await port.read(a, 64, arid=2, partid=2)
    bench.expect(result.data == data, "line after the FIXED writes is not the written bytes")

    # a FIXED write that misses goes to memory as a write-through
    b = line_of(bench, 0, 73, 0)
    original = bytes(bench.store.line(b // 64))
    payload = bench.random_bytes(v.beat_bytes - 5)
    result = await port.write(b + 5, payload, awid=3, partid=2, burst=axi.FIXED, size=v.size_full)
    bench.expect(result.resp == axi.OKAY, f"FIXED write miss got {result.resp}")
    result = await port.read(b, 64, arid=2, partid=2)
    expected = original[:5] + payload + original[5 + len(payload):]
    bench.expect(result.data == expected, "line after a FIXED write miss is not memory with the written bytes")

    # FIXED of two beats at full size is an error burst and touches nothing
    await bench.wait_quiet()
    reads_before = len(bench.memory_reads)
    writes_before = len(bench.memory_writes)
    result = await port.read(a, 2 * v.beat_bytes, arid=2, partid=2, burst=axi.FIXED, size=v.size_full)
    bench.expect(result.resp == axi.SLVERR, f"two-beat FIXED read got {result.resp}")
    result = await port.write(a, bench.random_bytes(2 * v.beat_bytes), awid=3, partid=2, burst=axi.FIXED,
                              size=v.size_full)
    bench.expect(result.resp == axi.SLVERR, f"two-beat FIXED write got {result.resp}")
    await bench.wait_quiet()
    bench.expect(len(bench.memory_reads) == reads_before and len(bench.memory_writes) == writes_before,
                 "a two-beat FIXED burst reached memory")
    result = await port.read(a, 64, arid=2, partid=2)
    bench.expect(result.data == data, "a two-beat FIXED write changed the line")


@cocotb.test()
async def test_fixed_full_width(dut):
    await run(dut, fixed_full_width, budget=20000)


async def exclusive_and_attributes(bench):
    port = bench.ports[0]
    a = line_of(bench, 0, 80, 0)
    result = await port.read(a, 64, arid=1, partid=2, lock=1)
    bench.expect(result.resp == axi.OKAY, f"exclusive read got {result.resp}, expected OKAY")
    result = await port.write(a + 16, bench.random_bytes(16), awid=1, partid=2, lock=1)
    bench.expect(result.resp == axi.OKAY, f"exclusive write got {result.resp}, expected OKAY")
    await port.read(a, 64, arid=1, partid=2)

    # PARTID range
    r = bench.regs
    top = bench.variant.num_partids
    before = await bench.apb.read(r.PARTID_ERR_COUNT)
    await port.read(a, 64, arid=2, partid=31)
    await port.write(line_of(bench, 0, 81, 0), bench.random_bytes(64), awid=2, partid=top - 1)
    after = await bench.apb.read(r.PARTID_ERR_COUNT)
    expected = 1 if top < 32 else 0
    bench.expect(after - before == expected, f"PARTID_ERR_COUNT moved by {after - before}, expected {expected}")
    status = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(bool(status & r.IRQ_PARTID_ERR) == bool(expected),
                 f"IRQ_STATUS.PARTID_ERR is {bool(status & r.IRQ_PARTID_ERR)}")


@cocotb.test()
async def test_exclusive_and_partid(dut):
    await run(dut, exclusive_and_attributes, budget=20000)


async def same_line_many_ids(bench):
    port = bench.ports[0]
    a = line_of(bench, 0, 90, 0)
    bench.memory[0].set_latency(read=(30, 90), write=(10, 60))

    # reads and writes of one line from many IDs at once
    tasks = []
    for k in range(12):
        if k % 3 == 0:
            offset = bench.rng.randrange(0, 56)
            tasks.append(port.start_write(a + offset, bench.random_bytes(8), awid=k, partid=k % 4))
        else:
            tasks.append(port.start_read(a, 64, arid=k, partid=k % 4))
    for event in tasks:
        await event.wait()
    await port.read(a, 64, arid=1, partid=0)


@cocotb.test()
async def test_same_line_many_ids(dut):
    await run(dut, same_line_many_ids, budget=20000)
