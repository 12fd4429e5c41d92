"""The hypervisor's tenant set-up over APB, and COMMIT at the next epoch boundary."""

import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import PERIOD_PS, run  # noqa: E402
from dv.model import variant as variants  # noqa: E402
from dv.model.regmap import RegisterMap  # noqa: E402
from dv.model.umon_model import MONITORS, sampled_set  # noqa: E402

MIB_LINES = (1 << 20) // 64
TENANT = 7
MONITOR = 3
FILL_RATE = 0x0CCD
FILL_BURST = 4


def tenant_fields():
    return dict(guarantee=MIB_LINES, ceiling=6 * MIB_LINES, mshr=(64 << 8) | 4,
                fill_bw=(FILL_BURST << 16) | FILL_RATE)


def tenant_bindings():
    bindings = [(0, 0)] * MONITORS
    bindings[MONITOR] = (1, TENANT)
    return bindings


async def tenant_accesses(bench, count, set_index, first_tag):
    """Reads of the tenant to one sampled set of every slice, one at a time per slice."""
    async def one_slice(slice_index):
        for k in range(count):
            tag = (first_tag + k % 3) * bench.variant.num_slices + slice_index
            await bench.ports[slice_index].read(bench.variant.line_address(slice_index, set_index, tag), 64,
                                                arid=1, partid=TENANT)

    tasks = [cocotb.start_soon(one_slice(s)) for s in bench.slices]
    for task in tasks:
        await task


async def tenant_setup(bench):
    r = bench.regs
    v = bench.variant
    length = 4000
    set_index = next(s for s in range(5, v.sets) if sampled_set(v, s) is not None)
    await bench.set_epoch(length)

    # PART_CFG of the tenant and its monitor
    await bench.configure(TENANT, **tenant_fields())
    await bench.bind_monitors(tenant_bindings())
    if 6 * MIB_LINES > v.total_lines:
        # edge holds 4 MiB, so the 6 MiB ceiling is out of range
        status = await bench.commit()
        bench.expect(status & r.COMMIT_ERR_CEIL_RANGE and (status >> r.COMMIT_ERR_PARTID_LSB) & 0x1F == TENANT,
                     f"COMMIT {status:#x} for a ceiling above the cache, expected ERR_CEIL_RANGE at PARTID {TENANT}")
        await bench.configure(TENANT, ceiling=v.total_lines)

    # GO early in an epoch, then tenant traffic that the disabled monitor must not see
    await bench.wait_until(bench.next_boundary() + 20)
    _, accepted = bench.model.config.expected_commit_status()
    bench.expect(accepted, "the tenant set-up should be accepted")
    await bench.apb.write(r.COMMIT, r.COMMIT_GO)
    apply = bench.next_boundary()
    await tenant_accesses(bench, 3, set_index, 1)
    bench.expect(bench.cycle() < apply - 200, "traffic before the apply ran too close to the boundary")
    await bench.wait_until(apply - 60)
    status = await bench.apb.read(r.COMMIT)
    bench.expect(status == r.COMMIT_PENDING, f"COMMIT {status:#x} just before the boundary, expected PENDING")
    active = await bench.apb.part_cfg(TENANT, "GUARANTEE", active=True)
    bench.expect(active == 0, f"PART_ACTIVE[{TENANT}].GUARANTEE {active} before the boundary")

    # the apply, in every slice at once
    await bench.wait_until(apply + 8)
    bench.model.config.apply()
    bench.model.monitors.boundary()
    bench.model.monitors.bind(tenant_bindings())
    status = await bench.apb.read(r.COMMIT)
    bench.expect(status == r.COMMIT_APPLIED, f"COMMIT {status:#x} after the boundary, expected APPLIED")
    for field in bench.model.config.FIELDS:
        value = await bench.apb.part_cfg(TENANT, field, active=True)
        wanted = bench.model.config.active[TENANT][field]
        bench.expect(value == wanted, f"PART_ACTIVE[{TENANT}].{field} {value:#x}, expected {wanted:#x}")
    binding = await bench.apb.read(r.umon_bind(MONITOR, active=True))
    bench.expect(binding == r.UMON_BIND_ENABLE | TENANT, f"UMON_BIND_ACTIVE[{MONITOR}] {binding:#x}")
    for slice_index in range(v.num_slices):
        snapshot = await bench.read_snapshot(slice_index, MONITOR)
        bench.expect(not any(snapshot), f"slice {slice_index}: monitor {MONITOR} counted {snapshot} "
                                        f"before its binding applied")

    # every slice samples the tenant from the apply on
    await tenant_accesses(bench, 5, set_index, 1)
    following = bench.next_boundary()
    bench.expect(bench.cycle() < following - 200, "traffic after the apply ran too close to the next boundary")
    await bench.wait_until(following + 8)
    bench.model.monitors.boundary()
    for slice_index in range(v.num_slices):
        snapshot = await bench.read_snapshot(slice_index, MONITOR)
        wanted = bench.model.monitors.snapshot(slice_index, MONITOR)
        bench.expect(snapshot == wanted, f"slice {slice_index}: monitor {MONITOR} snapshot {snapshot}, model {wanted}")
        if slice_index in bench.slices:
            bench.expect(any(snapshot), f"slice {slice_index}: the binding did not take effect")


