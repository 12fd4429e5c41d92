"""Partitioning from live monitor data: the controller in srv, software in edge."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import run  # noqa: E402
from dv.model import pctl_model as pctl  # noqa: E402
from dv.model.umon_model import ENTRIES, MONITORS, sampled_set  # noqa: E402

EPOCH = 8000
# (monitor, PARTID, instructions per sideband record, lines cycled per sampled set, weight)
TENANTS = [(0, 2, 700, 2, 1), (1, 11, 1000, 8, 2), (3, 7, 1200, 13, 1), (5, 13, 500, None, 1)]
TRAFFIC_SLICES = (0, 1)
SAMPLED_PER_SLICE = 4
GUARD = 300


def bindings():
    result = [(0, 0)] * MONITORS
    for monitor, partid, _, _, _ in TENANTS:
        result[monitor] = (1, partid)
    return result


async def sideband(bench, stop):
    """One retired-instruction record every fourth cycle, tenants in turn."""
    dut = bench.dut
    turn = 0
    while not stop:
        await FallingEdge(dut.clk)
        _, partid, count, _, _ = TENANTS[turn % len(TENANTS)]
        dut.s_inst_valid.value = 1
        dut.s_inst_partid.value = partid
        dut.s_inst_count.value = count
        await FallingEdge(dut.clk)
        dut.s_inst_valid.value = 0
        await ClockCycles(dut.clk, 2)
        turn += 1
    dut.s_inst_valid.value = 0


async def curve_stream(bench, slice_index, set_index, partid, pool, deadline, ident):
    """One tenant in one sampled set: a cycle over pool lines, or new lines when pool is None."""
    v = bench.variant
    port = bench.ports[slice_index]
    k = 0
    while bench.cycle() < deadline:
        tag_index = 500 + k if pool is None else 1 + k % pool
        tag = (tag_index * 32 + partid) * v.num_slices + slice_index
        await port.read(v.line_address(slice_index, set_index, tag), 64, arid=ident, partid=partid)
        k += 1


async def curve_traffic(bench, deadline):
    v = bench.variant
    sets = [s for s in range(v.sets) if sampled_set(v, s) is not None][3:3 + SAMPLED_PER_SLICE]
    tasks = []
    ident = 0
    for slice_index in TRAFFIC_SLICES:
        for set_index in sets:
            for _, partid, _, pool, _ in TENANTS:
                tasks.append(cocotb.start_soon(curve_stream(bench, slice_index, set_index, partid, pool, deadline,
                                                            ident % 32)))
                ident += 1
    for task in tasks:
        await task


async def fill_stream(bench, slice_index, partid, first, stop, ident):
    """New lines of one tenant spread over every set, to build occupancy."""
    v = bench.variant
    port = bench.ports[slice_index]
    k = first
    while not stop:
        set_index = k % v.sets
        tag = ((2000 + k // v.sets) * 32 + partid) * v.num_slices + slice_index
        await port.read(v.line_address(slice_index, set_index, tag), 64, arid=ident, partid=partid)
        k += 7


class QuotaWatch:
    """A tenant stays within its ceiling plus 8 lines a slice, or does not grow while over it.

    Forced reclaim is not built, so a ceiling cut leaves a tenant above its
    new ceiling, and from the first sample after the cut it may only shrink.
    Growth between the apply and that first sample is not seen.
    """

    def __init__(self, bench):
        self.bench = bench
        self.ceilings = {}
        self.last = {}
        self.samples = 0
        self.over_samples = 0

    def set_ceiling(self, partid, ceiling):
        if self.ceilings.get(partid) != ceiling:
            self.last[partid] = None
        self.ceilings[partid] = ceiling

    async def sample(self):
        bench = self.bench
        limit_per_slice = 8
        for _, partid, _, _, _ in TENANTS:
            total = 0
            for slice_index in TRAFFIC_SLICES:
                total += await bench.apb.counter(slice_index, partid, "OCCUPANCY")
            limit = self.ceilings[partid] + limit_per_slice * bench.variant.num_slices
            previous = self.last.get(partid)
            if total > limit:
                self.over_samples += 1
                if previous is not None and previous <= limit:
                    bench.expect(False, f"PARTID {partid}: occupancy {total} above its ceiling of "
                                        f"{self.ceilings[partid]} plus {limit - self.ceilings[partid]} lines")
                elif previous is not None and total > previous:
                    bench.expect(False, f"PARTID {partid}: occupancy grew from {previous} to {total} lines "
                                        f"while over its ceiling of {self.ceilings[partid]}")
            self.last[partid] = total
            self.samples += 1


async def read_inputs(bench):
    """Every slice's snapshot of every tenant monitor, INST_COUNT and WEIGHT, as the controller reads them."""
    v = bench.variant
    r = bench.regs
    counters = [[[0] * ENTRIES for _ in range(v.num_slices)] for _ in range(MONITORS)]
    instructions = [0] * 32
    weights = [1] * 32
    for monitor, partid, _, _, _ in TENANTS:
        for slice_index in range(v.num_slices):
            counters[monitor][slice_index] = await bench.read_snapshot(slice_index, monitor)
            wanted = bench.model.monitors.snapshot(slice_index, monitor)
            bench.expect(counters[monitor][slice_index] == wanted,
                         f"slice {slice_index} monitor {monitor} snapshot {counters[monitor][slice_index]}, "
                         f"model {wanted}")
        instructions[partid] = await bench.apb.read(r.INST_COUNT_BASE + r.INST_COUNT_STRIDE * partid)
        weights[partid] = await bench.apb.part_cfg(partid, "WEIGHT", active=True)
    return counters, instructions, weights


