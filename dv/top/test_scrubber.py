"""Background scrubber: errors planted through the backdoor and found within one pass."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import run  # noqa: E402
from dv.model import axi  # noqa: E402
from dv.model.llc_model import OP_CLEAN_INVAL, SCOPE_RANGE, MaintCommand  # noqa: E402

# Long enough that a pass takes far longer than the test needs, so a bad line
# that stays is not found a second time
INTERVAL = 64


def report(bench, text):
    bench.log.info(text)
    print(text)



async def drain_log(bench):
    entries = []
    while (entry := await bench.pop_log()) is not None:
        entries.append(entry)
    return entries


def find_entry(entries, kind, slice_index, addr):
    for entry in entries:
        if entry["type"] == kind and entry["slice"] == slice_index and entry["addr"] == addr:
            return entry
    return None


async def scrub_correctable(bench):
    r = bench.regs
    owners = {0: 4, 1: 6}
    lines = {}
    for s in bench.slices:
        port = bench.ports[s]
        lines[s] = [bench.address(s, 1 + k, 0) for k in range(4)]
        for k, addr in enumerate(lines[s]):
            if k % 2:
                await port.write(addr, bench.random_bytes(64), awid=1, partid=owners[s])
            else:
                await port.read(addr, 64, arid=1, partid=owners[s])
    await bench.wait_quiet()

    # one tag bit in lines 0 and 1, one data bit in two words of lines 2 and 3
    originals = {}
    for s in bench.slices:
        a, b, c, d = lines[s]
        for addr in (a, b):
            originals[(addr, "tag")] = bench.backdoor.tag_codeword(addr)
            bench.backdoor.flip_tag(addr, [5])
            coverage.sample_ecc("tag_correctable")
        for addr in (c, d):
            for word in (1, 6):
                originals[(addr, word)] = bench.backdoor.data_codeword(addr, word)
                bench.backdoor.flip_data(addr, [20 + word], word=word)
            coverage.sample_ecc("data_correctable")
    expected = 4 * len(bench.slices)

    await mt.set_scrub_interval(bench, INTERVAL)
    took = await mt.wait_log_entries(bench, expected, mt.scrub_bound(bench, INTERVAL))
    await mt.set_scrub_interval(bench, 0)
    await bench.cycles(4 * INTERVAL)
    entries = await drain_log(bench)
    report(bench, f"scrubber: {len(entries)} log entries {took} cycles after it started "
                  f"(one pass at most {mt.scrub_bound(bench, INTERVAL)})")
    bench.expect(len(entries) == expected, f"{len(entries)} log entries, expected {expected}: {entries}")
    for s in bench.slices:
        for addr in lines[s][:2]:
            entry = find_entry(entries, r.ERR_TAG_CORR, s, addr)
            way = bench.backdoor.find(addr).way
            bench.expect(entry is not None and entry["partid"] == owners[s] and entry["way"] == way,
                         f"slice {s} line {addr:#x}: TAG_CORR entry {entry}, owner {owners[s]} way {way}")
            bench.expect(bench.backdoor.tag_codeword(addr) == originals[(addr, "tag")],
                         f"slice {s} line {addr:#x}: tag entry not written back corrected")
        for addr in lines[s][2:]:
            entry = find_entry(entries, r.ERR_DATA_CORR, s, addr)
            way = bench.backdoor.find(addr).way
            bench.expect(entry is not None and entry["partid"] == owners[s] and entry["way"] == way,
                         f"slice {s} line {addr:#x}: DATA_CORR entry {entry}, owner {owners[s]} way {way}")
            for word in (1, 6):
                bench.expect(bench.backdoor.data_codeword(addr, word) == originals[(addr, word)],
                             f"slice {s} line {addr:#x} word {word}: not written back corrected")
    for s in bench.slices:
        for addr in lines[s]:
            result = await bench.ports[s].read(addr, 64, arid=2, partid=owners[s])
            bench.expect(result.resp == axi.OKAY, f"read of {addr:#x} after the scrub got {result.resp}")
    await bench.expect_log_empty()


@cocotb.test()
async def test_scrub_correctable(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, scrub_correctable, budget=sets * 128 + 30000, slices=(0, 1))


async def scrub_uncorrectable(bench):
    r = bench.regs
    v = bench.variant
    port = bench.ports[0]
    owner = 5
    clean = bench.address(0, 1, 0)
    dirty = bench.address(0, 2, 0)
    tagged = bench.address(0, 3, 0)
    await port.read(clean, 64, arid=1, partid=owner)
    await port.write(dirty, bench.random_bytes(64), awid=1, partid=owner)
    await port.read(tagged, 64, arid=1, partid=owner)
    await bench.wait_quiet()
    before = await bench.apb.counter(0, owner, "OCCUPANCY")

    # two bits in a word of each line, two bits in a tag entry
    clean_way = bench.backdoor.flip_data(clean, [3, 30], word=4).way
    dirty_way = bench.backdoor.flip_data(dirty, [8, 61], word=2).way
    tag_way = bench.backdoor.flip_tag(tagged, [2, 9]).way
    for kind in ("data_uncorrectable_clean", "data_uncorrectable_dirty", "tag_uncorrectable"):
        coverage.sample_ecc(kind)
    bench.model.disturb(0, "uncorrectable errors for the scrubber")

    await mt.set_scrub_interval(bench, INTERVAL)
    took = await mt.wait_log_entries(bench, 3, mt.scrub_bound(bench, INTERVAL))
    await mt.set_scrub_interval(bench, 0)
    entries = await drain_log(bench)
    report(bench, f"scrubber: {[e['type'] for e in entries]} {took} cycles after it started")
    bench.expect(len(entries) == 3, f"{len(entries)} log entries, expected 3: {entries}")

    entry = find_entry(entries, r.ERR_DATA_CLEAN, 0, clean)
    bench.expect(entry is not None and entry["partid"] == owner and entry["way"] == clean_way,
                 f"DATA_CLEAN entry {entry}")
    bench.expect(bench.backdoor.find(clean) is None, "clean line with a bad word still valid")
    entry = find_entry(entries, r.ERR_DATA_DIRTY, 0, dirty)
    bench.expect(entry is not None and entry["partid"] == owner and entry["way"] == dirty_way,
                 f"DATA_DIRTY entry {entry}")
    bench.expect(bench.backdoor.find(dirty) is not None, "dirty line with a bad word was dropped")
    set_only = v.set_of(tagged) << 6
    entry = find_entry(entries, r.ERR_TAG_FATAL, 0, set_only)
    bench.expect(entry is not None and entry["partid"] == 0 and entry["way"] == tag_way,
                 f"TAG_FATAL entry {entry}, expected ADDR {set_only:#x}, PARTID 0, way {tag_way}")
    bench.expect(bench.backdoor.find(tagged) is None, "way with a bad tag still valid")

    # the clean line leaves OCCUPANCY, the lost tag's line stays counted
    await bench.wait_idle([0])
    after = await bench.apb.counter(0, owner, "OCCUPANCY")
    bench.expect(after == before - 1, f"OCCUPANCY {before} -> {after}, only the clean line leaves it")
    bench.occupancy_offset[(0, owner)] = 1

    # the clean line comes back from memory, the dirty one fails, then leaves with poison
    reads = len(bench.memory_reads)
    result = await port.read(clean, 64, arid=2, partid=owner)
    bench.expect(result.resp == axi.OKAY and len(bench.memory_reads) == reads + 1,
                 "clean line not fetched again after the scrubber dropped it")
    bench.model.expect_read_error(dirty)
    result = await port.read(dirty, 64, arid=2, partid=owner)
    bench.expect(result.resp == axi.SLVERR, f"read of the dirty line with a bad word got {result.resp}")
    await bench.wait_quiet()
    await bench.expect_log(r.ERR_DATA_DIRTY, slice_index=0, addr=dirty, partid=owner)

    evictor_set = v.set_of(dirty)
    others = [bench.address(0, evictor_set, k) for k in range(1, 16)]
    for addr in others:
        await port.read(addr, 64, arid=3, partid=owner)
    for addr in others:
        await port.read(addr, 8, arid=3, partid=owner)
    await bench.wait_quiet()
    await port.read(bench.address(0, evictor_set, 16), 64, arid=3, partid=owner)
    await bench.wait_quiet()
    writebacks = [w for w in bench.memory_writes if w["addr"] == dirty]
    wanted = [0] * v.beats
    wanted[2 // v.words_per_beat] = 1 << (2 % v.words_per_beat)
    bench.expect(len(writebacks) == 1 and writebacks[0]["wuser"] == wanted,
                 f"eviction of the bad dirty line: {writebacks}, expected poison {wanted}")
    await bench.expect_log(r.ERR_VICTIM, slice_index=0, addr=dirty, partid=owner, way=dirty_way)
    await bench.expect_log_empty()
    bench.model.expect_read_error(dirty)
    await port.read(dirty, 64, arid=4, partid=owner)
    await bench.wait_quiet()
    await bench.expect_log(r.ERR_MEM_POISON, slice_index=0, addr=dirty, partid=owner)

    # a maintenance writeback of a dirty line with a bad word carries poison too
    flushed = bench.address(0, 6, 0)
    await port.write(flushed, bench.random_bytes(64), awid=5, partid=owner)
    await bench.wait_quiet()
    flushed_way = bench.backdoor.flip_data(flushed, [1, 2], word=7).way
    command = MaintCommand(OP_CLEAN_INVAL, SCOPE_RANGE, lo=flushed, hi=flushed)
    maint_run = await mt.start(bench, command, exact=False)
    await mt.wait_done(bench, maint_run, command.walk_bound(v, 1) + mt.APB_SLACK)
    writebacks = [w for w in bench.memory_writes if w["addr"] == flushed]
    wanted = [0] * v.beats
    wanted[7 // v.words_per_beat] = 1 << (7 % v.words_per_beat)
    bench.expect(len(writebacks) == 1 and writebacks[0]["wuser"] == wanted,
                 f"clean and invalidate of the bad dirty line: {writebacks}, expected poison {wanted}")
    await bench.expect_log(r.ERR_VICTIM, slice_index=0, addr=flushed, partid=owner, way=flushed_way)
    await bench.expect_log_empty()
    bench.model.expect_read_error(flushed)
    await port.read(flushed, 64, arid=4, partid=owner)


@cocotb.test()
async def test_scrub_uncorrectable(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, scrub_uncorrectable, budget=sets * 128 + 40000)


async def scrub_beside_bank_traffic(bench):
    partids = (1, 2)
    for s in bench.slices:
        bench.memory[s].set_latency(read=(20, 60), write=(10, 40))
    await mt.populate_bank_sets(bench, partids)

    # one data bit in the band lines of sets 4 and 5, which only the scrubber reads
    planted = {}
    for s in bench.slices:
        for set_index in (4, 5):
            addr = bench.address(s, set_index, 0)
            original = bench.backdoor.data_codeword(addr, 3)
            way = bench.backdoor.flip_data(addr, [11], word=3).way
            planted[(s, addr)] = (partids[set_index % len(partids)], way, original)
        coverage.sample_ecc("data_correctable")

    # the scrubber resumes where it stopped, so each interval meets later sets
    for interval in (1, 7, 30, 64):
        stop = []
        workers = mt.start_bank_traffic(bench, partids, stop)
        await mt.set_scrub_interval(bench, interval)
        await bench.cycles(1500)
        stop.append(True)
        for worker in workers:
            await worker
        await mt.set_scrub_interval(bench, 0)
        await bench.wait_quiet()
        report(bench, f"scrub interval {interval}: {bench.model.scoreboard.reads_checked} reads checked so far")

    # The scrubber ran only beside the traffic, so it must have found every planted word
    r = bench.regs
    entries = await drain_log(bench)
    report(bench, f"scrubber beside traffic: {len(entries)} log entries for {len(planted)} planted words")
    bench.expect(len(entries) == len(planted), f"{len(entries)} log entries, expected {len(planted)}: {entries}")
    for (s, addr), (owner, way, original) in planted.items():
        entry = find_entry(entries, r.ERR_DATA_CORR, s, addr)
        bench.expect(entry is not None and entry["partid"] == owner and entry["way"] == way,
                     f"slice {s} line {addr:#x}: DATA_CORR entry {entry}, owner {owner} way {way}")
        bench.expect(bench.backdoor.data_codeword(addr, 3) == original,
                     f"slice {s} line {addr:#x}: word 3 not written back corrected")
    await mt.read_back(bench)
    await bench.expect_log_empty()


@cocotb.test()
async def test_scrub_beside_bank_traffic(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, scrub_beside_bank_traffic, budget=20 * sets + 20000, slices=(0, 1))
