"""Maintenance commands, forced reclaim and the scrubber, driven over APB and
checked against the model and the memory image."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from ..model.llc_model import MaintCommand, scrub_pass_bound
from .bench import PERIOD_PS, TestFailure

# APB polls and the irq register add a few cycles to every bound we wait on
APB_SLACK = 64

# Cycles after the GO write in which the tag rows of fills decided before the
# bypass began may still reach the tag array
GO_SETTLE = 8


def all_entries(bench):
    """Every valid tag entry of every slice, read through the backdoor."""
    entries = []
    for slice_index in range(bench.variant.num_slices):
        entries.extend(bench.backdoor.slice_entries(slice_index))
    return entries


def entry_line(bench, entry):
    return bench.variant.line_address(entry.slice_index, entry.set_index, entry.tag)


def in_scope(bench, command, entries):
    return [e for e in entries
            if command.covers_line(bench.variant, entry_line(bench, e), e.way, e.owner)]


def memory_problems(bench, lines, go_cycle):
    """Lines whose memory copy lacks a write that had its B before go_cycle. The
    scoreboard gives, per byte, the values still allowed for a read at go_cycle
    and any write since."""
    sb = bench.model.scoreboard
    now = bench.cycle()
    problems = []
    for line_addr in sorted(set(lines)):
        data = bench.store.line(line_addr // 64)
        for offset in range(64):
            addr = line_addr + offset
            allowed = sb.allowed(addr, go_cycle, now)
            if data[offset] not in allowed:
                problems.append(f"line {line_addr:#x} byte {offset}: memory holds {data[offset]:#04x}, "
                                f"allowed {sorted(allowed)[:4]}")
                break
    return problems


class MaintRun:
    """One command from its GO to MAINT_DONE, with what was seen on the way."""

    def __init__(self, bench, command):
        self.bench = bench
        self.command = command
        self.go_cycle = None
        self.done_cycle = None
        self.at_go = []
        self.settled = set()
        self.at_done = []
        self.discarded = []
        self.written = []

    @property
    def in_scope_at_go(self):
        return in_scope(self.bench, self.command, self.at_go)

    def memory_writes(self):
        return [w for w in self.bench.memory_writes
                if self.go_cycle <= w["cycle"] <= self.done_cycle]


async def write_command_registers(bench, command):
    r = bench.regs
    await bench.apb.write(r.MAINT_ADDR_LO, command.lo & 0xFFFFFFC0)
    await bench.apb.write(r.MAINT_ADDR_HI, (command.lo >> 32) & 0xFF)
    await bench.apb.write(r.MAINT_END_LO, command.hi & 0xFFFFFFC0)
    await bench.apb.write(r.MAINT_END_HI, (command.hi >> 32) & 0xFF)


async def start(bench, command, exact=True, loss_lines=None):
    """GO of one command. With exact, the exact slice models take the whole walk
    now, so no request may touch a line in scope until MAINT_DONE. Otherwise
    they stop following the slices. An invalidate may discard the dirty lines in
    scope and any of loss_lines (lines written beside it), so their reads are
    waived until the command is done and memory is their reference after it."""
    r = bench.regs
    run = MaintRun(bench, command)
    await write_command_registers(bench, command)
    await bench.apb.write(r.IRQ_ENABLE, r.IRQ_MAINT_DONE)
    await bench.apb.write(r.IRQ_STATUS, r.IRQ_MAINT_DONE)
    # Lines go, and allocations in scope bypass, so installs no longer follow
    # from the requests alone.
    for slice_index in range(bench.variant.num_slices):
        bench.model.ownership.disturb(slice_index)
    run.at_go = all_entries(bench)
    if command.op == 2:
        dirty = [entry_line(bench, e) for e in run.in_scope_at_go if e.dirty]
        run.discarded = sorted({line // 64 for line in dirty + list(loss_lines or ())})
        bench.model.scoreboard.open_loss_window(run.discarded, bench.cycle())
    bench.history_from = bench.cycle()
    await bench.apb.write(r.MAINT_CMD, command.cmd_word(r) | r.MAINT_GO)
    run.go_cycle = bench.cycle()
    # A fill decided in the cycle of the GO write or the next two may still
    # install (fills bypass from the third cycle after it), and its tag row
    # reaches the array through the write stage and the bank's write queue a
    # few cycles later, so lines present GO_SETTLE cycles after the GO count
    # as installed before the command.
    cocotb.start_soon(collect_settling(bench, run))
    for exact_slice in bench.model.exact:
        if not exact:
            exact_slice.disable("traffic beside a maintenance walk")
        elif exact_slice.enabled:
            run.written += exact_slice.maintain(command)
    status = await bench.apb.read(r.MAINT_STATUS)
    bench.expect(status & r.MAINT_STATUS_BUSY and not status & r.MAINT_STATUS_DONE,
                 f"MAINT_STATUS {status:#x} just after GO, BUSY must be set and DONE clear")
    return run


async def collect_settling(bench, run):
    for _ in range(GO_SETTLE):
        await RisingEdge(bench.dut.clk)
    run.settled = {(e.slice_index, e.set_index, e.way, e.tag) for e in all_entries(bench)}


async def wait_done(bench, run, bound):
    """Wait for MAINT_DONE through irq (only MAINT_DONE enabled), read the tags in
    that cycle, then check the status registers and clear the cause."""
    r = bench.regs
    while not int(bench.dut.irq.value):
        if bench.cycle() - run.go_cycle > bound:
            raise TestFailure(f"MAINT_DONE not raised within {bound} cycles of the GO "
                              f"({run.command})")
        await RisingEdge(bench.dut.clk)
    run.done_cycle = bench.cycle() - 1
    run.at_done = all_entries(bench)
    status = await bench.apb.read(r.MAINT_STATUS)
    bench.expect(status & r.MAINT_STATUS_DONE and not status & r.MAINT_STATUS_BUSY,
                 f"MAINT_STATUS {status:#x} after MAINT_DONE, DONE must be set and BUSY clear")
    global_status = await bench.apb.read(r.STATUS)
    bench.expect(not global_status & r.STATUS_MAINT_BUSY, f"STATUS {global_status:#x} still shows MAINT_BUSY")
    pending = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(pending & r.IRQ_MAINT_DONE, f"IRQ_STATUS {pending:#x} lacks MAINT_DONE")
    await bench.apb.write(r.IRQ_STATUS, r.IRQ_MAINT_DONE)
    await bench.apb.write(r.IRQ_ENABLE, 0)
    bench.log.info("maintenance %s: GO at %d, MAINT_DONE at %d (%d cycles, bound %d)", run.command,
                   run.go_cycle, run.done_cycle, run.done_cycle - run.go_cycle, bound)
    return run


def check_done(bench, run, quiet=True):
    """The state the specification promises at MAINT_DONE. With quiet, nothing
    but the walk ran, so every in-scope dirty line at the GO was written once."""
    command = run.command
    scope_go = run.in_scope_at_go
    scope_done = in_scope(bench, command, run.at_done)

    # tags. Allocations in scope bypass while any command runs, so nothing in
    # scope can be valid at MAINT_DONE that was not there at the GO.
    before = {(e.slice_index, e.set_index, e.way, e.tag) for e in scope_go} | run.settled
    for e in scope_done:
        if (e.slice_index, e.set_index, e.way, e.tag) not in before:
            bench.expect(False, f"{command}: line {entry_line(bench, e):#x} (slice {e.slice_index} way "
                                f"{e.way} owner {e.owner}) in scope was installed while the command ran")
            break
    if command.invalidates:
        for e in scope_done[:4]:
            bench.expect(False, f"{command}: line {entry_line(bench, e):#x} (slice {e.slice_index} "
                                f"way {e.way} owner {e.owner}) in scope and valid at MAINT_DONE")
    elif quiet:
        for e in scope_done:
            if e.dirty:
                bench.expect(False, f"{command}: line {entry_line(bench, e):#x} still dirty after a clean")
                break

    # memory
    dirty_go = [entry_line(bench, e) for e in scope_go if e.dirty]
    written = [w for w in run.memory_writes() if w["full"]]
    if command.cleans:
        for problem in memory_problems(bench, dirty_go, run.go_cycle)[:4]:
            bench.expect(False, f"{command}: {problem}")
        # Traffic beside the walk can evict a line and install it again for
        # another PARTID, so only the first line write after the GO must carry
        # the owner seen at the GO.
        owners = {entry_line(bench, e): e.owner for e in scope_go if e.dirty}
        first = {}
        for w in written:
            first.setdefault(w["addr"], w)
        for w in first.values():
            if w["addr"] in owners and w["partid"] != owners[w["addr"]]:
                bench.expect(False, f"{command}: writeback of {w['addr']:#x} carries PARTID "
                                    f"{w['partid']}, the owner is {owners[w['addr']]}")
        if quiet:
            seen = sorted(w["addr"] for w in written)
            bench.expect(seen == sorted(dirty_go), f"{command}: lines written during the walk "
                                                   f"{[hex(a) for a in seen][:6]}, expected the "
                                                   f"{len(dirty_go)} dirty lines in scope")
    elif quiet:
        lines = {entry_line(bench, e) for e in scope_go}
        leaked = [w["addr"] for w in written if w["addr"] in lines]
        bench.expect(not leaked, f"{command}: invalidate wrote {[hex(a) for a in leaked][:4]} to memory")
    if run.discarded:
        bench.model.scoreboard.close_loss_window(run.discarded, bench.cycle(),
                                                 {line: bench.store.line(line) for line in run.discarded})
    bench.history_from = None
    return dirty_go


async def maintain(bench, command, exact=True, quiet=True, loss_lines=None, slack=0):
    """GO, wait for MAINT_DONE within the specification's bound, and check it."""
    run = await start(bench, command, exact=exact, loss_lines=loss_lines)
    bound = command.walk_bound(bench.variant, most_acted(run)) + APB_SLACK + slack
    await wait_done(bench, run, bound)
    check_done(bench, run, quiet=quiet)
    return run