async def build_curves(bench, stop, enable_controller=False):
    """Binds the tenants, then runs one epoch of curve traffic. Returns the cycle of its boundary."""
    await bench.set_epoch(EPOCH)
    for _, partid, _, _, weight in TENANTS:
        await bench.configure(partid, weight=weight)
    await bench.bind_monitors(bindings())
    await bench.commit()
    bench.model.monitors.boundary()
    bench.model.monitors.bind(bindings())
    cocotb.start_soon(sideband(bench, stop))
    boundary = bench.next_boundary()
    await bench.wait_until(boundary + 20)
    boundary = bench.next_boundary()
    if enable_controller:
        await bench.apb.write(bench.regs.IRQ_ENABLE, bench.regs.IRQ_PCTL_DONE)
        await bench.apb.write(pctl.PCTL_CTRL, pctl.CTRL_ENABLE | (1 << pctl.CTRL_EPOCHS_LSB))
    await curve_traffic(bench, boundary - GUARD)
    return boundary


async def active_words(bench):
    words = []
    for _, partid, _, _, _ in TENANTS:
        guarantee = await bench.apb.part_cfg(partid, "GUARANTEE", active=True)
        ceiling = await bench.apb.part_cfg(partid, "CEILING", active=True)
        words += [(pctl.part_address(partid, pctl.PART_GUARANTEE), guarantee),
                  (pctl.part_address(partid, pctl.PART_CEILING), ceiling)]
    return words


def expect_controller_words(bench, decision, position):
    """The model takes a position's words as the incoming copy, so either copy may govern."""
    config = bench.model.config
    config.incoming = [dict(p) for p in config.active]
    for address, value in decision.update_words(position):
        partid, offset = divmod(address - pctl.PART_CFG_BASE, pctl.PART_STRIDE)
        config.incoming[partid]["GUARANTEE" if offset == pctl.PART_GUARANTEE else "CEILING"] = value


def controller_words_applied(bench, decision, position):
    config = bench.model.config
    expect_controller_words(bench, decision, position)
    config.active = config.incoming
    config.incoming = None


