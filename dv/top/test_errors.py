"""ECC, memory error, error log and interrupt tests."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
from dv.env.bench import run  # noqa: E402
from dv.model import axi  # noqa: E402


def error_types(bench):
    r = bench.regs
    return {name: getattr(r, "ERR_" + name) for name in
            ("TAG_CORR", "TAG_FATAL", "DATA_CORR", "DATA_CLEAN", "DATA_DIRTY", "VICTIM",
             "MEM_READ", "MEM_WRITE", "MEM_POISON")}



def flip_data(bench, addr, word, bits, kind):
    entry = bench.backdoor.flip_data(addr, bits, word=word)
    coverage.sample_ecc(kind)
    return entry


async def tag_correctable(bench):
    port = bench.ports[0]
    types = error_types(bench)
    a = bench.address(0, 100, 0)
    await port.read(a, 64, arid=1, partid=4)
    await bench.wait_quiet()
    original = bench.backdoor.tag_codeword(a)
    entry = bench.backdoor.flip_tag(a, [3])
    coverage.sample_ecc("tag_correctable")
    await port.read(a, 64, arid=1, partid=9)
    await bench.wait_quiet()
    bench.expect(bench.backdoor.tag_codeword(a) == original, "tag entry not written back corrected")
    await bench.expect_log(types["TAG_CORR"], slice_index=0, addr=a, partid=9, way=entry.way)
    await bench.expect_log_empty()


@cocotb.test()
async def test_tag_correctable(dut):
    await run(dut, tag_correctable, budget=20000)


async def tag_uncorrectable(bench):
    port = bench.ports[0]
    types = error_types(bench)
    a = bench.address(0, 101, 0)
    await port.read(a, 64, arid=1, partid=4)
    await bench.wait_quiet()
    entry = bench.backdoor.flip_tag(a, [1, 6])
    coverage.sample_ecc("tag_uncorrectable")
    bench.model.disturb(0, "tag uncorrectable")

    # the way is dropped, the line is fetched again and the lost line's count stays
    reads_before = len(bench.memory_reads)
    await port.read(a, 64, arid=2, partid=5)
    await bench.wait_quiet()
    bench.expect(len(bench.memory_reads) == reads_before + 1, "line not fetched again after TAG_FATAL")
    await bench.expect_log(types["TAG_FATAL"], slice_index=0, addr=a, partid=5, way=entry.way)
    await bench.expect_log_empty()
    bench.occupancy_offset[(0, 4)] = 1


@cocotb.test()
async def test_tag_uncorrectable(dut):
    await run(dut, tag_uncorrectable, budget=20000)


async def data_correctable(bench):
    port = bench.ports[0]
    types = error_types(bench)
    a = bench.address(0, 102, 0)
    await port.read(a, 64, arid=1, partid=4)
    await bench.wait_quiet()
    original = bench.backdoor.data_codeword(a, 6)
    entry = flip_data(bench, a, 6, [17], "data_correctable")
    await port.read(a, 64, arid=1, partid=4)
    await bench.wait_quiet()
    bench.expect(bench.backdoor.data_codeword(a, 6) == original, "data word not written back corrected")
    await bench.expect_log(types["DATA_CORR"], slice_index=0, addr=a, partid=4, way=entry.way)

    # a read hit checks every word of the line, not only the beats it returns
    flip_data(bench, a, 0, [40], "data_correctable")
    await port.read(a + 48, 16, arid=1, partid=4)
    await bench.wait_quiet()
    await bench.expect_log(types["DATA_CORR"], slice_index=0, addr=a, partid=4, way=entry.way)
    await bench.expect_log_empty()


@cocotb.test()
async def test_data_correctable(dut):
    await run(dut, data_correctable, budget=20000)


async def data_uncorrectable_clean(bench):
    port = bench.ports[0]
    types = error_types(bench)
    a = bench.address(0, 103, 0)
    await port.read(a, 64, arid=1, partid=4)
    await bench.wait_quiet()
    entry = flip_data(bench, a, 2, [5, 9], "data_uncorrectable_clean")
    bench.model.disturb(0, "uncorrectable data on a clean line")
    reads_before = len(bench.memory_reads)
    result = await port.read(a, 64, arid=1, partid=4)
    bench.expect(result.resp == axi.OKAY, "clean line with a bad word must be fetched again with OKAY")
    await bench.wait_quiet()
    bench.expect(len(bench.memory_reads) == reads_before + 1, "clean line not fetched again")
    await bench.expect_log(types["DATA_CLEAN"], slice_index=0, addr=a, partid=4, way=entry.way)
    await bench.expect_log_empty()


@cocotb.test()
async def test_data_uncorrectable_clean(dut):
    await run(dut, data_uncorrectable_clean, budget=20000)


async def data_uncorrectable_dirty(bench):
    port = bench.ports[0]
    types = error_types(bench)
    a = bench.address(0, 104, 0)
    await port.write(a, bench.random_bytes(64), awid=1, partid=4)
    await bench.wait_quiet()
    entry = flip_data(bench, a, 5, [2, 60], "data_uncorrectable_dirty")
    bench.model.disturb(0, "uncorrectable data on a dirty line")

    # every read of the bad beat fails and the line stays
    bench.model.expect_read_error(a)
    result = await port.read(a, 64, arid=1, partid=4)
    bench.expect(result.resp == axi.SLVERR, "read of a dirty line with a bad word must get SLVERR")
    await bench.wait_quiet()
    await bench.expect_log(types["DATA_DIRTY"], slice_index=0, addr=a, partid=4, way=entry.way)
    bench.expect(bench.backdoor.find(a) is not None, "dirty line with a bad word was dropped")

    # a write that covers the word whole repairs it
    bench.model.clear_expectation(a)
    result = await port.write(a + 40, bench.random_bytes(8), awid=2, partid=4)
    bench.expect(result.resp == axi.OKAY, "whole-word write onto a bad word must get OKAY")
    result = await port.read(a, 64, arid=1, partid=4)
    bench.expect(result.resp == axi.OKAY, "read after the repairing write still fails")
    await bench.wait_quiet()
    await bench.expect_log_empty()


@cocotb.test()
async def test_data_uncorrectable_dirty(dut):
    await run(dut, data_uncorrectable_dirty, budget=20000)


async def memory_read_error(bench):
    port = bench.ports[0]
    types = error_types(bench)
    a = bench.address(0, 110, 0)
    bench.memory[0].inject_read_error(a, axi.SLVERR)
    coverage.sample_memory_error("rresp")
    bench.model.disturb(0, "memory read error")
    bench.model.expect_read_error(a)
    result = await port.read(a, 64, arid=1, partid=6)
    bench.expect(result.resp == axi.SLVERR, "fill with RRESP SLVERR must give SLVERR")
    await bench.wait_quiet()
    bench.expect(bench.backdoor.find(a) is None, "failed fill was installed")
    await bench.expect_log(types["MEM_READ"], slice_index=0, addr=a, partid=6, way=0)

    # poison works the same way, until a whole-line write replaces the line
    b = bench.address(0, 111, 0)
    bench.store.set_poison(b, 0b00010000)
    coverage.sample_memory_error("poison")
    bench.model.expect_read_error(b)
    result = await port.read(b, 64, arid=2, partid=6)
    bench.expect(result.resp == axi.SLVERR, "poisoned fill must give SLVERR")
    await bench.wait_quiet()
    await bench.expect_log(types["MEM_POISON"], slice_index=0, addr=b, partid=6, way=0)
    bench.model.clear_expectation(b)
    await port.write(b, bench.random_bytes(64), awid=3, partid=6)
    result = await port.read(b, 64, arid=2, partid=6)
    bench.expect(result.resp == axi.OKAY, "read after a whole-line write of a poisoned line fails")

    # the error was one-off, so the first line can now be read
    bench.model.clear_expectation(a)
    result = await port.read(a, 64, arid=1, partid=6)
    bench.expect(result.resp == axi.OKAY, "second read of the line after a one-off memory error fails")
    await bench.wait_quiet()
    await bench.expect_log_empty()


@cocotb.test()
async def test_memory_read_error(dut):
    await run(dut, memory_read_error, budget=20000)


async def memory_write_error(bench):
    port = bench.ports[0]
    types = error_types(bench)
    a = bench.address(0, 112, 0)
    bench.memory[0].inject_write_error(a, axi.SLVERR)
    result = await port.write(a + 4, bench.random_bytes(4), awid=1, partid=7)
    bench.expect(result.resp == axi.OKAY, "upstream B of a write-through must stay OKAY")
    await bench.wait_quiet()
    await bench.expect_log(types["MEM_WRITE"], slice_index=0, addr=a, partid=7, way=0)
    await bench.expect_log_empty()
    await port.read(a, 64, arid=1, partid=7)


@cocotb.test()
async def test_memory_write_error(dut):
    await run(dut, memory_write_error, budget=20000)


async def error_log_and_interrupts(bench):
    port = bench.ports[0]
    r = bench.regs
    types = error_types(bench)
    dut = bench.dut

    # irq follows IRQ_STATUS & IRQ_ENABLE
    await bench.apb.write(r.IRQ_ENABLE, r.IRQ_ERRLOG | r.IRQ_LOG_OVF)
    await bench.cycles(3)
    bench.expect(int(dut.irq.value) == 0, "irq high with nothing pending")

    # 17 correctable errors overflow the 16-entry log
    lines = [bench.address(0, 200 + k, 0) for k in range(17)]
    for addr in lines:
        await port.read(addr, 64, arid=1, partid=2)
    await bench.wait_quiet()
    for addr in lines:
        flip_data(bench, addr, 1, [7], "data_correctable")
    for addr in lines:
        await port.read(addr, 64, arid=1, partid=2)
    await bench.wait_quiet()
    status = await bench.apb.read(r.ERRLOG_STATUS)
    bench.expect(status & r.ERRLOG_COUNT_MASK == 16, f"ERRLOG_STATUS count {status & r.ERRLOG_COUNT_MASK}")
    bench.expect(bool(status & r.ERRLOG_OVERFLOW), "ERRLOG_STATUS.OVERFLOW not set after 17 entries")
    pending = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(pending & (r.IRQ_ERRLOG | r.IRQ_LOG_OVF) == (r.IRQ_ERRLOG | r.IRQ_LOG_OVF),
                 f"IRQ_STATUS {pending:#x} lacks ERRLOG or LOG_OVF")
    bench.expect(int(dut.irq.value) == 1, "irq low with enabled causes pending")

    # entries in event order, the 17th dropped
    for addr in lines[:16]:
        await bench.expect_log(types["DATA_CORR"], slice_index=0, addr=addr, partid=2)
    await bench.expect_log_empty()
    await bench.apb.write(r.ERRLOG_POP, r.ERRLOG_CLEAR_OVF)
    status = await bench.apb.read(r.ERRLOG_STATUS)
    bench.expect(not status & r.ERRLOG_OVERFLOW, "CLEAR_OVF did not clear OVERFLOW")

    # write one to clear, irq drops a cycle later
    await bench.apb.write(r.IRQ_STATUS, r.IRQ_ERRLOG | r.IRQ_LOG_OVF)
    await bench.cycles(2)
    pending = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(pending & (r.IRQ_ERRLOG | r.IRQ_LOG_OVF) == 0, f"IRQ_STATUS {pending:#x} after W1C")
    bench.expect(int(dut.irq.value) == 0, "irq still high after the causes were cleared")

    # a disabled cause sets the status bit but not irq
    await bench.apb.write(r.IRQ_ENABLE, 0)
    flip_data(bench, lines[0], 3, [11], "data_correctable")
    await port.read(lines[0], 64, arid=1, partid=2)
    await bench.wait_quiet()
    pending = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(bool(pending & r.IRQ_ERRLOG), "IRQ_STATUS.ERRLOG not set while disabled")
    bench.expect(int(dut.irq.value) == 0, "irq high for a disabled cause")
    await bench.expect_log(types["DATA_CORR"], slice_index=0, addr=lines[0], partid=2)


@cocotb.test()
async def test_error_log_and_interrupts(dut):
    await run(dut, error_log_and_interrupts, budget=40000)


async def failed_fill_write_through_partid(bench):
    port = bench.ports[0]
    v = bench.variant
    r = bench.regs
    missed, writer = 4, 5
    x = bench.address(0, 113, 0)
    bench.memory[0].set_latency(read=(60, 60), write=(60, 60))
    bench.memory[0].inject_read_error(x, axi.SLVERR, beat=v.beats - 1)
    coverage.sample_memory_error("rresp")
    bench.model.disturb(0, "failed fill with a merged write")
    bench.model.expect_read_error(x)

    # the write of another PARTID merges while the miss waits for memory
    reader = cocotb.start_soon(port.read(x, 64, arid=1, partid=missed))
    await bench.cycles(20)
    data = bench.random_bytes(16)
    written = await port.write(x + 8, data, awid=2, partid=writer, size=3)
    bench.expect(written.resp == axi.OKAY, f"write merged into the pending fill got {written.resp}")
    result = await reader
    bench.expect(result.resp == axi.SLVERR, f"read target of the failed fill got {result.resp}")
    await bench.wait_quiet()
    bench.model.clear_expectation(x)

    # one write-through of the merged bytes, charged to the PARTID that missed
    fetches = [m for m in bench.memory_reads if m[1] == x]
    bench.expect(len(fetches) == 1, f"line fetched {len(fetches)} times, expected once")
    through = [w for w in bench.memory_writes if w["addr"] == x]
    strobes = [0] * v.beats
    beats = [0] * v.beats
    for offset in range(8, 24):
        strobes[offset // v.beat_bytes] |= 1 << (offset % v.beat_bytes)
        beats[offset // v.beat_bytes] |= data[offset - 8] << (8 * (offset % v.beat_bytes))
    bench.expect(len(through) == 1, f"{len(through)} memory writes of the line, expected one write-through")
    if through:
        w = through[0]
        bench.expect(w["partid"] == missed, f"write-through AWUSER PARTID {w['partid']}, expected {missed}, "
                                            f"the PARTID that missed, not the writer {writer}")
        bench.expect(w["strobes"] == strobes, f"write-through strobes {[hex(s) for s in w['strobes']]}, "
                                              f"expected {[hex(s) for s in strobes]}")
        masked = [d & sum(0xFF << (8 * k) for k in range(v.beat_bytes) if (s >> k) & 1)
                  for d, s in zip(w["data"], strobes)]
        bench.expect(masked == beats, "write-through data differs from the merged bytes")
        bench.expect(w["wuser"] == [0] * v.beats, f"write-through WUSER {w['wuser']}, expected zero")
    await bench.expect_log(r.ERR_MEM_READ, slice_index=0, addr=x, partid=missed, way=0)
    await bench.expect_log_empty()

    # WRITEBACK follows AWUSER, and the write went without an exemption
    expected = {(missed, "WRITEBACK"): 1, (writer, "WRITEBACK"): 0,
                (missed, "UNREGULATED"): 0, (writer, "UNREGULATED"): 0}
    for (partid, name), wanted in expected.items():
        value = await bench.apb.counter(0, partid, name)
        bench.expect(value == wanted, f"PARTID {partid}: {name} reads {value}, expected {wanted}")

    result = await port.read(x, 64, arid=3, partid=missed)
    bench.expect(result.resp == axi.OKAY and result.data[8:24] == data,
                 "read after the failed fill does not return the merged bytes")


@cocotb.test()
async def test_failed_fill_write_through_partid(dut):
    await run(dut, failed_fill_write_through_partid, budget=20000)