def most_acted(run):
    """Lines written back or invalidated in the slice that acts on most lines, as
    the bound counts them."""
    per_slice = {}
    for e in run.in_scope_at_go:
        if run.command.invalidates or e.dirty and run.command.cleans:
            per_slice[e.slice_index] = per_slice.get(e.slice_index, 0) + 1
    return max(per_slice.values(), default=0)


def flush_partid(partid):
    return MaintCommand(op=3, scope=2, partid=partid)


# Forced reclaim
async def reclaiming(bench):
    status = await bench.apb.read(bench.regs.MAINT_STATUS)
    return bool(status & bench.regs.MAINT_STATUS_RECLAIM)


async def wait_reclaim_end(bench, since, bound):
    """Poll MAINT_STATUS.RECLAIM until it clears, at most bound cycles after since."""
    while await reclaiming(bench):
        if bench.cycle() - since > bound:
            raise TestFailure(f"forced reclaim still running {bound} cycles after the apply")
        await Timer(8 * PERIOD_PS, "ps")
    return bench.cycle()


# Scrubber
async def set_scrub_interval(bench, interval):
    await bench.apb.write(bench.regs.SCRUB_INTERVAL, interval)


async def wait_log_entries(bench, count, bound):
    """Poll ERRLOG_STATUS until it holds count entries, at most bound cycles."""
    r = bench.regs
    start_cycle = bench.cycle()
    while True:
        status = await bench.apb.read(r.ERRLOG_STATUS)
        if status & r.ERRLOG_COUNT_MASK >= count:
            return bench.cycle() - start_cycle
        if bench.cycle() - start_cycle > bound:
            raise TestFailure(f"error log holds {status & r.ERRLOG_COUNT_MASK} entries "
                              f"{bound} cycles after the scrubber started, expected {count}")
        await Timer(32 * PERIOD_PS, "ps")