async def controller_run(bench):
    r = bench.regs
    stop = []
    boundary = await build_curves(bench, stop, enable_controller=True)
    bench.expect(bench.cycle() < boundary, "curve traffic ran past its boundary")

    # the decision reads the epoch that ends here, and so do we
    await bench.wait_until(boundary + 8)
    bench.model.monitors.boundary()
    await bench.apb.write(pctl.PCTL_CTRL, pctl.CTRL_ENABLE | (0xFF << pctl.CTRL_EPOCHS_LSB))
    counters, instructions, weights = await read_inputs(bench)
    bench.expect(bench.cycle() < boundary + EPOCH, "reading the snapshots took longer than an epoch")
    decision = pctl.decide(bindings(), counters, instructions, weights)
    bench.expect(not decision.short and decision.count == len(TENANTS), "the model sees the wrong tenants")

    fill_stop = []
    for slice_index in TRAFFIC_SLICES:
        for number, (_, partid, _, _, _) in enumerate(TENANTS):
            for stream_number in range(2):
                cocotb.start_soon(fill_stream(bench, slice_index, partid, stream_number, fill_stop,
                                              16 + 2 * number + stream_number))

    # result registers
    for _ in range(200):
        status = await bench.apb.read(pctl.PCTL_STATUS)
        if status & pctl.STATUS_VALID and not status & pctl.STATUS_BUSY:
            break
        await bench.cycles(200)
    expected = decision.registers(decisions=1)
    for address in sorted(expected) + [pctl.PCTL_CYCLES]:
        value = await bench.apb.read(address)
        if address == pctl.PCTL_CYCLES:
            bench.expect(0 < value <= 20000, f"PCTL_CYCLES {value}, the target is 20,000")
            bench.log.info("decision on live monitor data took %d cycles", value)
            continue
        if address == pctl.PCTL_SCHEDULE:
            value &= ~(0xF << 8)
        bench.expect(value == expected[address], f"{address:#07x} reads {value:#010x}, model {expected[address]:#010x}")
    pending = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(pending & r.IRQ_PCTL_DONE, f"IRQ_STATUS {pending:#x} after the decision")
    bench.expect(int(bench.dut.irq.value) == 1, "irq low with PCTL_DONE enabled and set")
    await bench.apb.write(r.IRQ_STATUS, r.IRQ_PCTL_DONE)

    # the tenants' words are the controller's now
    await bench.apb.write(r.part_cfg(TENANTS[2][1], "GUARANTEE"), 0, error_expected=True)
    await bench.apb.write(r.part_cfg(TENANTS[2][1], "CEILING"), 0, error_expected=True)

    # every epoch's COMMIT lands, and occupancy keeps to the ceilings in force
    for slice_index in TRAFFIC_SLICES:
        bench.model.disturb(slice_index, "ceilings set by the controller")
    positions = len(decision.positions())
    watch = QuotaWatch(bench)
    for _, partid, _, _, _ in TENANTS:
        watch.set_ceiling(partid, bench.model.config.active[partid]["CEILING"])
    bench.watch_guarantees()
    started = False
    seen = set()
    checks = 0
    position = -1
    for _ in range(2 * positions + 4):
        if checks > positions:
            break
        following = bench.next_boundary()
        while bench.cycle() + 700 < following:
            await watch.sample()
            await bench.cycles(300)

        # Position 0 applies at the first boundary after its check, and each
        # boundary after that moves to the next position, so the guarantee
        # checks take either neighbour until the position has been read back.
        await bench.wait_until(following - 1)
        if positions:
            expect_controller_words(bench, decision, (position + 1) % positions if started else 0)
        await bench.wait_until(following + 150)
        position = (await bench.apb.read(pctl.PCTL_SCHEDULE) >> 8) & 0xF
        words = await active_words(bench)
        if not started:
            started = position == 0 and words == decision.update_words(0)
            if not started:
                continue
        controller_words_applied(bench, decision, position)
        seen.add(position)
        checks += 1
        bench.expect(words == decision.update_words(position),
                     f"position {position}: PART_ACTIVE words {words}, model {decision.update_words(position)}")
        for address, value in words[1::2]:
            watch.set_ceiling((address - pctl.PART_CFG_BASE) // pctl.PART_STRIDE, value)
    bench.expect(started, "the schedule's first update never applied")
    bench.expect(seen == set(range(positions)), f"positions {sorted(seen)} seen of {positions}")
    bench.log.info("schedule M=%d N=%d, %d occupancy samples, %d over a ceiling", decision.chosen.m,
                   decision.chosen.n, watch.samples, watch.over_samples)

    await bench.apb.write(pctl.PCTL_CTRL, 0)
    fill_stop.append(True)
    stop.append(True)


async def software_run(bench):
    """edge: software reads the monitors, builds the curves and programs the quotas."""
    v = bench.variant
    stop = []
    boundary = await build_curves(bench, stop)
    await bench.wait_until(boundary + 8)
    bench.model.monitors.boundary()
    counters, instructions, weights = await read_inputs(bench)
    for monitor, _, _, _, _ in TENANTS:
        summed = [sum(counters[monitor][s][k] for s in range(v.num_slices)) for k in range(ENTRIES)]
        curve = [summed[16] + sum(summed[k:16]) for k in range(17)]
        bench.expect(curve == bench.model.monitors.miss_curve(monitor),
                     f"monitor {monitor}: curve {curve}, model {bench.model.monitors.miss_curve(monitor)}")

    # software uses the controller's first position as its own policy
    decision = pctl.decide(bindings(), counters, instructions, weights)
    allocation, sharing = decision.positions()[0]
    sixteenth = v.total_lines // 16
    for index, (_, partid, _, _, _) in enumerate(TENANTS):
        guarantee = (decision.tenants[index].guarantee if sharing else allocation[index]) * sixteenth
        ceiling = v.total_lines if sharing else allocation[index] * sixteenth
        await bench.configure(partid, guarantee=guarantee, ceiling=ceiling)
    fill_stop = []
    for slice_index in TRAFFIC_SLICES:
        for number, (_, partid, _, _, _) in enumerate(TENANTS):
            cocotb.start_soon(fill_stream(bench, slice_index, partid, 0, fill_stop, 16 + number))
    await bench.commit()
    watch = QuotaWatch(bench)
    for _, partid, _, _, _ in TENANTS:
        watch.set_ceiling(partid, bench.model.config.active[partid]["CEILING"])
    for _ in range(2):
        following = bench.next_boundary()
        while bench.cycle() + 700 < following:
            await watch.sample()
            await bench.cycles(300)
        await bench.wait_until(following + 50)
    bench.log.info("software partition %s, %d occupancy samples, %d over a ceiling", allocation, watch.samples,
                   watch.over_samples)
    fill_stop.append(True)
    stop.append(True)


def controller_map():
    """(address, reset value, writable bits) of every controller register."""
    registers = [(pctl.PCTL_CTRL, pctl.RESET_VALUES[pctl.PCTL_CTRL], 0xFF01), (pctl.PCTL_MARGIN, 0x0CCD, 0xFFFF),
                 (pctl.PCTL_BASE_CPI, 0x0100, 0xFFFF), (pctl.PCTL_MISS_PENALTY, 200, 0xFFFF),
                 (pctl.PCTL_QOS_LIMIT, 0x0CCC, 0xFFFF)]
    read_only = [pctl.PCTL_STATUS, pctl.PCTL_FAIR_SPEEDUP, pctl.PCTL_QOS, pctl.PCTL_SCHEDULE, pctl.PCTL_CYCLES]
    read_only += [pctl.PCTL_TENANT_BASE + 4 * m for m in range(pctl.NUM_MONITORS)]
    read_only += list(range(pctl.PCTL_ALLOC_BASE, 0x400, 4))
    return registers + [(address, 0, 0) for address in read_only]


async def controller_registers(bench):
    r = bench.regs
    mapped = {address: (reset, writable) for address, reset, writable in controller_map()}
    if not bench.variant.has_pctl:
        for address in range(pctl.PCTL_CTRL, 0x400, 4):
            value = await bench.apb.read(address, error_expected=True)
            bench.expect(value == 0, f"controller address {address:#07x} reads {value:#x} in edge")
            await bench.apb.write(address, 0xFFFFFFFF, error_expected=True)
        return

    for address in range(pctl.PCTL_CTRL, 0x400, 4):
        if address not in mapped:
            value = await bench.apb.read(address, error_expected=True)
            bench.expect(value == 0, f"unmapped controller address {address:#07x} reads {value:#x}")
            await bench.apb.write(address, 0xFFFFFFFF, error_expected=True)
            continue
        reset, writable = mapped[address]
        value = await bench.apb.read(address)
        bench.expect(value == reset, f"{address:#07x} resets to {value:#x}, expected {reset:#x}")
        if not writable:
            await bench.apb.write(address, 0xFFFFFFFF, error_expected=True)
            value = await bench.apb.read(address)
            bench.expect(value == reset, f"read-only {address:#07x} changed to {value:#x}")
            continue

        # every writable bit, then a write with only lane 1 strobed (ENABLE stays clear)
        await bench.apb.write(address, 0xFFFFFFFE)
        value = await bench.apb.read(address)
        bench.expect(value == 0xFFFFFFFE & writable, f"{address:#07x} reads {value:#x} after writing all ones")
        await bench.apb.write(address, 0x00001200, strobe=0b0010)
        value = await bench.apb.read(address)
        wanted = ((0xFFFFFFFE & ~0xFF00) | 0x1200) & writable
        bench.expect(value == wanted, f"{address:#07x} reads {value:#x} after a lane-1 write, expected {wanted:#x}")
        await bench.apb.write(address, reset)
    value = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(not value & r.IRQ_PCTL_DONE, "PCTL_DONE set with the controller never enabled")


@cocotb.test()
async def test_controller_registers(dut):
    """Controller registers reset, strobe and refuse writes as specified (srv), and are not in the map in edge."""
    await run(dut, controller_registers, budget=30000)


async def partition_control(bench):
    if bench.variant.has_pctl:
        await controller_run(bench)
    else:
        await software_run(bench)


@cocotb.test()
async def test_partition_control(dut):
    """srv: a decision on live monitor data, its COMMITs and the quotas. edge: the same done by software."""
    await run(dut, partition_control, budget=400000, slices=TRAFFIC_SLICES)
