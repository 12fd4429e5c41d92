"""Register map, shadow and COMMIT, epochs and the sideband."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
from dv.env.bench import run  # noqa: E402
from dv.model.llc_model import ConfigModel  # noqa: E402

FIELDS = ConfigModel.FIELDS


async def controller_registers(bench):
    """Controller registers (srv): reset values, RW fields and RO refusals."""
    r = bench.regs
    resets = {
        "PCTL_CTRL": r.PCTL_CTRL_EPOCHS_RESET << r.PCTL_CTRL_EPOCHS_LSB,
        "PCTL_MARGIN": r.PCTL_MARGIN_RESET,
        "PCTL_BASE_CPI": r.PCTL_BASE_CPI_RESET,
        "PCTL_MISS_PENALTY": r.PCTL_MISS_PENALTY_RESET,
        "PCTL_QOS_LIMIT": r.PCTL_QOS_LIMIT_RESET,
        "PCTL_STATUS": 0, "PCTL_FAIR_SPEEDUP": 0, "PCTL_QOS": 0, "PCTL_SCHEDULE": 0, "PCTL_CYCLES": 0,
    }
    for name, wanted in resets.items():
        value = await bench.apb.read(getattr(r, name))
        bench.expect(value == wanted, f"{name} resets to {value:#x}, expected {wanted:#x}")
    for monitor in (0, 7):
        value = await bench.apb.read(r.PCTL_TENANT_BASE + 4 * monitor)
        bench.expect(value == 0, f"PCTL_TENANT[{monitor}] resets to {value:#x}")
        value = await bench.apb.read(r.PCTL_ALLOC_BASE + 7 * r.PCTL_ALLOC_STRIDE + 4 * monitor)
        bench.expect(value == 0, f"PCTL_ALLOC[7][{monitor}] resets to {value:#x}")
    # RW fields, with ENABLE left clear so that no decision starts
    for name in ("PCTL_MARGIN", "PCTL_BASE_CPI", "PCTL_MISS_PENALTY", "PCTL_QOS_LIMIT"):
        await bench.apb.write(getattr(r, name), 0xABCD1234)
        value = await bench.apb.read(getattr(r, name))
        bench.expect(value == 0x1234, f"{name} reads {value:#x} after a write of 0xABCD1234")
        await bench.apb.write(getattr(r, name), resets[name])
    await bench.apb.write(r.PCTL_CTRL, 0x0000FF00)
    value = await bench.apb.read(r.PCTL_CTRL)
    bench.expect(value == 0xFF00, f"PCTL_CTRL reads {value:#x} after a write of 0xFF00")
    await bench.apb.write(r.PCTL_CTRL, resets["PCTL_CTRL"])
    for name in ("PCTL_STATUS", "PCTL_FAIR_SPEEDUP", "PCTL_QOS", "PCTL_SCHEDULE", "PCTL_CYCLES"):
        await bench.apb.write(getattr(r, name), 1, error_expected=True)
    await bench.apb.read(r.PCTL_CTRL + 0x28, error_expected=True)


async def identity_and_reset_values(bench):
    r = bench.regs
    v = bench.variant
    config = await bench.apb.read(r.CONFIG)
    expected = r.CONFIG_SRV_VALUE if v.name == "srv" else r.CONFIG_EDGE_VALUE
    bench.expect(config == expected, f"CONFIG {config:#x}, expected {expected:#x}")
    status = await bench.apb.read(r.STATUS)
    bench.expect(status == r.STATUS_INIT_DONE, f"STATUS {status:#x} after the init walk")
    epoch = await bench.apb.read(r.EPOCH_LEN)
    bench.expect(epoch == r.EPOCH_LEN_RESET, f"EPOCH_LEN resets to {epoch:#x}")
    for name in ("COMMIT", "MAINT_CMD", "MAINT_STATUS", "IRQ_STATUS", "IRQ_ENABLE", "ERRLOG_STATUS",
                 "ERRLOG_INFO", "PARTID_ERR_COUNT", "SCRUB_INTERVAL"):
        value = await bench.apb.read(getattr(r, name))
        bench.expect(value == 0, f"{name} resets to {value:#x}")

    # PART_CFG and PART_ACTIVE of every PARTID
    model = ConfigModel(v, r)
    for partid in range(v.num_partids):
        for field in FIELDS:
            for active in (False, True):
                value = await bench.apb.part_cfg(partid, field, active)
                wanted = model.reset_value(field)
                bench.expect(value == wanted, f"PART_{'ACTIVE' if active else 'CFG'}[{partid}].{field} "
                                              f"resets to {value:#x}, expected {wanted:#x}")
    for monitor in range(r.UMON_COUNT):
        value = await bench.apb.read(r.umon_bind(monitor))
        bench.expect(value == 0, f"UMON_BIND[{monitor}] resets to {value:#x}")

    if v.has_pctl:
        await controller_registers(bench)
    else:
        await bench.apb.read(r.PCTL_CTRL, error_expected=True)

    # maintenance registers keep their fields, MAINT_STATUS is read-only
    maint_fields = {"MAINT_CMD": 0x000F1F0F, "MAINT_ADDR_LO": 0xFFFFFFC0, "MAINT_ADDR_HI": 0xFF,
                    "MAINT_END_LO": 0xFFFFFFC0, "MAINT_END_HI": 0xFF, "SCRUB_INTERVAL": 0x00FFFFFF}
    for name, fields in maint_fields.items():
        value = await bench.apb.read(getattr(r, name))
        bench.expect(value == 0, f"{name} resets to {value:#x}")
        await bench.apb.write(getattr(r, name), 0x0000FFFF)
        value = await bench.apb.read(getattr(r, name))
        bench.expect(value == 0x0000FFFF & fields, f"{name} reads {value:#x} after writing 0xffff")
        await bench.apb.write(getattr(r, name), 0)
    await bench.apb.write(r.MAINT_STATUS, 0x0000FFFF, error_expected=True)
    value = await bench.apb.read(r.MAINT_STATUS)
    bench.expect(value == 0, f"MAINT_STATUS reads {value:#x} with no command run")
    for monitor in range(r.UMON_COUNT):
        value = await bench.apb.read(r.SLICE_BASE + r.SLICE_UMON_BASE + monitor * r.SLICE_UMON_STRIDE)
        bench.expect(value == 0, f"monitor {monitor} snapshot reads {value:#x}")

    # unmapped and read-only addresses
    await bench.apb.read(0x00F00, error_expected=True)
    await bench.apb.write(r.ID, 0, error_expected=True)
    await bench.apb.write(r.part_cfg(0, "CEILING", active=True), 5, error_expected=True)
    await bench.apb.write(r.counter(0, 0, "OCCUPANCY"), 5, error_expected=True)
    if v.num_partids < 32:
        await bench.apb.read(r.part_cfg(v.num_partids, "CEILING"), error_expected=True)
    if v.num_slices < 8:
        await bench.apb.read(r.counter(v.num_slices, 0, "OCCUPANCY"), error_expected=True)
    await bench.apb.write(r.MAINT_CMD, r.MAINT_GO, error_expected=True)
    await bench.apb.read(r.ID + 2, error_expected=True)
    await bench.apb.write(r.IRQ_ENABLE + 1, 1, error_expected=True)
    await bench.apb.read(r.slice_status(0) + 4, error_expected=True)

    # quota view and unregulated writes start at 0 like every counter
    for slice_index in range(v.num_slices):
        for partid in (0, v.num_partids - 1):
            for name in ("VIEW", "UNREGULATED", "STASH_OCC"):
                value = await bench.mapped_counter(slice_index, partid, name)
                bench.expect(value == 0, f"slice {slice_index} PARTID {partid}: {name} reads "
                                         f"{value:#x} after reset")


@cocotb.test()
async def test_identity_and_reset_values(dut):
    await run(dut, identity_and_reset_values, budget=30000)


async def shadow_and_strobes(bench):
    r = bench.regs
    model = bench.model.config
    partid = bench.variant.num_partids - 1

    # masked fields, byte strobes, active copy untouched
    writes = {"GUARANTEE": 0xFFFFFFFF, "CEILING": 0x12345678, "MSHR": 0xFFFFFFFF,
              "FILL_BW": 0x7FFFFFFF, "WB_BW": 0xFFFFFFFF, "STASH_QUOTA": 0xABCDEF01,
              "WEIGHT": 0x1FF, "OUTSTANDING": 0xFFFFFFFF}
    for field, value in writes.items():
        await bench.apb.write(r.part_cfg(partid, field), value)
        model.write(partid, field, value)
    await bench.apb.write(r.part_cfg(partid, "CEILING"), 0x00AA0000, strobe=0b0100)
    model.write(partid, "CEILING", 0x00AA0000, strobe=0b0100)
    for field in writes:
        value = await bench.apb.part_cfg(partid, field)
        bench.expect(value == model.shadow[partid][field],
                     f"PART_CFG[{partid}].{field} reads {value:#x}, expected {model.shadow[partid][field]:#x}")
        active = await bench.apb.part_cfg(partid, field, active=True)
        bench.expect(active == model.active[partid][field], f"PART_ACTIVE[{partid}].{field} changed "
                                                            f"without a COMMIT")

    # monitor bindings are shadowed like PART_CFG
    await bench.apb.write(r.umon_bind(3), r.UMON_BIND_ENABLE | 7)
    value = await bench.apb.read(r.umon_bind(3))
    bench.expect(value == r.UMON_BIND_ENABLE | 7, f"UMON_BIND[3] reads {value:#x}")
    active = await bench.apb.read(r.umon_bind(3, active=True))
    bench.expect(active == 0, "UMON_BIND_ACTIVE changed without a COMMIT")
    await bench.apb.write(r.umon_bind(3), 0)

    # IRQ_ENABLE honours PSTRB; PCTL_DONE is reserved in edge
    implemented = 0x3F if bench.variant.has_pctl else 0x3F & ~r.IRQ_PCTL_DONE
    await bench.apb.write(r.IRQ_ENABLE, 0x3F)
    await bench.apb.write(r.IRQ_ENABLE, 0x00, strobe=0b0010)
    value = await bench.apb.read(r.IRQ_ENABLE)
    bench.expect(value == implemented, f"IRQ_ENABLE {value:#x} after a write with lane 0 strobed off, "
                                       f"expected {implemented:#x}")
    await bench.apb.write(r.IRQ_ENABLE, 0)

    # restore a legal shadow so the end-of-test state is usable
    for field in writes:
        value = model.reset_value(field)
        await bench.apb.write(r.part_cfg(partid, field), value)
        model.write(partid, field, value)


@cocotb.test()
async def test_shadow_and_strobes(dut):
    await run(dut, shadow_and_strobes, budget=20000)


async def commit_mid_traffic(bench):
    r = bench.regs
    port = bench.ports[0]
    length = 700
    await bench.set_epoch(length)
    epoch_start = bench.cycle()

    # background traffic
    stop = []

    async def traffic():
        k = 0
        while not stop:
            addr = bench.address(0, 300 + k % 40, k % 3)
            if k % 4 == 0:
                await port.write(addr + 8 * (k % 8), bench.random_bytes(8), awid=k % 8, partid=3)
            else:
                await port.read(addr, 64, arid=k % 8, partid=3)
            k += 1

    task = cocotb.start_soon(traffic())
    await bench.cycles(150)

    # new shadow for two PARTIDs, GO, then PENDING until the first boundary after the check
    await bench.configure(3, mshr=(16 << 8) | 4, guarantee=1024, ceiling=8192)
    await bench.configure(5, outstanding=(8 << 16) | 32, weight=3)
    _, accepted = bench.model.config.expected_commit_status()
    bench.expect(accepted, "test configuration should be accepted")
    bench.model.config.go()
    await bench.apb.write(r.COMMIT, r.COMMIT_GO)
    checked = bench.cycle() + bench.variant.num_partids
    boundary = epoch_start + ((checked - epoch_start) // length + 1) * length
    status = await bench.apb.read(r.COMMIT)
    bench.expect(status == r.COMMIT_PENDING, f"COMMIT reads {status:#x} right after GO")
    value = await bench.apb.read(r.STATUS)
    bench.expect(bool(value & r.STATUS_COMMIT_PENDING), "STATUS.COMMIT_PENDING not set")

    # shadow writes are refused and a second GO is ignored while pending
    await bench.apb.write(r.part_cfg(4, "WEIGHT"), 9, error_expected=True)
    await bench.apb.write(r.COMMIT, r.COMMIT_GO)
    while bench.cycle() < boundary - 8:
        status = await bench.apb.read(r.COMMIT)
        bench.expect(status == r.COMMIT_PENDING,
                     f"COMMIT {status:#x} at cycle {bench.cycle()}, boundary expected at {boundary}")
    while bench.cycle() < boundary + 8:
        await RisingEdge(bench.dut.clk)
    status = await bench.apb.read(r.COMMIT)
    bench.expect(status == r.COMMIT_APPLIED, f"COMMIT reads {status:#x} after the boundary at {boundary}")
    weight = await bench.apb.part_cfg(4, "WEIGHT")
    bench.expect(weight == r.PART_WEIGHT_RESET, "shadow write while pending was not dropped")
    bench.apply_config()
    coverage.sample_commit("applied_under_traffic")
    for partid in (3, 4, 5):
        for field in FIELDS:
            value = await bench.apb.part_cfg(partid, field, active=True)
            wanted = bench.model.config.active[partid][field]
            bench.expect(value == wanted, f"PART_ACTIVE[{partid}].{field} {value:#x}, expected {wanted:#x}")
    before = (bench.cycle() - epoch_start - 4) // length
    count = await bench.apb.read(r.EPOCH_COUNT)
    after = (bench.cycle() - epoch_start + 4) // length
    bench.expect(before <= count <= after,
                 f"EPOCH_COUNT {count} at {bench.cycle() - epoch_start} cycles of {length}-cycle epochs")
    stop.append(True)
    await task


@cocotb.test()
async def test_commit_mid_traffic(dut):
    await run(dut, commit_mid_traffic, budget=20000)


async def commit_rejected(bench):
    r = bench.regs
    await bench.apb.write(r.IRQ_ENABLE, r.IRQ_COMMIT_REJ)

    # reservations 40 + 30 reject at PARTID 5
    await bench.configure(2, mshr=(64 << 8) | 40)
    await bench.configure(5, mshr=(64 << 8) | 30)
    status = await bench.commit()
    bench.expect(status & r.COMMIT_REJECTED, "over-reserved COMMIT accepted")
    coverage.sample_commit("rejected")
    pending = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(bool(pending & r.IRQ_COMMIT_REJ), "IRQ_STATUS.COMMIT_REJ not set")
    await bench.cycles(2)
    bench.expect(int(bench.dut.irq.value) == 1, "irq low after an enabled rejection")
    active = await bench.apb.part_cfg(2, "MSHR", active=True)
    bench.expect(active == r.PART_MSHR_RESET, "rejected COMMIT changed PART_ACTIVE")

    # every other reason, one at a time
    cases = [
        (7, dict(mshr=(4 << 8) | 5)),
        (7, dict(mshr=0)),
        (9, dict(guarantee=100, ceiling=50)),
        (1, dict(ceiling=bench.variant.total_lines + 1)),
        (6, dict(outstanding=0)),
        (6, dict(outstanding=(33 << 16) | 8)),
        (4, dict(fill_bw=16 << 16)),
        (0, dict(guarantee=bench.variant.total_lines)),
    ]
    await bench.configure(2, mshr=r.PART_MSHR_RESET)
    await bench.configure(5, mshr=r.PART_MSHR_RESET)
    for partid, fields in cases:
        await bench.configure(partid, **fields)
        if "guarantee" in fields and fields["guarantee"] == bench.variant.total_lines:
            await bench.configure(1, guarantee=1)
        await bench.commit()
        for name in fields:
            await bench.configure(partid, **{name: bench.model.config.reset_value(name.upper())})
        await bench.configure(1, guarantee=0)
    await bench.apb.write(r.IRQ_STATUS, r.IRQ_COMMIT_REJ)


@cocotb.test()
async def test_commit_rejected(dut):
    await run(dut, commit_rejected, budget=20000)


async def sideband_counts(bench):
    r = bench.regs
    dut = bench.dut
    v = bench.variant
    length = 400
    await bench.set_epoch(length)
    start = bench.cycle()
    totals = {}
    await RisingEdge(dut.clk)

    # records in the middle of the first epoch only
    for k in range(60):
        partid = (k * 7) % 32
        count = 1000 + 37 * k
        dut.s_inst_valid.value = 1
        dut.s_inst_partid.value = partid
        dut.s_inst_count.value = count
        if partid < v.num_partids:
            totals[partid] = totals.get(partid, 0) + count
        await RisingEdge(dut.clk)
    dut.s_inst_valid.value = 0
    bench.expect(bench.cycle() - start < length - 20, "records ran into the epoch boundary")
    while bench.cycle() < start + length + 10:
        await RisingEdge(dut.clk)
    for partid in range(v.num_partids):
        value = await bench.apb.read(r.INST_COUNT_BASE + partid * r.INST_COUNT_STRIDE)
        bench.expect(value == totals.get(partid, 0),
                     f"INST_COUNT[{partid}] {value}, expected {totals.get(partid, 0)}")

    # the next epoch had no records
    while bench.cycle() < start + 2 * length + 10:
        await RisingEdge(dut.clk)
    value = await bench.apb.read(r.INST_COUNT_BASE)
    bench.expect(value == 0, f"INST_COUNT[0] {value} after an empty epoch")


@cocotb.test()
async def test_sideband_counts(dut):
    await run(dut, sideband_counts, budget=20000)


async def controller_updates(bench):
    """srv: a decision on empty snapshots and its update through the shadow path.

    With no instructions and no misses every C(k) is 0, so thr(k) is 0xFFFFFF
    at every capacity and every tenant is a supplier with g = e = 0. The round
    is then one sharing epoch (M 0, N 1) whose update writes guarantee 0 and
    ceiling 262144 for each tenant, with fair speedup 1.0 and QoS 0. Sharing
    grants all tie at a gain of 0, so tenant 0 takes all 16 sixteenths.
    """
    r = bench.regs
    if not bench.variant.has_pctl:
        await bench.apb.read(r.PCTL_STATUS, error_expected=True)
        await bench.apb.write(r.PCTL_CTRL, 1, error_expected=True)
        return
    partids = [4, 9, 17, 30]
    await bench.apb.write(r.EPOCH_LEN, 3000)
    bench.epoch_length = 3000
    for monitor, partid in enumerate(partids):
        await bench.apb.write(r.umon_bind(monitor), r.UMON_BIND_ENABLE | partid)
        await bench.configure(partid, ceiling=100000)
    await bench.commit()
    for partid in partids:
        ceiling = await bench.apb.part_cfg(partid, "CEILING", active=True)
        bench.expect(ceiling == 100000, f"PART_ACTIVE[{partid}].CEILING {ceiling} before the controller")

    await bench.apb.write(r.IRQ_ENABLE, r.IRQ_PCTL_DONE)
    await bench.apb.write(r.PCTL_CTRL, (1 << r.PCTL_CTRL_EPOCHS_LSB) | r.PCTL_CTRL_ENABLE)

    # the controller owns GUARANTEE and CEILING of watched PARTIDs, nothing else
    await bench.apb.write(r.part_cfg(9, "GUARANTEE"), 0, error_expected=True)
    await bench.apb.write(r.part_cfg(30, "CEILING"), 0, strobe=0, error_expected=True)
    await bench.apb.write(r.part_cfg(9, "WEIGHT"), 1)
    await bench.apb.write(r.part_cfg(5, "CEILING"), bench.variant.total_lines)

    start = bench.cycle()
    while not (await bench.apb.read(r.IRQ_STATUS)) & r.IRQ_PCTL_DONE:
        if bench.cycle() - start > 30000:
            bench.expect(False, "no PCTL_DONE within 30000 cycles of ENABLE")
            return
        await bench.cycles(200)
    await bench.cycles(2)
    bench.expect(int(bench.dut.irq.value) == 1, "irq low after an enabled PCTL_DONE")
    status = await bench.apb.read(r.PCTL_STATUS)
    bench.expect(status & 0x1E == r.PCTL_STATUS_VALID, f"PCTL_STATUS {status:#x} after a decision")
    bench.expect((status >> r.PCTL_STATUS_TENANTS_LSB) & 0xF == 4, f"PCTL_STATUS {status:#x}: 4 tenants")
    taken = await bench.apb.read(r.PCTL_CYCLES)
    bench.expect(0 < taken <= 20000, f"PCTL_CYCLES {taken}")
    schedule = await bench.apb.read(r.PCTL_SCHEDULE)
    bench.expect(schedule & 0xFF == 0x10, f"PCTL_SCHEDULE {schedule:#x}: M 0 N 1")
    fair = await bench.apb.read(r.PCTL_FAIR_SPEEDUP)
    bench.expect(fair == 0x10000, f"PCTL_FAIR_SPEEDUP {fair:#x}")
    for monitor in range(4):
        value = await bench.apb.read(r.PCTL_ALLOC_BASE + 4 * monitor)
        wanted = 0x100 | (16 if monitor == 0 else 0)
        bench.expect(value == wanted, f"PCTL_ALLOC[0][{monitor}] {value:#x}, expected {wanted:#x}")

    # the update lands at a boundary through COMMIT
    start = bench.cycle()
    while True:
        ceilings = [await bench.apb.part_cfg(partid, "CEILING", active=True) for partid in partids]
        if all(value == bench.variant.total_lines for value in ceilings):
            break
        if bench.cycle() - start > 12000:
            bench.expect(False, f"controller ceilings not applied, PART_ACTIVE ceilings {ceilings}")
            break
        await bench.cycles(500)
    for partid in partids:
        guarantee = await bench.apb.part_cfg(partid, "GUARANTEE", active=True)
        bench.expect(guarantee == 0, f"PART_ACTIVE[{partid}].GUARANTEE {guarantee}")
    await bench.apb.write(r.PCTL_CTRL, r.PCTL_CTRL_EPOCHS_RESET << r.PCTL_CTRL_EPOCHS_LSB)
    for monitor in range(4):
        await bench.apb.write(r.umon_bind(monitor), 0)
    await bench.apb.write(r.part_cfg(9, "GUARANTEE"), 0)


@cocotb.test()
async def test_controller_updates(dut):
    await run(dut, controller_updates, budget=80000)
