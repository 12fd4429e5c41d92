"""Reset in mid-traffic and register access during the init walk."""

import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from pyuvm import ConfigDB, uvm_root

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
from dv.env.bench import PERIOD_PS, Bench, BllTest, run  # noqa: E402
from dv.model import axi  # noqa: E402


async def random_traffic(bench, slice_index, stop, partids=(1, 2, 3), lines=24):
    """Reads and writes over a few sets from four IDs until stop is set."""
    port = bench.ports[slice_index]
    rng = bench.rng

    async def worker(worker_id):
        while not stop:
            addr = bench.address(slice_index, 400 + rng.randrange(lines) % 8, rng.randrange(lines // 8 + 1))
            partid = rng.choice(partids)
            if rng.random() < 0.4:
                offset = rng.randrange(0, 64, 8)
                size = rng.choice((8, 16, 64 - offset))
                await port.write(addr + offset, bench.random_bytes(min(size, 64 - offset)),
                                 awid=worker_id, partid=partid)
            else:
                await port.read(addr, 64, arid=worker_id, partid=partid)

    return [cocotb.start_soon(worker(k)) for k in range(4)]


async def reset_mid_traffic(bench):
    r = bench.regs
    port = bench.ports[0]

    # configuration that the reset must undo
    await bench.configure(3, weight=7, ceiling=4096)
    await bench.apb.write(r.IRQ_ENABLE, r.IRQ_ERRLOG)
    bench.memory[0].set_latency(read=(20, 120), write=(10, 80))
    stop = []
    workers = await random_traffic(bench, 0, stop)
    await bench.cycles(900)

    # reset while reads, writes and memory requests are in flight
    outstanding = bench.monitor.outstanding_reads() + bench.monitor.outstanding_writes()
    bench.expect(outstanding > 0, "no traffic in flight at the reset")
    coverage.sample_reset("mid_traffic")
    stop.append(True)
    bench.model.disturb(0, "reset")
    await bench.reset(12)
    for worker in workers:
        worker.cancel()

    # registers are back at reset values
    value = await bench.apb.part_cfg(3, "WEIGHT")
    bench.expect(value == r.PART_WEIGHT_RESET, f"PART_CFG[3].WEIGHT {value:#x} after reset")
    value = await bench.apb.read(r.IRQ_ENABLE)
    bench.expect(value == 0, f"IRQ_ENABLE {value:#x} after reset")
    await bench.wait_init()
    bench.model.config.reset()

    # the cache is empty: every line comes from memory, which holds what reached it
    for k in range(8):
        await port.read(bench.address(0, 400 + k, 0), 64, arid=1, partid=1)
    stop.clear()
    workers = await random_traffic(bench, 0, stop)
    await bench.cycles(800)
    stop.append(True)
    for worker in workers:
        await worker


@cocotb.test()
async def test_reset_mid_traffic(dut):
    await run(dut, reset_mid_traffic, budget=30000)


def present(source):
    """What a cocotbext-axi source does at a clock edge with its channel idle."""
    if source.queue.empty():
        return
    source.bus.drive(source.queue.get_nowait())
    source.dequeue_event.set()
    source.valid.value = 1
    source.active = True


async def reset_one_cycle_mid_traffic(bench):
    v = bench.variant
    rng = bench.rng
    for s in bench.slices:
        bench.memory[s].set_latency(read=(20, 120), write=(10, 80))

    for round_index in range(3):
        stop = []
        workers = []
        for s in bench.slices:
            workers += await random_traffic(bench, s, stop)
        await bench.cycles(rng.randint(200, 700))
        outstanding = bench.monitor.outstanding_reads() + bench.monitor.outstanding_writes()
        bench.expect(outstanding > 0, f"round {round_index}: no traffic in flight at the reset")
        coverage.sample_reset("mid_traffic")

        # rst_n is low at exactly one rising edge
        stop.append(True)
        for worker in workers:
            worker.cancel()
        bench.dut.rst_n.value = 0
        await RisingEdge(bench.dut.clk)
        bench.dut.rst_n.value = 1
        bench.log.info("round %d: rst_n low at the edge of cycle %d", round_index, bench.cycle())

        # The sources of cocotbext-axi first drive at the edge after their reset
        # ends, a cycle late, so the queued AR, AW and first W beat are driven
        # here by hand. The sources then hold them until the handshake.
        coverage.sample_reset("first_access")
        port = bench.ports[round_index % len(bench.ports)]
        first_read = bench.address(port.index, 7, round_index)
        first_write = bench.address(port.index, 8, round_index)
        data = bench.random_bytes(64)
        read = cocotb.start_soon(port.read(first_read, 64, arid=3, partid=1))
        write = cocotb.start_soon(port.write(first_write, data, awid=4, partid=2))
        await Timer(1, "ps")
        master = port.master
        sources = {"AR": master.read_if.ar_channel, "AW": master.write_if.aw_channel,
                   "W": master.write_if.w_channel}
        for name, source in sources.items():
            bench.expect(not source.queue.empty(), f"round {round_index}: {name} not queued in the first "
                                                   f"cycle after the reset")
            present(source)
        await RisingEdge(bench.dut.clk)
        release = bench.cycle()
        for name in ("arvalid", "awvalid", "wvalid"):
            bench.expect((int(getattr(bench.dut, "s_axi_" + name).value) >> port.index) & 1,
                         f"round {round_index}: {name} low in the first cycle after the reset")
        result = await read
        written = await write
        bench.expect(result.resp == axi.OKAY, f"round {round_index}: first read after the reset got {result.resp}")
        bench.expect(written.resp == axi.OKAY, f"round {round_index}: first write after the reset got {written.resp}")
        for kind, log in (("AR", [t.ar_cycle for t in bench.read_log if t.addr == first_read]),
                          ("AW", [t.aw_cycle for t in bench.monitor.aw_log if t.addr == first_write])):
            accepted = [cycle - release for cycle in log if cycle >= release]
            bench.expect(accepted and v.init_cycles <= accepted[0] <= v.init_cycles + 8 + 2,
                         f"round {round_index}: first {kind} accepted {accepted[:1]} cycles after the reset, "
                         f"the walk takes {v.init_cycles} + 8")
        status = await bench.apb.read(bench.regs.STATUS)
        bench.expect(bool(status & bench.regs.STATUS_INIT_DONE), f"round {round_index}: STATUS {status:#x} "
                                                                   f"lacks INIT_DONE after the first access")
        back = await port.read(first_write, 64, arid=5, partid=1)
        bench.expect(back.data == data, f"round {round_index}: write accepted right after the walk was lost")

    # a last stretch of traffic, then every line read back
    stop = []
    workers = []
    for s in bench.slices:
        workers += await random_traffic(bench, s, stop)
    await bench.cycles(400)
    stop.append(True)
    for worker in workers:
        await worker
    for s in bench.slices:
        for line in sorted(bench.model.ownership.lines[s]):
            await bench.ports[s].read(line * 64, 64, arid=6, partid=0)


@cocotb.test()
async def test_reset_one_cycle_mid_traffic(dut):
    slices = tuple(range(len(dut.s_axi_arvalid)))
    await run(dut, reset_one_cycle_mid_traffic, budget=40000, slices=slices)


async def apb_during_init(bench):
    r = bench.regs
    v = bench.variant
    dut = bench.dut
    coverage.sample_reset("idle")
    await bench.reset(4)
    release = bench.cycle()

    # global registers answer at once, slice-local reads wait for the walk
    ident = await bench.apb.read(r.ID)
    took = bench.cycle() - release
    bench.expect(ident == r.ID_VALUE, f"ID reads {ident:#x} during the init walk")
    bench.expect(took < 16, f"ID read took {took} cycles during the init walk")
    status = await bench.apb.read(r.STATUS)
    bench.expect(not status & r.STATUS_INIT_DONE, "STATUS.INIT_DONE set during the walk")
    await bench.apb.counter(0, 0, "OCCUPANCY")
    took = bench.cycle() - release
    bench.expect(took >= v.init_cycles, f"slice-local read completed {took} cycles after reset, "
                                        f"before the {v.init_cycles}-cycle walk ended")
    bench.expect(took <= v.init_cycles + 8 + 64, f"slice-local read took {took} cycles")
    status = await bench.apb.read(r.STATUS)
    bench.expect(bool(status & r.STATUS_INIT_DONE), "STATUS.INIT_DONE clear after the walk")

    # every access completes within 64 cycles once the walk is over
    for addr in (r.ID, r.CONFIG, r.counter(v.num_slices - 1, 1, "READ_HIT"), r.part_cfg(2, "MSHR"),
                 r.slice_status(0), r.ERRLOG_INFO, r.INST_COUNT_BASE):
        start = bench.cycle()
        await bench.apb.read(addr)
        bench.expect(bench.cycle() - start <= 66, f"read of {addr:#x} took {bench.cycle() - start} cycles")
    await RisingEdge(dut.clk)
    await bench.ports[0].read(bench.address(0, 1, 0), 64, arid=0, partid=0)


@cocotb.test()
async def test_apb_during_init(dut):
    await run(dut, apb_during_init, budget=20000)


async def first_access(bench, after_traffic):
    """AR and AW held from the first cycle after reset, with no register written."""
    port = bench.ports[0]
    v = bench.variant
    if after_traffic:
        stop = []
        workers = await random_traffic(bench, 0, stop)
        await bench.cycles(600)
        stop.append(True)
        bench.model.disturb(0, "reset")
        bench.dut.rst_n.value = 0
        await bench.cycles(10)
        for worker in workers:
            worker.cancel()
    else:
        bench.dut.rst_n.value = 0
        await bench.cycles(10)
    coverage.sample_reset("first_access")

    # requests are queued before rst_n rises, so VALID is up in the first cycle after it
    a = bench.address(0, 7, 0)
    b = bench.address(0, 8, 0)
    data = bench.random_bytes(64)
    bench.dut.rst_n.value = 1
    await RisingEdge(bench.dut.clk)
    release = bench.cycle()
    read = cocotb.start_soon(port.read(a, 64, arid=3, partid=0))
    write = cocotb.start_soon(port.write(b, data, awid=4, partid=0))
    first = await read
    await write
    ar = [txn for txn in bench.read_log if txn.addr == a]
    bench.expect(first is not None and first.resp == axi.OKAY, "first access after reset failed")
    if ar:
        accepted = ar[-1].ar_cycle - release
        bench.expect(v.init_cycles <= accepted <= v.init_cycles + 8 + 2,
                     f"AR accepted {accepted} cycles after reset, the walk takes {v.init_cycles} + 8")
    back = await port.read(b, 64, arid=3, partid=0)
    bench.expect(back.data == data, "write accepted right after the walk was lost")


# The power-on reset leaves every flop without a reset at its random initial
# value, which a later reset does not. The read and the write are started in
# the first cycle after the release, with no register written.
async def power_on_start(bench):
    dut = bench.dut
    port = bench.ports[0]
    dut.rst_n.value = 0
    await Timer(PERIOD_PS // 2, "ps")
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, "ps").start(start_high=False))
    cocotb.start_soon(bench.monitor.run())
    bench.watchdog_task = cocotb.start_soon(bench.watchdog())
    await bench.cycles(bench.reset_cycles)
    coverage.sample_reset("first_access")
    bench.first_read = bench.address(0, 7, 0)
    bench.first_write = bench.address(0, 8, 0)
    bench.first_data = bench.random_bytes(64)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    bench.release_cycle = bench.cycle()
    bench.first_requests = (
        cocotb.start_soon(port.read(bench.first_read, 64, arid=3, partid=0)),
        cocotb.start_soon(port.write(bench.first_write, bench.first_data, awid=4, partid=0)))


async def first_access_after_power_on(bench):
    v = bench.variant
    port = bench.ports[0]
    read, write = bench.first_requests
    first = await read
    written = await write
    bench.expect(first is not None and first.resp == axi.OKAY, "first read after power-on failed")
    bench.expect(written is not None and written.resp == axi.OKAY, "first write after power-on failed")
    for kind, log in (("AR", [t.ar_cycle for t in bench.read_log if t.addr == bench.first_read]),
                      ("AW", [t.aw_cycle for t in bench.monitor.aw_log if t.addr == bench.first_write])):
        if not log:
            bench.expect(False, f"no {kind} handshake of the first access seen")
            continue
        accepted = log[0] - bench.release_cycle
        bench.expect(v.init_cycles <= accepted <= v.init_cycles + 8 + 2,
                     f"{kind} accepted {accepted} cycles after power-on reset, the walk takes "
                     f"{v.init_cycles} + 8")
    status = await bench.apb.read(bench.regs.STATUS)
    bench.expect(bool(status & bench.regs.STATUS_INIT_DONE), "STATUS.INIT_DONE clear after the first access")
    back = await port.read(bench.first_write, 64, arid=3, partid=0)
    bench.expect(back.data == bench.first_data, "write accepted right after the power-on walk was lost")
    again = await port.read(bench.first_read, 64, arid=3, partid=0)
    bench.expect(again.resp == axi.OKAY, "second read of the first line failed")


@cocotb.test()
async def test_first_cycle_after_power_on(dut):
    bench = Bench(dut, first_access_after_power_on, 20000, name="first_access_after_power_on")
    bench.start = lambda: power_on_start(bench)
    ConfigDB().set(None, "*", "BENCH", bench)
    await uvm_root().run_test(BllTest, keep_singletons=False, keep_set={ConfigDB})


async def one_cycle_resets(bench):
    r = bench.regs
    dut = bench.dut
    rng = bench.rng
    slices = bench.slices

    # Each round resets at a different point of the traffic. More tags than ways in
    # eight sets keep fills, evictions and writebacks going on every slice. The
    # configuration is applied first, so the reset must clear the active copy too.
    for round_index, settle in enumerate((700, 433, 518, 611)):
        await bench.set_epoch(64)
        await bench.configure(3, weight=7, ceiling=4096)
        await bench.commit()
        for index in slices:
            bench.memory[index].set_latency(read=(20, 120), write=(10, 80))
        stop = []
        workers = []
        for index in slices:
            workers += await random_traffic(bench, index, stop, lines=128)
        await bench.cycles(settle + rng.randrange(16))

        outstanding = bench.monitor.outstanding_reads() + bench.monitor.outstanding_writes()
        bench.expect(outstanding > 0, "no traffic in flight at the reset")
        coverage.sample_reset("mid_traffic")
        stop.append(True)
        for index in slices:
            bench.model.disturb(index, "reset")

        # In the second round the reset comes while a COMMIT is pending
        if round_index == 1:
            await bench.apb.set_part_cfg(3, "WEIGHT", 5)
            await bench.apb.commit()
            status = await bench.apb.read(r.COMMIT)
            bench.expect(status & r.COMMIT_PENDING, f"COMMIT {status:#x} not pending before the reset")

        # rst_n is sampled low at exactly one clock edge
        await bench.reset(1)
        for worker in workers:
            worker.cancel()
        low = bench.monitor.reset_cycles
        bench.expect(low == 1, f"rst_n was low at {low} clock edges, not one")
        status = await bench.apb.read(r.STATUS)
        bench.expect(not status & r.STATUS_INIT_DONE, "STATUS.INIT_DONE set right after a one-cycle reset")
        for active in (False, True):
            value = await bench.apb.part_cfg(3, "WEIGHT", active=active)
            bench.expect(value == r.PART_WEIGHT_RESET, f"PART_CFG[3].WEIGHT {value:#x} (active {active}) "
                                                       f"after a one-cycle reset")
        status = await bench.apb.read(r.COMMIT)
        bench.expect(status == 0, f"COMMIT {status:#x} after a one-cycle reset")
        await bench.wait_init()
        bench.model.config.reset()

    # Traffic on every slice after the last reset, run to completion
    stop = []
    workers = []
    for index in slices:
        workers += await random_traffic(bench, index, stop, lines=128)
    await bench.cycles(800)
    stop.append(True)
    for worker in workers:
        await worker
    await RisingEdge(dut.clk)


@cocotb.test()
async def test_one_cycle_reset_checkers(dut):
    slices = tuple(range(len(dut.s_axi_arvalid)))
    await run(dut, one_cycle_resets, budget=60000, slices=slices)
