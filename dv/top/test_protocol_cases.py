"""Counterexamples of the protocol models, one test each (dv/tests/cases).

Lines A, B and the fillers S2 to S17 share set 0 of slice 0 as in the cases,
with tags chosen so the testbench hash sends them to slice 0.
"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import run  # noqa: E402
from dv.model import axi  # noqa: E402


def line(bench, tag_index, set_index=0):
    return bench.address(0, set_index, tag_index)


def fill(value):
    return bytes([value]) * 64


def memory_line(bench, addr):
    return bytes(bench.store.line(addr // 64))


async def configure(bench, **partids):
    await bench.set_epoch(64)
    for key, fields in partids.items():
        await bench.configure(int(key[1:]), **fields)
    await bench.commit()


async def bypass_setup(bench):
    """Set 0 full of PARTID 1 lines within its guarantee, so PARTID 2 has no victim there.

    The guarantee is large and the ceiling stays at reset: a 16-line ceiling with the
    two-line flag margin would stop PARTID 1 from installing its own lines."""
    await configure(bench, p1=dict(guarantee=4096))
    for k in range(2, 18):
        await bench.ports[0].read(line(bench, k), 64, arid=9, partid=1)
    await bench.wait_quiet()


def aw_of(bench, addr, after=0):
    """Newest upstream write of addr whose AW came at or after cycle `after`."""
    for txn in reversed(bench.monitor.aw_log):
        if txn.addr == addr and txn.aw_cycle >= after:
            return txn
    return None


def write_data_done(bench, addr, after=0):
    txn = aw_of(bench, addr, after)
    return txn is not None and txn.last_w_cycle is not None


def memory_read_of(bench, addr, after=0):
    for request in reversed(bench.memory_read_log):
        if request["addr"] == addr and request["cycle"] >= after:
            return request
    return None


# CE1
async def ce1_victim_after_queued_dirty_bit(bench):
    port = bench.ports[0]
    gaps = range(0, 9)
    for gap in gaps:
        await port.read(line(bench, 1, gap), 64, arid=1, partid=1 + gap)
    await configure(bench, **{f"p{1 + gap}": dict(ceiling=1) for gap in gaps})

    for gap in gaps:
        partid = 1 + gap
        a, b = line(bench, 0, gap), line(bench, 1, gap)
        start = bench.cycle()
        partial = port.start_write(b, fill(0x11)[:8], awid=1, partid=partid)
        await bench.until(lambda: write_data_done(bench, b, start), what="last W beat of the partial write")
        await bench.cycles(gap)
        full = port.start_write(a, fill(0x22), awid=2, partid=partid)
        await partial.wait()
        await full.wait()
        bench.expect(partial.data.resp == axi.OKAY and full.data.resp == axi.OKAY, f"gap {gap}: B not OKAY")
        result = await port.read(a, 64, arid=3, partid=partid)
        bench.expect(result.data == fill(0x22), f"gap {gap}: A does not read 0x22")
        result = await port.read(b, 64, arid=3, partid=partid)
        bench.expect(result.data[:8] == fill(0x11)[:8], f"gap {gap}: B lost the partial write")
    await bench.wait_quiet()
    await bench.wait_idle([0])
    for gap in gaps:
        value = await bench.apb.counter(0, 1 + gap, "OCCUPANCY")
        bench.expect(value == 1, f"gap {gap}: PARTID {1 + gap} occupancy {value}, expected 1")


@cocotb.test()
async def test_ce1_victim_after_queued_dirty_bit(dut):
    await run(dut, ce1_victim_after_queued_dirty_bit, budget=40000)


# CE2
async def ce2_partial_write_meets_invalidate(bench):
    port = bench.ports[0]
    b = line(bench, 1)
    await port.read(b, 64, arid=1, partid=0)
    await bench.wait_quiet()
    await bench.wait_idle([0])
    before = await bench.apb.counter(0, 0, "OCCUPANCY")
    original = memory_line(bench, b)
    bench.backdoor.flip_data(b, [3, 40], word=0)
    bench.model.disturb(0, "uncorrectable word")

    # Four of the eight bytes of word 0, so the old word has to be checked and merged.
    # A write of all eight would replace the word and never meet the error.
    written = fill(0x33)[:4]
    result = await port.write(b, written, awid=3, partid=0)
    bench.expect(result.resp == axi.OKAY, f"partial write got {result.resp}")
    await bench.wait_quiet()
    await bench.wait_idle([0])
    after = await bench.apb.counter(0, 0, "OCCUPANCY")
    bench.expect(after == before - 1, f"PARTID 0 occupancy {before} -> {after}, the line must be invalidated")
    expected = written + original[4:]
    bench.expect(memory_line(bench, b) == expected, "memory's copy of B is not D(B) with the written bytes")
    bench.expect(bench.backdoor.find(b) is None, "B is still valid after the partial write met its bad word")
    result = await port.read(b, 64, arid=1, partid=0)
    bench.expect(result.resp == axi.OKAY and result.data == expected, "read of B misses the written bytes")
    await bench.wait_quiet()
    kinds = []
    while (entry := await bench.pop_log()) is not None:
        kinds.append(entry["type"])
        bench.expect(entry["type"] != bench.regs.ERR_DATA_DIRTY, f"dirty-line data error logged: {entry}")
    bench.expect(bench.regs.ERR_DATA_CLEAN in kinds, f"no DATA_CLEAN entry for the bad word, log types {kinds}")


@cocotb.test()
async def test_ce2_partial_write_meets_invalidate(dut):
    await run(dut, ce2_partial_write_meets_invalidate, budget=20000)


# CE3
async def same_id_pair(bench, first_data, first_offset, second_data, addr, gap, awid=5, partid=0):
    """Two writes of one AWID, the second AW `gap` cycles after the first AW handshake."""
    port = bench.ports[0]
    start = bench.cycle()
    first = port.start_write(addr + first_offset, first_data, awid=awid, partid=partid)
    await bench.until(lambda: aw_of(bench, addr + first_offset, start) is not None, what="first AW")
    await bench.cycles(gap)
    second = port.start_write(addr, second_data, awid=awid, partid=partid)
    return first, second


async def ce3a_same_id_nack_writeback_credit(bench):
    port = bench.ports[0]
    memory = bench.memory[0]
    for gap in range(0, 7):
        a = line(bench, 0, 1 + gap)
        memory.hold_writes(True)
        events = [port.start_write(0x10_0000_0000 + 64 * k, fill(0x70 + k)[:8], awid=7, partid=0)
                  for k in range(32)]

        # some of the 32 may wait for a writeback entry until memory takes writes again
        await bench.until(lambda: len([t for t in bench.monitor.aw_log if t.awid == 7]) >= 32 * (gap + 1),
                          limit=2000, what="AW of the 32 write-throughs")
        await bench.cycles(50)
        first, second = await same_id_pair(bench, fill(0x11)[:8], 0, fill(0x22), a, gap)
        await bench.cycles(200)
        memory.hold_writes(False)
        for event in events:
            await event.wait()
        await first.wait()
        await second.wait()
        bench.expect(first.data.resp == axi.OKAY and second.data.resp == axi.OKAY, f"gap {gap}: B not OKAY")
        result = await port.read(a, 64, arid=1, partid=0)
        bench.expect(result.data == fill(0x22), f"gap {gap}: A does not read 0x22")


@cocotb.test()
async def test_ce3a_same_id_nack_writeback_credit(dut):
    await run(dut, ce3a_same_id_nack_writeback_credit, budget=40000)


async def ce3b_same_id_nack_line(bench):
    port = bench.ports[0]
    await bypass_setup(bench)
    iteration = 0
    for first_gap in range(0, 21, 4):
        for second_gap in (0, 3, 6):
            b = line(bench, 100 + iteration)
            iteration += 1
            bench.memory[0].line_latency[b // 64] = 100
            original = memory_line(bench, b)
            start = bench.cycle()
            reads = [port.start_read(b, 64, arid=1 + k, partid=2) for k in range(2)]
            await bench.until(lambda: (memory_read_of(bench, b, start) or {}).get("last_r_cycle"),
                              limit=2000, what="last memory R beat of B")
            await bench.cycles(first_gap)
            first, second = await same_id_pair(bench, fill(0x33), 0, fill(0x44), b, second_gap, partid=2)
            for event in reads:
                await event.wait()
                bench.expect(event.data.data == original, f"gaps {first_gap}/{second_gap}: read of B not D(B)")
            await first.wait()
            await second.wait()
            bench.expect(first.data.resp == axi.OKAY and second.data.resp == axi.OKAY, "B not OKAY")
            result = await port.read(b, 64, arid=3, partid=2)
            bench.expect(result.data == fill(0x44), f"gaps {first_gap}/{second_gap}: B does not read 0x44")


@cocotb.test()
async def test_ce3b_same_id_nack_line(dut):
    await run(dut, ce3b_same_id_nack_line, budget=60000)


# CE4
async def ce4_write_merged_after_bypass(bench):
    port = bench.ports[0]
    v = bench.variant
    await bypass_setup(bench)
    for k, offset in enumerate(range(-5, 21, 3)):
        b = line(bench, 200 + k)
        bench.memory[0].line_latency[b // 64] = 100
        start = bench.cycle()
        reads = [port.start_read(b, 64, arid=1 + j, partid=2) for j in range(2)]
        await bench.until(lambda: memory_read_of(bench, b, start) is not None, what="memory AR of B")
        last_beat = memory_read_of(bench, b, start)["cycle"] + 100 + v.beats - 1
        await bench.until(lambda: bench.cycle() >= last_beat + offset, limit=400, what="write slot")
        written = await port.write(b, fill(0x55), awid=3, partid=2)
        bench.expect(written.resp == axi.OKAY, f"offset {offset}: write got {written.resp}")
        for event in reads:
            await event.wait()
        result = await port.read(b, 64, arid=1, partid=2)
        bench.expect(result.data == fill(0x55), f"offset {offset}: B does not read 0x55 after the write's B")
        await bench.wait_quiet()
        bench.expect(memory_line(bench, b) == fill(0x55), f"offset {offset}: memory's B is not 0x55")


@cocotb.test()
async def test_ce4_write_merged_after_bypass(dut):
    await run(dut, ce4_write_merged_after_bypass, budget=40000)


# CE5
async def ce5_younger_record_decides(bench):
    port = bench.ports[0]
    memory = bench.memory[0]
    await bypass_setup(bench)
    b = line(bench, 1)
    memory.hold_writes(True)
    memory.line_latency[b // 64] = 100
    reader = port.start_read(b, 64, arid=1, partid=2)
    await bench.cycles(20)
    await port.write(b, fill(0x66)[:8], awid=2, partid=2)
    await reader.wait()
    await port.write(b, fill(0x77), awid=2, partid=2)
    later = port.start_read(b, 64, arid=3, partid=2)
    await bench.cycles(300)
    memory.hold_writes(False)
    await later.wait()
    bench.expect(later.data.data == fill(0x77), "read after the second record does not return 0x77")
    await bench.wait_quiet()
    writes = [w for w in bench.memory_writes if w["addr"] == b]
    bench.expect(len(writes) == 2, f"{len(writes)} memory writes of B, expected 2")
    if len(writes) == 2:
        last = b"".join(beat.to_bytes(bench.variant.beat_bytes, "little") for beat in writes[1]["data"])
        bench.expect(last == fill(0x77), "memory writes of B out of order")
    bench.expect(memory_line(bench, b) == fill(0x77), "memory's B does not end as 0x77")


@cocotb.test()
async def test_ce5_younger_record_decides(dut):
    await run(dut, ce5_younger_record_decides, budget=30000)


# CE6
async def ce6_read_error_with_merged_write(bench):
    port = bench.ports[0]
    types = bench.regs
    for full, value in ((False, 0x88), (True, 0x89)):
        b = line(bench, 1 + int(full))
        original = memory_line(bench, b)
        bench.memory[0].line_latency[b // 64] = 100
        bench.memory[0].inject_read_error(b, axi.SLVERR)
        bench.model.disturb(0, "memory read error")
        bench.model.expect_read_error(b)
        start = bench.cycle()
        reader = port.start_read(b, 64, arid=1, partid=0)
        await bench.until(lambda: any(t.addr == b and t.ar_cycle >= start for t in bench.read_log), what="AR of B")
        await bench.cycles(10)
        data = fill(value) if full else fill(value)[:8]
        written = await port.write(b, data, awid=2, partid=0)
        await reader.wait()
        bench.expect(reader.data.resp == axi.SLVERR, f"read with a memory error got {reader.data.resp}")
        bench.expect(written.resp == axi.OKAY, f"merged write got {written.resp}")
        bench.model.clear_expectation(b)
        await bench.wait_quiet()
        if full:
            entry = bench.backdoor.find(b)
            bench.expect(entry is not None and entry.dirty, "whole-line merge not installed dirty")
            reads = len(bench.memory_reads)
            result = await port.read(b, 64, arid=1, partid=0)
            bench.expect(result.data == fill(value) and len(bench.memory_reads) == reads,
                         "installed line does not hit with 0x89")
        else:
            bench.expect(memory_line(bench, b) == fill(value)[:8] + original[8:],
                         "memory does not hold D(B) with word 0 written")
            result = await port.read(b, 64, arid=1, partid=0)
            bench.expect(result.data == fill(value)[:8] + original[8:], "later read of B differs")
        await bench.expect_log(types.ERR_MEM_READ, slice_index=0, addr=b)
        await bench.expect_log_empty()


@cocotb.test()
async def test_ce6_read_error_with_merged_write(dut):
    await run(dut, ce6_read_error_with_merged_write, budget=30000)


# CE7
async def ce7_pinned_copies_fill_queue_full(bench):
    port = bench.ports[0]
    memory = bench.memory[0]
    memory.hold_writes(True)
    memory.set_latency(read=(20, 20))
    values = {}
    for k in range(32):
        addr = 0x20_0000_0000 + 64 * k
        values[addr] = fill(0xE0 + k % 16)
        await port.write(addr, values[addr], awid=1, partid=0, stash=True)
    others = [port.start_read(0x30_0000_0000 + 64 * j, 64, arid=2, partid=0) for j in range(8)]
    mine = [port.start_read(addr, 64, arid=3, partid=0) for addr in values]
    await bench.cycles(500)
    memory.hold_writes(False)
    release = bench.cycle()
    for event in others + mine:
        await event.wait()
    bench.expect(bench.cycle() - release <= 20000, "reads did not finish within 20,000 cycles")
    for event, addr in zip(mine, values):
        bench.expect(event.data.data == values[addr], f"read of {addr:#x} lost its stash write")


@cocotb.test()
async def test_ce7_pinned_copies_fill_queue_full(dut):
    await run(dut, ce7_pinned_copies_fill_queue_full, budget=40000)


# CE8
async def ce8_failed_check_blocks_same_id(bench):
    port = bench.ports[0]
    for gap in range(0, 7):
        a = line(bench, gap)
        await port.read(a, 64, arid=1, partid=0)
        await bench.wait_quiet()
        bench.backdoor.flip_data(a, [0, 9], word=0)
        bench.model.disturb(0, "uncorrectable word")
        first, second = await same_id_pair(bench, fill(0x99)[:8], 0, fill(0xAA), a, gap, awid=4)
        await first.wait()
        await second.wait()
        bench.expect(first.data.resp == axi.OKAY and second.data.resp == axi.OKAY, f"gap {gap}: B not OKAY")
        result = await port.read(a, 64, arid=1, partid=0)
        bench.expect(result.data == fill(0xAA), f"gap {gap}: A does not read 0xAA")


@cocotb.test()
async def test_ce8_failed_check_blocks_same_id(dut):
    await run(dut, ce8_failed_check_blocks_same_id, budget=30000)


# CE9
async def ce9_invalidate_spares_dirty_line(bench):
    port = bench.ports[0]
    for gap in range(0, 7):
        b = line(bench, 1 + gap)
        await port.read(b, 64, arid=1, partid=0)
        await bench.wait_quiet()
        bench.backdoor.flip_data(b, [5, 50], word=1)
        bench.model.disturb(0, "uncorrectable word")
        start = bench.cycle()
        reader = port.start_read(b, 64, arid=1, partid=0)
        await bench.until(lambda: any(t.addr == b and t.ar_cycle >= start for t in bench.read_log), what="AR of B")
        await bench.cycles(gap)
        written = await port.write(b, fill(0xBB), awid=2, partid=0)
        await reader.wait()
        bench.expect(reader.data.resp == axi.OKAY and written.resp == axi.OKAY, f"gap {gap}: not OKAY")
        result = await port.read(b, 64, arid=1, partid=0)
        bench.expect(result.data == fill(0xBB), f"gap {gap}: B does not read 0xBB after the write")


@cocotb.test()
async def test_ce9_invalidate_spares_dirty_line(dut):
    await run(dut, ce9_invalidate_spares_dirty_line, budget=30000)


# CE10
async def ce10_lookup_while_check_pending(bench):
    port = bench.ports[0]
    for gap in range(0, 7):
        a = line(bench, gap)
        await port.read(a, 64, arid=1, partid=1)
        await bench.wait_quiet()
        bench.backdoor.flip_data(a, [2, 11], word=0)
        bench.model.disturb(0, "uncorrectable word")
        start = bench.cycle()
        first = port.start_write(a, fill(0xCC)[:8], awid=1, partid=1)
        await bench.until(lambda: write_data_done(bench, a, start), what="last W beat of the partial write")
        await bench.cycles(gap)
        second = port.start_write(a, fill(0xDD), awid=2, partid=1)
        await first.wait()
        await second.wait()
        bench.expect(first.data.resp == axi.OKAY and second.data.resp == axi.OKAY, f"gap {gap}: B not OKAY")
        allowed = (fill(0xDD), fill(0xCC)[:8] + fill(0xDD)[8:])
        seen = []
        for _ in range(2):
            result = await port.read(a, 64, arid=1, partid=1)
            seen.append(result.data)
        bench.expect(seen[0] in allowed and seen[0] == seen[1], f"gap {gap}: A reads {seen[0][:9].hex()}...")


@cocotb.test()
async def test_ce10_lookup_while_check_pending(dut):
    await run(dut, ce10_lookup_while_check_pending, budget=30000)


# Maintenance and stash race cases of the protocol models
def one_line(op, addr):
    from dv.model.llc_model import MaintCommand, SCOPE_RANGE
    return MaintCommand(op, SCOPE_RANGE, lo=addr, hi=addr)


def walk_limit(bench, lines=1):
    return 16 * bench.variant.sets + 16 * lines + 2000


async def clean_after_merged_write(bench, op):
    from dv.env import maintenance as mt
    port = bench.ports[0]
    b = line(bench, 1, 900)
    bench.memory[0].line_latency[b // 64] = 300
    occupancy = await bench.apb.counter(0, 0, "OCCUPANCY")
    reading = port.start_read(b, 64, arid=1, partid=0)
    await bench.cycles(20)
    written = await port.write(b, fill(0x44)[:8], awid=2, partid=0)
    bench.expect(written.resp == axi.OKAY, f"merged write got {written.resp}")
    maint_run = await mt.start(bench, one_line(op, b), exact=False)
    await mt.wait_done(bench, maint_run, walk_limit(bench))
    mt.check_done(bench, maint_run, quiet=False)
    await reading.wait()
    fetched = memory_read_of(bench, b)
    bench.expect(fetched is not None and fetched.get("last_r_cycle", 1 << 60) < maint_run.done_cycle,
                 "MAINT_DONE came before the fill retired")
    bench.expect(memory_line(bench, b)[:8] == fill(0x44)[:8], "memory lacks the merged word at MAINT_DONE")
    bench.expect(reading.data.data[:8] == fill(0x44)[:8], "the read misses the merged word")
    bench.expect(bench.backdoor.find(b) is None, "B installed while the command ran")
    after = await bench.apb.counter(0, 0, "OCCUPANCY")
    bench.expect(after == occupancy, f"OCCUPANCY {occupancy} -> {after}, B must not be installed")


async def ce11_clean_after_merged_write(bench):
    await clean_after_merged_write(bench, 1)


@cocotb.test()
async def test_ce11_clean_after_merged_write(dut):
    await run(dut, ce11_clean_after_merged_write, budget=60000)


async def ce12_flush_waits_for_merged_fill(bench):
    await clean_after_merged_write(bench, 3)


@cocotb.test()
async def test_ce12_flush_waits_for_merged_fill(dut):
    await run(dut, ce12_flush_waits_for_merged_fill, budget=60000)


async def ce13_clean_waits_for_write_through(bench):
    from dv.env import maintenance as mt
    port = bench.ports[0]
    b = line(bench, 1, 901)
    bench.memory[0].set_latency(write=(500, 500))
    written = await port.write(b, fill(0x66)[:8], awid=1, partid=0)
    bench.expect(written.resp == axi.OKAY, f"write-through got {written.resp}")
    maint_run = await mt.start(bench, one_line(1, b), exact=False)
    await mt.wait_done(bench, maint_run, walk_limit(bench) + 500)
    through = [w for w in bench.memory_writes if w["addr"] == b]
    bench.expect(len(through) == 1, f"{len(through)} memory writes of B")
    if through:
        bench.expect(maint_run.done_cycle >= through[0]["cycle"] + 500,
                     f"MAINT_DONE at {maint_run.done_cycle}, before memory's B for the write-through "
                     f"(AW at {through[0]['cycle']}, B 500 cycles later)")
    bench.expect(memory_line(bench, b)[:8] == fill(0x66)[:8], "memory lacks the write-through")
    bench.memory[0].set_latency()


@cocotb.test()
async def test_ce13_clean_waits_for_write_through(dut):
    await run(dut, ce13_clean_waits_for_write_through, budget=60000)


async def ce14_invalidate_blocks_allocation(bench):
    from dv.env import maintenance as mt
    port = bench.ports[0]
    for step, delay in enumerate(range(10, 101, 10)):
        a = line(bench, 40 + step, 1)
        b = line(bench, 20 + step, 0)
        await port.read(b, 64, arid=3, partid=0)
        await bench.wait_quiet()
        bench.memory[0].set_latency(write=(400, 400))
        await port.write(a, fill(0x11)[:8], awid=1, partid=0)
        maint_run = await mt.start(bench, one_line(2, b), exact=False, loss_lines=[b])
        await bench.wait_until(maint_run.go_cycle + delay)
        written = await port.write(b, fill(0x55), awid=2, partid=0)
        bench.expect(written.resp == axi.OKAY, f"delay {delay}: write of B got {written.resp}")
        await mt.wait_done(bench, maint_run, walk_limit(bench) + 400)
        mt.check_done(bench, maint_run, quiet=False)
        bench.expect(bench.backdoor.find(b) is None, f"delay {delay}: B valid at MAINT_DONE")
        bench.memory[0].set_latency()
        await bench.wait_quiet()
        bench.expect(memory_line(bench, b) == fill(0x55), f"delay {delay}: the write of B is not in memory")
        result = await port.read(b, 64, arid=3, partid=0)
        bench.expect(result.data == fill(0x55), f"delay {delay}: B does not read 0x55")


@cocotb.test()
async def test_ce14_invalidate_blocks_allocation(dut):
    await run(dut, ce14_invalidate_blocks_allocation, budget=10 * (16 * 2048 + 3000) + 20000)


async def ce15_walk_without_writeback_entry(bench):
    from dv.env import maintenance as mt
    port = bench.ports[0]
    memory = bench.memory[0]
    b = line(bench, 1, 902)
    await port.write(b, fill(0x77), awid=1, partid=0)
    await bench.wait_quiet()
    memory.hold_writes(True)
    events = [port.start_write(0x10_0000_0000 + 64 * k, fill(0x70 + k % 8)[:8], awid=7, partid=0)
              for k in range(32)]
    await bench.until(lambda: len([t for t in bench.monitor.aw_log if t.awid == 7]) >= 32, limit=4000,
                      what="AW of the 32 write-throughs")
    await bench.cycles(50)
    maint_run = await mt.start(bench, one_line(1, b), exact=False)
    await bench.cycles(1000)
    released = bench.cycle()
    memory.hold_writes(False)
    await mt.wait_done(bench, maint_run, walk_limit(bench) + 1000)
    for event in events:
        await event.wait()
    bench.expect(maint_run.done_cycle > released, "MAINT_DONE before memory took writes again")
    writes = [w for w in bench.memory_writes if w["addr"] == b]
    bench.expect(len(writes) == 1, f"B written to memory {len(writes)} times")
    bench.expect(memory_line(bench, b) == fill(0x77), "memory does not hold 0x77 for B")
    entry = bench.backdoor.find(b)
    bench.expect(entry is not None and not entry.dirty, f"B after the clean: {entry}")


@cocotb.test()
async def test_ce15_walk_without_writeback_entry(dut):
    await run(dut, ce15_walk_without_writeback_entry, budget=60000)


async def ce16_invalidate_drops_dirty_line(bench):
    from dv.env import maintenance as mt
    port = bench.ports[0]
    b = line(bench, 1, 903)
    original = memory_line(bench, b)
    await port.write(b, fill(0x88), awid=1, partid=0)
    await bench.wait_quiet()
    await bench.wait_idle([0])
    occupancy = await bench.apb.counter(0, 0, "OCCUPANCY")
    maint_run = await mt.start(bench, one_line(2, b), exact=False)
    await mt.wait_done(bench, maint_run, walk_limit(bench))
    mt.check_done(bench, maint_run)
    bench.expect(not [w for w in bench.memory_writes if w["addr"] == b], "the invalidate wrote B to memory")
    after = await bench.apb.counter(0, 0, "OCCUPANCY")
    bench.expect(after == occupancy - 1, f"OCCUPANCY {occupancy} -> {after}, expected one less")
    result = await port.read(b, 64, arid=1, partid=0)
    bench.expect(result.data == original, "B does not read D(B) after the invalidate")


@cocotb.test()
async def test_ce16_invalidate_drops_dirty_line(dut):
    await run(dut, ce16_invalidate_drops_dirty_line, budget=60000)


async def ce17_stash_marks_two_reads(bench):
    port = bench.ports[0]
    await configure(bench, p1=dict(stash_quota=2))
    for gap in range(0, 7):
        set_index = 910 + gap
        a, b = line(bench, 0, set_index), line(bench, 1, set_index)
        await port.write(a, fill(0xA1), awid=1, partid=1, stash=True)
        await port.write(b, fill(0xB1), awid=1, partid=1, stash=True)
        hits = await bench.apb.counter(0, 1, "STASH_HIT")
        unread = await bench.apb.counter(0, 1, "STASH_UNREAD")
        read_b = port.start_read(b, 64, arid=1, partid=1)
        await bench.until(lambda: any(t.addr == b for t in bench.read_log[-2:]), what="AR of B")
        await bench.cycles(gap)
        read_a = port.start_read(a, 64, arid=2, partid=1)
        await read_b.wait()
        await read_a.wait()
        bench.expect(read_a.data.data == fill(0xA1) and read_b.data.data == fill(0xB1),
                     f"gap {gap}: stashed data not returned")
        await bench.wait_quiet()
        grown = await bench.apb.counter(0, 1, "STASH_HIT") - hits
        bench.expect(grown == 2, f"gap {gap}: STASH_HIT grew by {grown}, expected 2")
        for k in range(2, 18):
            await port.read(line(bench, k, set_index), 64, arid=3, partid=1)
        await bench.wait_quiet()
        later = await bench.apb.counter(0, 1, "STASH_UNREAD")
        bench.expect(later == unread, f"gap {gap}: STASH_UNREAD {unread} -> {later} for lines that were read")


@cocotb.test()
async def test_ce17_stash_marks_two_reads(dut):
    await run(dut, ce17_stash_marks_two_reads, budget=60000)