def scrub_bound(bench, interval):
    return scrub_pass_bound(bench.variant, interval) + APB_SLACK


# Hits at full rate on two sets a slice
HOT_SETS = (0, 1)
HOT_TAGS = 12


async def populate_bank_sets(bench, partids):
    """Twelve lines in each hot set of every slice, half for each PARTID."""
    events = []
    for s in bench.slices:
        port = bench.ports[s]
        for set_index in HOT_SETS:
            for tag in range(HOT_TAGS):
                partid = partids[tag * len(partids) // HOT_TAGS]
                addr = bench.address(s, set_index, tag)
                if tag % 3 == 0:
                    events.append(port.start_write(addr, bench.random_bytes(64), awid=tag % 8, partid=partid))
                else:
                    events.append(port.start_read(addr, 64, arid=tag % 8, partid=partid))
    for event in events:
        await event.wait()
    await write_band(bench, partids)


async def write_band(bench, partids, sets=None):
    """A dirty line in every other set of the hot sets' data banks, so that the
    scrubber and a walk find work in those banks wherever they are."""
    events = []
    banks = {h % 4 for h in HOT_SETS}
    for s in bench.slices:
        for set_index in range(4, sets or bench.variant.sets):
            if set_index % 4 in banks:
                events.append(bench.ports[s].start_write(bench.address(s, set_index, 0), bench.random_bytes(64),
                                                         awid=set_index % 8, partid=partids[set_index % len(partids)]))
    for event in events:
        await event.wait()
    await bench.wait_quiet()


def start_bank_traffic(bench, partids, stop, ids=6):
    """Back-to-back requests of every PARTID on the hot sets until stop is set,
    about one in ten a miss to a tag beyond the resident twelve."""
    rng = bench.rng
    v = bench.variant

    async def worker(slice_index, partid, ident):
        port = bench.ports[slice_index]
        while not stop:
            set_index = rng.choice(HOT_SETS)
            tag = rng.randrange(HOT_TAGS, HOT_TAGS + 6) if rng.random() < 0.1 else rng.randrange(HOT_TAGS)
            line = bench.address(slice_index, set_index, tag)
            kind = rng.random()
            if kind < 0.4:
                await port.read(line, 64, arid=ident, partid=partid)
            elif kind < 0.55:
                offset = rng.randrange(0, 64, 8)
                await port.read(line + offset, 8, arid=ident, partid=partid, size=3)
            elif kind < 0.7:
                await port.write(line, bench.random_bytes(64), awid=ident, partid=partid)
            else:
                offset = rng.randrange(60)
                length = rng.randint(1, min(v.beat_bytes, 64 - offset))
                await port.write(line + offset, bench.random_bytes(length), awid=ident, partid=partid)

    return [cocotb.start_soon(worker(s, partid, 8 * k + j))
            for s in bench.slices for k, partid in enumerate(partids) for j in range(ids)]


async def read_back(bench):
    """Every line the model has seen, read from eight IDs a slice at once."""
    events = []
    for s in bench.slices:
        for k, line in enumerate(sorted(bench.model.ownership.lines[s])):
            events.append(bench.ports[s].start_read(line * 64, 64, arid=20 + k % 8, partid=0))
    for event in events:
        await event.wait()
