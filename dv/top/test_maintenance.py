"""Maintenance commands, teardown, flush races and forced reclaim."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import TestFailure, run  # noqa: E402
from dv.model import axi  # noqa: E402
from dv.model.llc_model import (OP_CLEAN, OP_CLEAN_INVAL, OP_INVAL, SCOPE_ALL,  # noqa: E402
                                SCOPE_PARTID, SCOPE_RANGE, SCOPE_WAY, MaintCommand, reclaim_bound)

OWNERS = (7, 3, 7, 5, 3, 7)
DIRTY = (True, True, False, True, False, False)
BACKGROUND = 9


def report(bench, text):
    bench.log.info(text)
    print(text)


def two_slices(dut):
    return (0, 1)


def some_slices(dut):
    return (0, 1, 2) if len(dut.s_axi_arvalid) == 8 else (0, 1, 2, 3)


async def set_config(bench, epoch=64, **partids):
    await bench.set_epoch(epoch)
    for key, fields in partids.items():
        await bench.configure(int(key[1:]), **fields)
    status = await bench.commit()
    bench.expect(status & bench.regs.COMMIT_APPLIED, f"configuration not applied, COMMIT {status:#x}")


async def populate(bench, slices, sets, owners=OWNERS, dirty=DIRTY):
    """Lines k = 0.. of each set, one request at a time: whole-line writes for the
    dirty ones, reads for the others, then a hit on line 0 of each set."""
    lines = []
    for s in slices:
        port = bench.ports[s]
        for set_index in sets:
            for k, partid in enumerate(owners):
                addr = bench.address(s, set_index, k)
                if dirty[k]:
                    await port.write(addr, bench.random_bytes(64), awid=1, partid=partid)
                else:
                    await port.read(addr, 64, arid=1, partid=partid)
                lines.append(addr)
            await port.read(bench.address(s, set_index, 0), 8, arid=2, partid=owners[0])
    await bench.wait_quiet()
    return lines


async def background(bench, slices, stop, sets=(900, 901, 902)):
    """One request at a time of a PARTID that no command here covers, in sets of
    its own, until stop is set."""
    count = 0
    while not stop:
        for s in slices:
            addr = bench.address(s, sets[count % len(sets)], 20 + count % 4)
            if count % 3 == 1:
                await bench.ports[s].write(addr, bench.random_bytes(64), awid=6, partid=BACKGROUND)
            else:
                await bench.ports[s].read(addr, 64, arid=6, partid=BACKGROUND)
            count += 1
    return count


async def check_unregulated(bench, slices, partids):
    for s in slices:
        exact = bench.model.exact[s]
        if not exact.enabled:
            return
        for partid in partids:
            value = await bench.apb.counter(s, partid, "UNREGULATED")
            wanted = exact.counter(partid, "UNREGULATED")
            bench.expect(value == wanted, f"slice {s} PARTID {partid}: UNREGULATED {value}, expected {wanted}")


def scope_command(bench, op, scope, sets):
    """The command of one scope over the lines of populate on slices 0 and 1."""
    if scope == SCOPE_RANGE:
        return MaintCommand(op, scope, lo=bench.address(0, sets[2], 0),
                            hi=bench.address(1, sets[1], 2))
    if scope == SCOPE_PARTID:
        return MaintCommand(op, scope, partid=7)
    if scope == SCOPE_WAY:
        return MaintCommand(op, scope, way=3)
    return MaintCommand(op, scope)


async def scopes(bench, op):
    slices = (0, 1)
    for round_index, scope in enumerate((SCOPE_RANGE, SCOPE_PARTID, SCOPE_WAY, SCOPE_ALL)):
        sets = [40 + 8 * round_index + j for j in range(3)]
        await populate(bench, slices, sets)
        command = scope_command(bench, op, scope, sets)

        # Range and PARTID commands run beside traffic that they do not cover. A
        # command over every line or a whole way runs alone, to hold the bound.
        stop = []
        traffic = None
        if scope in (SCOPE_RANGE, SCOPE_PARTID):
            traffic = cocotb.start_soon(background(bench, slices, stop))
        maint_run = await mt.maintain(bench, command,
                                      slack=0 if traffic is None else 4 * bench.variant.sets)
        stop.append(True)
        if traffic is not None:
            await traffic
        in_scope = maint_run.in_scope_at_go
        report(bench, f"{command}: {len(in_scope)} lines in scope, "
                      f"{sum(1 for e in in_scope if e.dirty)} dirty, "
                      f"{maint_run.done_cycle - maint_run.go_cycle} cycles to MAINT_DONE")
        bench.expect(in_scope, f"{command}: no line in scope, the round tests nothing")

        # owners of lines a clean leaves valid do not change
        if op == OP_CLEAN:
            before = {(e.slice_index, e.set_index, e.way): (e.owner, e.tag) for e in in_scope}
            after = {(e.slice_index, e.set_index, e.way): (e.owner, e.tag) for e in maint_run.at_done}
            changed = [key for key in before if after.get(key) != before[key]]
            bench.expect(not changed, f"{command}: lines moved or changed owner {changed[:3]}")
        await bench.check_occupancy()
        await check_unregulated(bench, slices, (3, 5, 7, BACKGROUND))

    # a range whose end is below its start covers no line
    if op == OP_CLEAN_INVAL:
        sets = [80, 81, 82]
        await populate(bench, slices, sets)
        command = MaintCommand(op, SCOPE_RANGE, lo=bench.address(1, 81, 3), hi=bench.address(0, 80, 0))
        maint_run = await mt.maintain(bench, command)
        bench.expect(len(maint_run.at_done) == len(maint_run.at_go),
                     f"empty range: {len(maint_run.at_go)} lines at GO, {len(maint_run.at_done)} at MAINT_DONE")
        await bench.check_occupancy()

    # every line read back against the model
    for s in slices:
        for line in sorted(bench.model.ownership.lines[s]):
            await bench.ports[s].read(line * 64, 64, arid=3, partid=0)


async def maint_clean(bench):
    await scopes(bench, OP_CLEAN)


async def maint_invalidate(bench):
    await scopes(bench, OP_INVAL)


async def maint_clean_invalidate(bench):
    await scopes(bench, OP_CLEAN_INVAL)


def scopes_budget(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    return 5 * (16 * sets + 16 * 64) + 60000


@cocotb.test()
async def test_maint_clean(dut):
    await run(dut, maint_clean, budget=scopes_budget(dut), slices=two_slices(dut))


@cocotb.test()
async def test_maint_invalidate(dut):
    await run(dut, maint_invalidate, budget=scopes_budget(dut), slices=two_slices(dut))


@cocotb.test()
async def test_maint_clean_invalidate(dut):
    await run(dut, maint_clean_invalidate, budget=scopes_budget(dut), slices=two_slices(dut))


async def maint_registers(bench):
    r = bench.regs
    v = bench.variant

    # fields are stored without GO, GO reads 0
    word = (3 << r.MAINT_OP_LSB) | (3 << r.MAINT_SCOPE_LSB) | (0x1F << r.MAINT_PARTID_LSB) | (0xF << r.MAINT_WAY_LSB)
    await bench.apb.write(r.MAINT_CMD, 0x7FFFFFFF)
    value = await bench.apb.read(r.MAINT_CMD)
    bench.expect(value == word, f"MAINT_CMD reads {value:#x} after writing 0x7fffffff, expected {word:#x}")
    for name, wanted in (("MAINT_ADDR_LO", 0xFFFFFFC0), ("MAINT_ADDR_HI", 0xFF), ("MAINT_END_LO", 0xFFFFFFC0),
                         ("MAINT_END_HI", 0xFF)):
        await bench.apb.write(getattr(r, name), 0xFFFFFFFF)
        value = await bench.apb.read(getattr(r, name))
        bench.expect(value == wanted, f"{name} reads {value:#x}, expected {wanted:#x}")
    status = await bench.apb.read(r.MAINT_STATUS)
    bench.expect(status == 0, f"MAINT_STATUS {status:#x} without a command")

    # OP 0 with GO is refused and changes nothing
    await bench.apb.write(r.MAINT_CMD, r.MAINT_GO | (1 << r.MAINT_SCOPE_LSB), error_expected=True)
    value = await bench.apb.read(r.MAINT_CMD)
    bench.expect(value == word, f"MAINT_CMD reads {value:#x} after a refused GO")
    status = await bench.apb.read(r.MAINT_STATUS)
    bench.expect(status == 0, f"MAINT_STATUS {status:#x} after a refused GO")

    # a second GO while BUSY is refused, and the later register writes wait for the next GO
    await bench.ports[0].write(bench.address(0, 12, 0), bench.random_bytes(64), awid=1, partid=2)
    await bench.wait_quiet()
    command = MaintCommand(OP_CLEAN, SCOPE_ALL)
    maint_run = await mt.start(bench, command)
    await bench.apb.write(r.MAINT_CMD, MaintCommand(OP_INVAL, SCOPE_ALL).cmd_word(r) | r.MAINT_GO,
                          error_expected=True)
    await bench.apb.write(r.MAINT_END_LO, 0)
    status = await bench.apb.read(r.STATUS)
    bench.expect(status & r.STATUS_MAINT_BUSY, f"STATUS {status:#x} lacks MAINT_BUSY while a command runs")
    await mt.wait_done(bench, maint_run, command.walk_bound(v, 1) + mt.APB_SLACK)
    mt.check_done(bench, maint_run)
    entry = bench.backdoor.find(bench.address(0, 12, 0))
    bench.expect(entry is not None and not entry.dirty, f"the refused invalidate acted, or the clean did not ({entry})")
    await bench.check_occupancy()

    # SCRUB_INTERVAL holds 24 bits and reads back at once
    await bench.apb.write(r.SCRUB_INTERVAL, 0xFFFFFFFF)
    value = await bench.apb.read(r.SCRUB_INTERVAL)
    bench.expect(value == 0x00FFFFFF, f"SCRUB_INTERVAL reads {value:#x}, expected 0xffffff")
    await bench.apb.write(r.SCRUB_INTERVAL, 0)


@cocotb.test()
async def test_maint_registers(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, maint_registers, budget=16 * sets + 20000)


# Teardown of the requirements
async def teardown_flush_partid(bench):
    v = bench.variant
    slices = bench.slices
    tenant = 7
    others = (1, 2, 3)
    rng = bench.rng
    bench.watch_occupancy(interval=2)
    for s in slices:
        bench.memory[s].set_latency(read=(20, 80), write=(10, 60))

    # the tenant's own lines, sharing sets with the others
    tenant_lines = [bench.address(s, 300 + k % 12, 40 + k // 12) for s in slices for k in range(24)]
    other_lines = {p: [bench.address(s, 300 + k % 12, 10 * p + k // 12) for s in slices for k in range(24)]
                   for p in others}

    async def worker(partid, lines, ident, stop, count=None):
        done = 0
        while not stop and (count is None or done < count):
            addr = rng.choice(lines)
            port = bench.ports[v.slice_of(addr)]
            kind = rng.random()
            if kind < 0.35:
                await port.write(addr, bench.random_bytes(64), awid=ident, partid=partid)
            elif kind < 0.55:
                offset = rng.randrange(60)
                await port.write(addr + offset, bench.random_bytes(rng.randint(1, 64 - offset)), awid=ident,
                                 partid=partid)
            else:
                await port.read(addr, 64, arid=ident, partid=partid)
            done += 1

    stop_others = []
    background_workers = [cocotb.start_soon(worker(p, other_lines[p], 4 * p + j, stop_others))
                          for p in others for j in range(2)]
    tenant_stop = []
    tenant_workers = [cocotb.start_soon(worker(tenant, tenant_lines, 40 + j, tenant_stop, 60)) for j in range(3)]
    for task in tenant_workers:
        await task

    # the tenant has stopped and the others keep running
    await bench.until(lambda: not any(t.user & 0x1F == tenant for p in bench.monitor.ports
                                      for q in p.writes.values() for t in q), what="tenant writes done")
    command = mt.flush_partid(tenant)
    maint_run = await mt.start(bench, command, exact=False)
    dirty = sum(1 for e in maint_run.in_scope_at_go if e.dirty)
    bound = command.walk_bound(v, mt.most_acted(maint_run)) + mt.APB_SLACK
    await mt.wait_done(bench, maint_run, 4 * bound)
    mt.check_done(bench, maint_run, quiet=False)
    took = maint_run.done_cycle - maint_run.go_cycle
    report(bench, f"teardown: {len(maint_run.in_scope_at_go)} lines of PARTID {tenant} at GO, {dirty} dirty, "
                  f"MAINT_DONE after {took} cycles beside traffic (bound without traffic {bound})")

    # nothing of the tenant left, its counts at 0, and every write of it in memory
    left = [e for e in maint_run.at_done if e.owner == tenant]
    bench.expect(not left, f"{len(left)} lines of PARTID {tenant} valid at MAINT_DONE")
    for s in range(v.num_slices):
        value = await bench.apb.counter(s, tenant, "OCCUPANCY")
        bench.expect(value == 0, f"slice {s}: OCCUPANCY of PARTID {tenant} is {value} after the flush")
    for problem in mt.memory_problems(bench, tenant_lines, maint_run.go_cycle)[:4]:
        bench.expect(False, f"teardown: {problem}")

    # the others run on, then everything is read back
    await bench.cycles(1000)
    stop_others.append(True)
    for task in background_workers:
        await task
    await bench.stop_watch()
    for addr in tenant_lines + [a for lines in other_lines.values() for a in lines]:
        await bench.ports[v.slice_of(addr)].read(addr, 64, arid=60, partid=0)


@cocotb.test()
async def test_teardown_flush_partid(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, teardown_flush_partid, budget=4 * (16 * sets + 16 * 96) + 80000, slices=some_slices(dut))


# Review case C4
async def flush_throttled_eviction(bench):
    port = bench.ports[0]
    v = bench.variant
    tenant = 7
    set_index = 600
    await set_config(bench, p7=dict(wb_bw=(1 << 16) | 1))

    # 16 dirty lines, then 4 misses of the tenant recycle 4 of them; only the first
    # writeback finds a token
    lines = [bench.address(0, set_index, k) for k in range(16)]
    for addr in lines:
        await port.write(addr, bench.random_bytes(64), awid=1, partid=tenant)
    for k in range(4):
        await port.read(bench.address(0, set_index, 16 + k), 64, arid=2, partid=tenant)
    await bench.cycles(300)
    victims = list(bench.model.exact[0].writebacks)
    bench.expect(len(victims) == 4, f"model expects {len(victims)} dirty victims, the case needs 4")
    reached = [w["addr"] for w in bench.memory_writes if w["addr"] in victims]
    bench.expect(len(reached) <= 1, f"{len(reached)} throttled writebacks reached memory before the flush")
    if len(reached) == len(victims):
        raise TestFailure("no writeback waits for tokens, so the case is not reached")

    command = mt.flush_partid(tenant)
    maint_run = await mt.start(bench, command)
    await mt.wait_done(bench, maint_run, command.walk_bound(v, 16) + mt.APB_SLACK)
    mt.check_done(bench, maint_run, quiet=False)

    # read the memory model directly, not through the cache
    for problem in mt.memory_problems(bench, victims + lines, maint_run.go_cycle)[:4]:
        bench.expect(False, f"C4: {problem}")
    waiting = [a for a in victims if a not in reached]
    written = [w for w in bench.memory_writes if w["partid"] == tenant and w["full"]]
    unregulated = await bench.apb.counter(0, tenant, "UNREGULATED")
    writebacks = await bench.apb.counter(0, tenant, "WRITEBACK")
    report(bench, f"C4: {len(waiting)} writebacks waiting for tokens at the GO, {len(written)} line writes "
                  f"of PARTID {tenant}, WRITEBACK {writebacks}, UNREGULATED {unregulated}")
    bench.expect(writebacks == len(written), f"WRITEBACK {writebacks}, {len(written)} line writes seen")
    bench.expect(unregulated >= len(written) - 1, f"UNREGULATED {unregulated}, at most one of "
                                                  f"{len(written)} writes can have had a token")
    value = await bench.apb.counter(0, tenant, "OCCUPANCY")
    bench.expect(value == 0, f"OCCUPANCY of PARTID {tenant} is {value} after the flush")
    for addr in victims + lines:
        await port.read(addr, 64, arid=3, partid=0)


@cocotb.test()
async def test_flush_throttled_eviction(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, flush_throttled_eviction, budget=16 * sets + 16 * 20 + 30000)


# Requirement corner case: a PARTID flush racing a miss that will fill into it
async def flush_races_fill(bench):
    port = bench.ports[0]
    v = bench.variant
    tenant = 7
    memory = bench.memory[0]
    latency = 300

    # misses of the tenant that start before and during the walk, one with a merged write
    offsets = (-200, -60, 0, 100, 400)
    targets = [bench.address(0, 620 + k, 0) for k in range(len(offsets))]
    merged = bench.address(0, 630, 0)
    for addr in targets:
        memory.line_latency[addr // 64] = latency
    memory.line_latency[merged // 64] = 2 * latency
    fills_before = await bench.apb.counter(0, tenant, "FILL")
    bypass_before = await bench.apb.counter(0, tenant, "BYPASS")

    events = {}
    merged_read = port.start_read(merged, 64, arid=9, partid=tenant)
    await bench.cycles(40)
    merged_data = bench.random_bytes(16)
    merged_write = cocotb.start_soon(port.write(merged + 16, merged_data, awid=9, partid=tenant))
    start_cycle = bench.cycle() + 200
    command = mt.flush_partid(tenant)

    async def issue(k, offset):
        await bench.wait_until(start_cycle + offset)
        events[k] = port.start_read(targets[k], 64, arid=10 + k, partid=tenant)

    issuers = [cocotb.start_soon(issue(k, o)) for k, o in enumerate(offsets) if o < 0]
    await bench.wait_until(start_cycle)
    maint_run = await mt.start(bench, command, exact=False)
    issuers += [cocotb.start_soon(issue(k, o)) for k, o in enumerate(offsets) if o >= 0]
    await mt.wait_done(bench, maint_run, command.walk_bound(v, len(offsets) + 1) + 2 * latency + mt.APB_SLACK)
    mt.check_done(bench, maint_run, quiet=False)
    for task in issuers:
        await task
    for event in events.values():
        await event.wait()
    await merged_read.wait()
    result = await merged_write
    bench.expect(result.resp == axi.OKAY, f"write merged into the racing fill got {result.resp}")
    await bench.wait_quiet()

    # fills that retired while the command ran bypassed, later ones may install
    done = maint_run.done_cycle
    retired = {r["addr"]: r.get("last_r_cycle") for r in bench.memory_read_log if r["addr"] in targets + [merged]}
    during = [a for a, c in retired.items() if c is not None and c < done - 8]
    after = [a for a, c in retired.items() if c is not None and c > done + 8]
    fills = await bench.apb.counter(0, tenant, "FILL") - fills_before
    bypass = await bench.apb.counter(0, tenant, "BYPASS") - bypass_before
    report(bench, f"flush race: {len(during)} fills retired during the command, {len(after)} after it, "
                  f"FILL +{fills}, BYPASS +{bypass}")
    bench.expect(merged in during, "the fill with the merged write did not retire during the command")
    bench.expect(bypass >= len(during), f"BYPASS grew by {bypass}, {len(during)} fills retired in scope "
                                        f"while the invalidate ran")
    bench.expect(fills + bypass == len(retired), f"FILL +{fills} and BYPASS +{bypass} for {len(retired)} fills")
    for problem in mt.memory_problems(bench, [merged], maint_run.done_cycle)[:2]:
        bench.expect(False, f"bypassed fill with a merged write: {problem}")

    # reads after the flush see every write
    for addr in targets + [merged]:
        await port.read(addr, 64, arid=20, partid=tenant)


@cocotb.test()
async def test_flush_races_fill(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, flush_races_fill, budget=16 * sets + 20000)


# Protocol model case: a clean meets a fill that carries a write merged before the GO
async def clean_merged_write_before_go(bench):
    port = bench.ports[0]
    v = bench.variant
    tenant = 7
    latency = 300

    # The write has its B before the GO, so it must be in memory at MAINT_DONE
    # wherever the fill lands in the walk. The GO comes 40 to 280 cycles before
    # the fill returns.
    for step, lead in enumerate(range(40, 281, 80)):
        racing = bench.address(0, 640 + step, 0)
        bench.memory[0].line_latency[racing // 64] = latency
        read = port.start_read(racing, 64, arid=11, partid=tenant)
        start_cycle = bench.cycle()
        await bench.cycles(20)
        await port.write(racing + 8, bench.random_bytes(8), awid=11, partid=tenant)
        await bench.wait_until(start_cycle + latency - lead)
        clean = MaintCommand(OP_CLEAN, SCOPE_RANGE, lo=racing, hi=racing)
        maint_run = await mt.start(bench, clean, exact=False)
        await mt.wait_done(bench, maint_run, clean.walk_bound(v, 1) + latency + mt.APB_SLACK)
        mt.check_done(bench, maint_run, quiet=False)
        await read.wait()
        for problem in mt.memory_problems(bench, [racing], maint_run.go_cycle)[:2]:
            bench.expect(False, f"GO {lead} cycles before the fill: {problem}")
        bypass = await bench.apb.counter(0, tenant, "BYPASS")
        bench.expect(bypass == step + 1, f"GO {lead} cycles before the fill: BYPASS {bypass}, "
                                         f"expected {step + 1}")
        await port.read(racing, 64, arid=12, partid=tenant)


@cocotb.test()
async def test_clean_merged_write_before_go(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, clean_merged_write_before_go, budget=4 * 16 * sets + 20000)


# A fill at T4 in each of the first four cycles after the GO write of a flush
async def flush_meets_fill_at_t4(bench):
    port = bench.ports[0]
    v = bench.variant
    tenant = 7
    latency = 300
    command = mt.flush_partid(tenant)
    tagpipe = bench.dut.g_slice[0].u_slice.u_tagpipe
    src_fill = 1

    # The offset of a fill is the cycle of its pass at T4 less the GO write's
    # first access cycle, which is the cycle before mt_go.
    seen = {}

    async def watch(stop):
        cycle = 0
        while not stop:
            await RisingEdge(bench.dut.clk)
            cycle += 1
            if int(bench.dut.mt_go.value):
                seen["go"] = cycle - 1
            if int(tagpipe.t4_valid_reg.value) and int(tagpipe.t4_src.value) == src_fill:
                seen.setdefault("fill", cycle)
            if "go" in seen and "fill" in seen:
                break

    lead = latency - 30
    covered = set()
    for attempt in range(12):
        racing = bench.address(0, 660 + attempt, 0)
        bench.memory[0].line_latency[racing // 64] = latency
        seen.clear()
        stop = []
        watcher = cocotb.start_soon(watch(stop))

        # the merged write has its B before the GO, so it must be in memory at MAINT_DONE
        bypass_before = await bench.apb.counter(0, tenant, "BYPASS")
        read = port.start_read(racing, 64, arid=13, partid=tenant)
        start_cycle = bench.cycle()
        await bench.cycles(20)
        merged = bench.random_bytes(8)
        await port.write(racing + 24, merged, awid=13, partid=tenant)
        await bench.wait_until(start_cycle + lead)
        maint_run = await mt.start(bench, command, exact=False)
        # the read-backs of earlier rounds are the tenant's lines too
        bound = command.walk_bound(v, attempt + 2) + latency + mt.APB_SLACK
        await mt.wait_done(bench, maint_run, bound)
        mt.check_done(bench, maint_run, quiet=False)
        await read.wait()
        stop.append(True)
        await watcher

        bench.expect("go" in seen and "fill" in seen, f"attempt {attempt}: GO or fill pass not seen {seen}")
        if "go" not in seen or "fill" not in seen:
            break
        offset = seen["fill"] - seen["go"]
        report(bench, f"flush with a fill at T4 {offset} cycles after the GO write")
        bench.expect(bench.backdoor.find(racing) is None,
                     f"fill {offset} cycles after the GO write: line {racing:#x} valid after MAINT_DONE")
        for problem in mt.memory_problems(bench, [racing], maint_run.go_cycle)[:2]:
            bench.expect(False, f"fill {offset} cycles after the GO write: {problem}")
        bypass = await bench.apb.counter(0, tenant, "BYPASS") - bypass_before
        expected = 1 if offset >= 3 else 0
        bench.expect(bypass == expected, f"fill {offset} cycles after the GO write: BYPASS +{bypass}, "
                                         f"expected +{expected}")
        data = await port.read(racing + 24, 8, arid=14, partid=tenant)
        await bench.wait_quiet()
        bench.expect(bytes(data.data) == bytes(merged),
                     f"fill {offset} cycles after the GO write: read back {bytes(data.data).hex()}, "
                     f"written {bytes(merged).hex()}")
        if 1 <= offset <= 4:
            covered.add(offset)
        if covered == {1, 2, 3, 4}:
            break
        # a GO moved later by one cycle meets the fill one cycle earlier
        lead += offset - min({1, 2, 3, 4} - covered)
    bench.expect(covered == {1, 2, 3, 4}, f"fills met the GO at offsets {sorted(covered)} only")


@cocotb.test()
async def test_flush_meets_fill_at_t4(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, flush_meets_fill_at_t4, budget=10 * 16 * sets + 20000)


# Forced reclaim without traffic
async def forced_reclaim_victims(bench):
    port = bench.ports[0]
    v = bench.variant
    tenant = 4
    sets = list(range(500, 513))
    await set_config(bench, p4=dict(stash_quota=4))
    bench.stash_used = True

    # Three lines of the tenant in each of 13 sets, way 0 dirty in every other set
    # and stashed in every fourth, and a hit on way 2. The first reclaim after
    # reset walks from set 0, so each set gives up way 0 first.
    for j, set_index in enumerate(sets):
        for k in range(3):
            addr = bench.address(0, set_index, k)
            if k == 0 and j % 2 == 0:
                await port.write(addr, bench.random_bytes(64), awid=1, partid=tenant, stash=(j % 4 == 0))
            else:
                await port.read(addr, 64, arid=1, partid=tenant)
        await port.read(bench.address(0, set_index, 2), 8, arid=2, partid=tenant)
    await bench.check_occupancy()
    exact = bench.model.exact[0]
    held = exact.local.get(tenant, 0)
    expected_written, expected_evicted = exact.reclaim(tenant, len(sets))

    # the ceiling goes below the occupancy by one line a set
    before = [e for e in bench.backdoor.slice_entries(0) if e.owner == tenant]
    await bench.configure(tenant, ceiling=held - len(sets))
    applied_by = bench.cycle()
    await bench.commit()
    seen_reclaim = await mt.reclaiming(bench)
    ended = await mt.wait_reclaim_end(bench, applied_by, reclaim_bound(v, len(sets)) + 200)
    await bench.wait_quiet()
    await bench.wait_idle([0])
    after = {(e.set_index, e.way) for e in bench.backdoor.slice_entries(0) if e.owner == tenant}
    gone = [e for e in before if (e.set_index, e.way) not in after]
    gone_lines = sorted(bench.variant.line_address(0, e.set_index, e.tag) for e in gone)
    report(bench, f"forced reclaim: {held} lines, ceiling {held - len(sets)}, {len(gone)} evicted, "
                  f"RECLAIM seen {seen_reclaim}, ended {ended - applied_by} cycles after the GO "
                  f"(bound {reclaim_bound(v, len(sets))})")
    bench.expect(len(sets) <= len(gone) <= len(sets) + 3,
                 f"{len(gone)} lines reclaimed, {len(sets)} needed and at most 3 more allowed")
    bench.expect(set(expected_evicted) <= set(gone_lines),
                 f"reclaimed lines differ from the highest-RRPV lowest-way line of each set: "
                 f"expected {[hex(a) for a in sorted(expected_evicted)][:4]}, got {[hex(a) for a in gone_lines][:4]}")
    occupancy = await bench.apb.counter(0, tenant, "OCCUPANCY")
    bench.expect(occupancy <= held - len(sets), f"OCCUPANCY {occupancy} above the ceiling after the reclaim")
    for problem in mt.memory_problems(bench, expected_written, bench.cycle())[:4]:
        bench.expect(False, f"reclaimed dirty line: {problem}")
    if len(gone) == len(sets):
        for name in ("WRITEBACK", "UNREGULATED", "STASH_UNREAD"):
            value = await bench.apb.counter(0, tenant, name)
            wanted = exact.counter(tenant, name)
            bench.expect(value == wanted, f"{name} {value} after the reclaim, expected {wanted}")
    else:
        exact.disable("the reclaim took more lines than the model follows")
        bench.model.ownership.disturb(0)
    status = await bench.apb.read(bench.regs.slice_status(0))
    bench.expect(not status & bench.regs.SLICE_STATUS_RECLAIM, f"SLICE_STATUS {status:#x} still shows RECLAIM")
    bench.model.ownership.disturb(0)
    for line in sorted(bench.model.ownership.lines[0]):
        await port.read(line * 64, 64, arid=3, partid=tenant)


@cocotb.test()
async def test_forced_reclaim_victims(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, forced_reclaim_victims, budget=16 * sets + 40000)



async def reclaim_then_idle(bench):
    """A tenant holds one clean line in each of the first sets of slice 0, its
    ceiling is cut to 8 lines, and the test goes straight to the quiet-point
    check. The reclaim uses no port, so SLICE_STATUS.IDLE must wait for it, or
    OCCUPANCY moves while the check compares it with the tag RAM."""
    port = bench.ports[0]
    v = bench.variant
    tenant = 13
    count = v.sets // 4
    await bench.set_epoch(64)

    async def load(worker):
        for set_index in range(worker, count, 8):
            await port.read(bench.address(0, set_index, 1), 64, arid=worker, partid=tenant)

    workers = [cocotb.start_soon(load(k)) for k in range(8)]
    for worker in workers:
        await worker
    held = await bench.apb.counter(0, tenant, "OCCUPANCY")
    bench.expect(held == count, f"OCCUPANCY {held} after {count} misses of the tenant")

    await bench.configure(tenant, ceiling=8)
    await bench.commit()
    bench.model.exact[0].disable("the forced reclaim picks lines the exact model does not follow")
    bench.model.ownership.disturb(0)
    await bench.check_occupancy()
    status = await bench.apb.read(bench.regs.slice_status(0))
    bench.expect(not status & bench.regs.SLICE_STATUS_RECLAIM, f"SLICE_STATUS {status:#x}: IDLE seen with RECLAIM set")
    final = await bench.apb.counter(0, tenant, "OCCUPANCY")
    report(bench, f"reclaim then idle: {held} lines, ceiling 8, {final} at the quiet point")
    bench.expect(final <= 8, f"OCCUPANCY {final} above the ceiling of 8 at the quiet point")


@cocotb.test()
async def test_reclaim_then_idle(dut):
    """SLICE_STATUS.IDLE waits for a forced reclaim, so OCCUPANCY matches the tag RAM once it is set."""
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, reclaim_then_idle, budget=2 * (16 * sets + 16 * sets // 4) + 60000)


async def walk_then_idle(bench):
    """A tenant holds clean lines spread over the sets of slice 0, and an INVAL
    of its PARTID walks them. The walk uses no port, so SLICE_STATUS.IDLE must
    stay low until the command is no longer BUSY. Whenever slice 0 reads IDLE
    after the GO, its OCCUPANCY for the tenant must already be 0."""
    port = bench.ports[0]
    v = bench.variant
    tenant = 11
    count = v.sets // 4
    await bench.set_epoch(64)

    async def load(worker):
        for set_index in range(worker, count, 8):
            await port.read(bench.address(0, set_index * 4, 1), 64, arid=worker, partid=tenant)

    workers = [cocotb.start_soon(load(k)) for k in range(8)]
    for worker in workers:
        await worker
    await bench.wait_quiet()
    await bench.wait_idle([0])
    held = await bench.apb.counter(0, tenant, "OCCUPANCY")
    bench.expect(held == count, f"OCCUPANCY {held} after {count} misses of the tenant")

    command = MaintCommand(op=OP_INVAL, scope=SCOPE_PARTID, partid=tenant)
    maint_run = await mt.start(bench, command)
    bound = command.walk_bound(v, count) + mt.APB_SLACK
    await ClockCycles(bench.dut.clk, 32)
    reads = 0
    while True:
        status = await bench.apb.read(bench.regs.slice_status(0))
        reads += 1
        if status & bench.regs.SLICE_STATUS_IDLE:
            break
        if bench.cycle() - maint_run.go_cycle > bound + 5000:
            raise TestFailure(f"slice 0 not idle {bound + 5000} cycles after the GO")
        await ClockCycles(bench.dut.clk, 8)
    left = await bench.apb.counter(0, tenant, "OCCUPANCY")
    idle_cycle = bench.cycle()
    report(bench, f"walk then idle: {held} clean lines, IDLE read {idle_cycle - maint_run.go_cycle} "
                  f"cycles after the GO ({reads} reads), OCCUPANCY {left}")
    bench.expect(reads > 1, "SLICE_STATUS.IDLE read set at the first read after the GO")
    bench.expect(left == 0, f"OCCUPANCY {left} of the tenant when slice 0 read IDLE during its walk")
    await mt.wait_done(bench, maint_run, bound)
    mt.check_done(bench, maint_run)


@cocotb.test()
async def test_walk_then_idle(dut):
    """SLICE_STATUS.IDLE waits for a maintenance walk over clean lines, so OCCUPANCY is final once it is set."""
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, walk_then_idle, budget=2 * 16 * sets + 80000)


async def maint_beside_bank_traffic(bench):
    v = bench.variant
    partids = (1, 2)
    for s in bench.slices:
        bench.memory[s].set_latency(read=(20, 60), write=(10, 40))
    await mt.populate_bank_sets(bench, partids)
    commands = [MaintCommand(OP_CLEAN, SCOPE_RANGE, lo=bench.address(0, 0, 4), hi=bench.address(1, 1, 9)),
                MaintCommand(OP_CLEAN, SCOPE_ALL),
                MaintCommand(OP_CLEAN_INVAL, SCOPE_PARTID, partid=partids[1])]

    # Traffic runs for up to 2000 cycles after the GO. The walk bound holds for
    # an idle cache, so that window and 500 cycles for the requests left in
    # flight to drain are added to it.
    window = 2000
    for command in commands:
        await mt.write_band(bench, partids, sets=256)
        stop = []
        workers = mt.start_bank_traffic(bench, partids, stop)
        await bench.cycles(200)
        maint_run = await mt.start(bench, command, exact=False)
        bound = command.walk_bound(v, mt.most_acted(maint_run)) + mt.APB_SLACK + window + 500
        done = cocotb.start_soon(mt.wait_done(bench, maint_run, bound))
        await bench.until(lambda: done.done() or bench.cycle() - maint_run.go_cycle >= window, limit=window + 10)
        stop.append(True)
        for worker in workers:
            await worker
        await done
        mt.check_done(bench, maint_run, quiet=False)
        report(bench, f"{command} beside traffic: MAINT_DONE {maint_run.done_cycle - maint_run.go_cycle} "
                      f"cycles after the GO, bound {bound}, {len(maint_run.in_scope_at_go)} lines in scope")
        await bench.wait_quiet()
    await mt.read_back(bench)


@cocotb.test()
async def test_maint_beside_bank_traffic(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, maint_beside_bank_traffic, budget=3 * (16 * sets + 16 * 128 + 3000) + 30000, slices=(0, 1))
