"""Stash writes: allocation within the quota, fallback, hits, unread evictions and flushes."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import run  # noqa: E402
from dv.model import axi  # noqa: E402
from dv.model.llc_model import OP_INVAL, SCOPE_RANGE, MaintCommand  # noqa: E402


def report(bench, text):
    bench.log.info(text)
    print(text)


async def set_config(bench, epoch=64, **partids):
    await bench.set_epoch(epoch)
    for key, fields in partids.items():
        await bench.configure(int(key[1:]), **fields)
    status = await bench.commit()
    bench.expect(status & bench.regs.COMMIT_APPLIED, f"configuration not applied, COMMIT {status:#x}")


def marked(bench, addr):
    entry = bench.backdoor.find(addr)
    return entry is not None and entry.stashed


async def settle(bench, slice_index):
    """The tag array matches the requests only once the slice reads IDLE
    (the interface document, Counters), so every backdoor look waits for it."""
    await bench.wait_quiet()
    await bench.wait_idle([slice_index])


async def counters(bench, slice_index, partid):
    names = ("STASH_HIT", "STASH_UNREAD", "STASH_FALLBACK", "STASH_OCC", "BYPASS")
    return {name: await bench.apb.counter(slice_index, partid, name) for name in names}


def expect_counters(bench, seen, slice_index, partid, where):
    exact = bench.model.exact[slice_index]
    for name, value in seen.items():
        wanted = exact.stash_occupancy(partid) if name == "STASH_OCC" else exact.counter(partid, name)
        bench.expect(value == wanted, f"{where}: slice {slice_index} PARTID {partid} {name} {value}, "
                                      f"model {wanted}")


async def stash_quota_and_fallback(bench):
    tenant, reader = 2, 5
    quota = 3
    bench.stash_used = True
    await set_config(bench, p2=dict(stash_quota=quota))

    for s in bench.slices:
        port = bench.ports[s]
        lines = [bench.address(s, 40 + k, 0) for k in range(quota + 2)]

        # up to the quota the lines are installed dirty and marked
        for addr in lines[:quota]:
            await port.write(addr, bench.random_bytes(64), awid=1, partid=tenant, stash=True)
        await settle(bench, s)
        for addr in lines[:quota]:
            entry = bench.backdoor.find(addr)
            bench.expect(entry is not None and entry.dirty and entry.stashed,
                         f"slice {s}: stash write within the quota gave {entry}")

        # at the quota a whole line falls back to memory, as does a partial miss
        writes = len(bench.memory_writes)
        await port.write(lines[quota], bench.random_bytes(64), awid=1, partid=tenant, stash=True)
        await port.write(lines[quota + 1] + 8, bench.random_bytes(8), awid=1, partid=tenant, stash=True)
        await settle(bench, s)
        through = [w for w in bench.memory_writes[writes:] if w["addr"] in lines[quota:]]
        bench.expect(len(through) == 2 and all(w["partid"] == tenant for w in through),
                     f"slice {s}: fallback writes to memory {through}")
        bench.expect(bench.backdoor.find(lines[quota]) is None, f"slice {s}: stash write over the quota installed")
        expect_counters(bench, await counters(bench, s, tenant), s, tenant, "at the quota")

        # hits: a write leaves the mark, a read (of any PARTID) clears it and counts for the owner
        await port.write(lines[0] + 16, bench.random_bytes(16), awid=1, partid=tenant, stash=True)
        await settle(bench, s)
        bench.expect(marked(bench, lines[0]), f"slice {s}: a write hit cleared the mark")
        await port.read(lines[0], 64, arid=2, partid=reader)
        await settle(bench, s)
        bench.expect(not marked(bench, lines[0]), f"slice {s}: a read hit left the mark")
        await port.read(lines[0], 64, arid=2, partid=reader)
        expect_counters(bench, await counters(bench, s, tenant), s, tenant, "after hits")

        # below the quota again, a new line is stashed
        fresh = bench.address(s, 60, 0)
        await port.write(fresh, bench.random_bytes(64), awid=1, partid=tenant, stash=True)
        await settle(bench, s)
        bench.expect(marked(bench, fresh), f"slice {s}: no mark below the quota after a read freed one")

        # a stash write to an unmarked resident line stays unmarked
        plain = bench.address(s, 61, 0)
        await port.write(plain, bench.random_bytes(64), awid=1, partid=tenant)
        await port.write(plain, bench.random_bytes(64), awid=1, partid=tenant, stash=True)
        await settle(bench, s)
        bench.expect(not marked(bench, plain), f"slice {s}: a stash write hit marked a resident line")
    await bench.check_occupancy()

    # lowering the quota below the stash occupancy keeps the marks and stops new ones
    await set_config(bench, p2=dict(stash_quota=1))
    for s in bench.slices:
        await bench.ports[s].write(bench.address(s, 62, 0), bench.random_bytes(64), awid=1, partid=tenant,
                                   stash=True)
        await settle(bench, s)
        bench.expect(not marked(bench, bench.address(s, 62, 0)), f"slice {s}: stashed above a lowered quota")
    await bench.check_occupancy()

    # a stash write into a pending fetch merges and the line installs unmarked
    port = bench.ports[0]
    slow = bench.address(0, 70, 0)
    bench.memory[0].line_latency[slow // 64] = 200
    await set_config(bench, p2=dict(stash_quota=8))
    reading = port.start_read(slow, 64, arid=3, partid=tenant)
    await bench.cycles(40)
    data = bench.random_bytes(64)
    written = await port.write(slow, data, awid=4, partid=tenant, stash=True)
    bench.expect(written.resp == axi.OKAY, f"stash write merged into a fetch got {written.resp}")
    await reading.wait()
    await bench.wait_quiet()
    entry = bench.backdoor.find(slow)
    bench.expect(entry is not None and not entry.stashed, f"merged stash write installed as {entry}")
    result = await port.read(slow, 64, arid=3, partid=tenant)
    bench.expect(result.data == data, "merged stash data lost")
    for s in bench.slices:
        for line in sorted(bench.model.ownership.lines[s]):
            await bench.ports[s].read(line * 64, 64, arid=5, partid=reader)


@cocotb.test()
async def test_stash_quota_and_fallback(dut):
    await run(dut, stash_quota_and_fallback, budget=40000, slices=(0, 1))


async def stash_unread_counts(bench):
    port = bench.ports[0]
    tenant = 3
    bench.stash_used = True
    await set_config(bench, p3=dict(stash_quota=40))

    # marked lines replaced by the tenant's own fills: one set full of its lines,
    # four of them stashed and never read, then misses recycle them
    set_index = 150
    for k in range(16):
        addr = bench.address(0, set_index, k)
        if k < 4:
            await port.write(addr, bench.random_bytes(64), awid=1, partid=tenant, stash=True)
        else:
            await port.read(addr, 64, arid=1, partid=tenant)
    for k in range(4, 16):
        await port.read(bench.address(0, set_index, k), 8, arid=1, partid=tenant)
    for k in range(4):
        await port.read(bench.address(0, set_index, 16 + k), 64, arid=2, partid=tenant)
    await bench.wait_quiet()
    expect_counters(bench, await counters(bench, 0, tenant), 0, tenant, "after evictions")
    unread = await bench.apb.counter(0, tenant, "STASH_UNREAD")
    bench.expect(unread == 4, f"STASH_UNREAD {unread} after four marked lines were replaced unread")

    # marked lines dropped by an invalidate, which also discards their data
    lines = [bench.address(0, 160 + k, 0) for k in range(3)]
    for addr in lines:
        await port.write(addr, bench.random_bytes(64), awid=1, partid=tenant, stash=True)
    await port.read(lines[1], 64, arid=2, partid=tenant)
    command = MaintCommand(OP_INVAL, SCOPE_RANGE, lo=lines[0], hi=lines[-1])
    await mt.maintain(bench, command)
    expect_counters(bench, await counters(bench, 0, tenant), 0, tenant, "after an invalidate")
    await bench.check_occupancy()
    for addr in lines:
        result = await port.read(addr, 64, arid=3, partid=tenant)
        bench.expect(result.data == bytes(bench.store.line(addr // 64)),
                     f"line {addr:#x} after the invalidate differs from memory")


@cocotb.test()
async def test_stash_unread_counts(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, stash_unread_counts, budget=16 * sets + 30000)


async def stash_across_flush(bench):
    tenant = 7
    bench.stash_used = True
    await set_config(bench, p7=dict(stash_quota=4))

    # four stashed lines per slice, two of them read
    lines = []
    for s in bench.slices:
        for k in range(4):
            addr = bench.address(s, 200 + k, 0)
            await bench.ports[s].write(addr, bench.random_bytes(64), awid=1, partid=tenant, stash=True)
            lines.append(addr)
        for k in range(2):
            await bench.ports[s].read(bench.address(s, 200 + k, 0), 64, arid=1, partid=tenant)
    await bench.check_occupancy()

    # a stash write of the tenant while the flush runs is not installed
    command = mt.flush_partid(tenant)
    maint_run = await mt.start(bench, command, exact=False)
    late = bench.address(0, 210, 0)
    late_data = bench.random_bytes(64)
    written = await bench.ports[0].write(late, late_data, awid=2, partid=tenant, stash=True)
    bench.expect(written.resp == axi.OKAY, f"stash write during the flush got {written.resp}")
    await mt.wait_done(bench, maint_run, command.walk_bound(bench.variant, len(lines) // 2) + mt.APB_SLACK)
    mt.check_done(bench, maint_run, quiet=False)
    bench.expect(bench.backdoor.find(late) is None, "a stash write in scope installed during the flush")
    for problem in mt.memory_problems(bench, lines + [late], maint_run.go_cycle)[:4]:
        bench.expect(False, f"stash across a flush: {problem}")
    bench.expect(bytes(bench.store.line(late // 64)) == late_data, "the bypassed stash write is not in memory")
    for s in bench.slices:
        seen = await counters(bench, s, tenant)
        report(bench, f"slice {s} PARTID {tenant} after the flush: {seen}")
        bench.expect(seen["STASH_UNREAD"] == 2 and seen["STASH_HIT"] == 2 and seen["STASH_OCC"] == 0,
                     f"slice {s}: expected 2 unread, 2 hits, none stashed, got {seen}")
        bench.expect(seen["STASH_FALLBACK"] == 0, f"slice {s}: the bypass counted as a fallback")
    bypass = await bench.apb.counter(0, tenant, "BYPASS")
    bench.expect(bypass == 1, f"BYPASS {bypass} for the stash write that met the flush")
    for addr in lines + [late]:
        await bench.ports[bench.variant.slice_of(addr)].read(addr, 64, arid=3, partid=tenant)


@cocotb.test()
async def test_stash_across_flush(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, stash_across_flush, budget=16 * sets + 30000, slices=(0, 1))