@cocotb.test()
async def test_tenant_setup(dut):
    """PART_CFG and monitor binding of PARTID 7, applied by COMMIT at the next boundary in every slice."""
    variant = variants.current(dut)
    await run(dut, tenant_setup, budget=60000, slices=tuple(range(variant.num_slices)))


# The long epoch runs without the AXI agents or the APB master, whose
# per-cycle coroutines would make a million cycles take many minutes. Every
# input is driven after a falling edge.
IDLE_INPUTS = ("s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "s_axi_bready", "s_axi_rready",
               "m_axi_awready", "m_axi_wready", "m_axi_arready", "m_axi_bvalid", "m_axi_rvalid",
               "s_inst_valid", "s_inst_partid", "s_inst_count", "s_apb_psel", "s_apb_penable")


def now():
    return int(get_sim_time("ps")) // PERIOD_PS


async def wait_until(cycle):
    if cycle > now():
        await Timer((cycle - now()) * PERIOD_PS, "ps")


async def apb_access(dut, address, write=False, data=0):
    """One APB transfer. Returns (PRDATA, PSLVERR)."""
    await FallingEdge(dut.clk)
    dut.s_apb_paddr.value = address
    dut.s_apb_pwrite.value = int(write)
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_pprot.value = 0
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    for _ in range(1000):
        await ReadOnly()
        if int(dut.s_apb_pready.value):
            result = int(dut.s_apb_prdata.value), int(dut.s_apb_pslverr.value)
            await FallingEdge(dut.clk)
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            return result
        await FallingEdge(dut.clk)
    raise AssertionError(f"APB access to {address:#x} got no PREADY")


@cocotb.test()
async def test_epoch_apply_wait(dut):
    """With EPOCH_LEN = 2^20 the set-up COMMIT stays pending for the whole epoch and applies at its end."""
    regs = RegisterMap()
    variant = variants.current(dut)
    dut.rst_n.value = 0
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    await Timer(PERIOD_PS // 2, "ps")
    Clock(dut.clk, PERIOD_PS, "ps").start(start_high=False)
    await wait_until(8)
    dut.rst_n.value = 1
    await wait_until(variant.init_cycles + 60)
    problems = []

    def expect(condition, text):
        if not condition:
            dut._log.error(text)
            problems.append(text)

    async def read(address):
        value, error = await apb_access(dut, address)
        expect(not error, f"read of {address:#x} got PSLVERR")
        return value

    async def write(address, value):
        _, error = await apb_access(dut, address, True, value)
        expect(not error, f"write of {address:#x} got PSLVERR")

    status = await read(regs.STATUS)
    expect(status & regs.STATUS_INIT_DONE, f"STATUS {status:#x} after the init walk")

    # the requirements' order: PART_CFG, binding, EPOCH, COMMIT
    fields = tenant_fields()
    if 6 * MIB_LINES > variant.total_lines:
        fields["ceiling"] = variant.total_lines
    for name, value in fields.items():
        await write(regs.part_cfg(TENANT, name.upper()), value)
    await write(regs.umon_bind(MONITOR), regs.UMON_BIND_ENABLE | TENANT)
    length = 1 << 20
    await write(regs.EPOCH_LEN, length)
    start = now()
    count = await read(regs.EPOCH_COUNT)
    await write(regs.COMMIT, regs.COMMIT_GO)
    boundary = start + length

    for cycle in (start + 2000, boundary - 300):
        await wait_until(cycle)
        status = await read(regs.COMMIT)
        expect(status == regs.COMMIT_PENDING, f"COMMIT {status:#x} at {cycle - start} cycles into the epoch")
        active = await read(regs.part_cfg(TENANT, "GUARANTEE", active=True))
        expect(active == 0, f"PART_ACTIVE[{TENANT}].GUARANTEE {active} at {cycle - start} cycles into the epoch")
        binding = await read(regs.umon_bind(MONITOR, active=True))
        expect(binding == 0, f"UMON_BIND_ACTIVE[{MONITOR}] {binding:#x} before the boundary")
    value = await read(regs.EPOCH_COUNT)
    expect(value == count, f"EPOCH_COUNT moved from {count} to {value} inside the long epoch")

    await wait_until(boundary + 50)
    status = await read(regs.COMMIT)
    expect(status == regs.COMMIT_APPLIED, f"COMMIT {status:#x} after the 2^20 boundary")
    active = await read(regs.part_cfg(TENANT, "GUARANTEE", active=True))
    expect(active == MIB_LINES, f"PART_ACTIVE[{TENANT}].GUARANTEE {active} after the boundary")
    ceiling = await read(regs.part_cfg(TENANT, "CEILING", active=True))
    expect(ceiling == fields["ceiling"], f"PART_ACTIVE[{TENANT}].CEILING {ceiling} after the boundary")
    binding = await read(regs.umon_bind(MONITOR, active=True))
    expect(binding == regs.UMON_BIND_ENABLE | TENANT, f"UMON_BIND_ACTIVE[{MONITOR}] {binding:#x} after the boundary")
    value = await read(regs.EPOCH_COUNT)
    expect(value == count + 1, f"EPOCH_COUNT {value} after the boundary, expected {count + 1}")
    assert not problems, "%d checks failed, first: %s" % (len(problems), problems[0])
