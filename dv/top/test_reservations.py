"""MSHR reservations and caps beside an aggressor that wants every MSHR."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import TestFailure, run  # noqa: E402

MSHRS = 64
MEMORY_LATENCY = 300
AGGRESSOR, TENANT = 1, 2


def report(bench, text):
    bench.log.info(text)
    print(text)


def mshr_field(reserve, cap):
    return (cap << 8) | reserve


def memory_reads_of(bench, slice_index, partid):
    return sum(1 for r in bench.monitor.mem_reads[slice_index].values() if r["user"] & 0x1F == partid)


class CapWatch:
    """Checks at every memory AR that no PARTID has more line reads outstanding on
    the slice than its MSHR cap in force. Each outstanding read holds an MSHR.

    MSHRs allocated before an apply stay until they free, so after a cap is
    lowered the reads of those MSHRs are marked old and are allowed while they
    last. A new MSHR is allocated only while the PARTID holds fewer than the new
    cap, so the reads outstanding are at most the larger of the new cap and the
    old reads still outstanding. The old reads are those at memory when the
    apply is seen, and after it at most as many more as the old cap leaves room
    for, the MSHRs that were allocated and had not yet sent their read."""

    def __init__(self, bench, slice_index):
        self.bench = bench
        self.slice_index = slice_index
        self.highest = {}
        self.unsent = {}
        self.old_seen = 0
        bench.monitor.add_listener(self)

    def applied(self, old_config):
        """Call after the model applied a COMMIT, with the active copy from before it."""
        reads = self.bench.monitor.mem_reads[self.slice_index].values()
        for partid, cfg in enumerate(old_config):
            held = sum(1 for r in reads if r["user"] & 0x1F == partid)
            self.unsent[partid] = max(0, ((cfg["MSHR"] >> 8) & 0x7F) - held)
        for request in reads:
            request["old"] = True

    def on_memory_read(self, slice_index, request):
        if slice_index != self.slice_index:
            return
        bench = self.bench
        partid = request["user"] & 0x1F
        if self.unsent.get(partid, 0) > 0:
            self.unsent[partid] -= 1
            request["old"] = True
        reads = [r for r in bench.monitor.mem_reads[slice_index].values() if r["user"] & 0x1F == partid]
        count = len(reads)
        old = sum(1 for r in reads if r.get("old"))
        self.highest[partid] = max(self.highest.get(partid, 0), count)
        cap = max((cfg["MSHR"] >> 8) & 0x7F for cfg in self.configs(partid))
        if count > cap:
            self.old_seen = max(self.old_seen, old)
        if count > max(cap, old):
            bench.expect(False, f"cycle {request['cycle']}: PARTID {partid} has {count} memory reads "
                                f"outstanding on slice {slice_index}, {old} of them from before the "
                                f"apply, and its MSHR cap is {cap} (ARID {request['id']})")

    def configs(self, partid):
        config = self.bench.model.config
        copies = [config.active[partid]]
        if config.incoming is not None:
            copies.append(config.incoming[partid])
        return copies


async def set_config(bench, **partids):
    await bench.set_epoch(64)
    for key, fields in partids.items():
        await bench.configure(int(key[1:]), **fields)
    status = await bench.commit()
    bench.expect(status & bench.regs.COMMIT_APPLIED, f"configuration not applied, COMMIT {status:#x}")


async def flood(bench, slice_index, partid, ids, depth, stop, first_tag=1000):
    """ids x depth read misses in flight on distinct lines until stop is set."""
    port = bench.ports[slice_index]
    sets = bench.variant.sets - 64
    served = [0]

    async def worker(ident):
        count = 0
        while not stop:
            events = []
            for _ in range(depth):
                addr = bench.address(slice_index, count % sets, first_tag + ident + 100 * (count // sets))
                events.append(port.start_read(addr, 64, arid=ident, partid=partid))
                count += 1
            for event in events:
                await event.wait()
                served[0] += 1

    tasks = [cocotb.start_soon(worker(ident)) for ident in ids]
    return tasks, served


async def reserved_progress(bench):
    reserve = 4
    await set_config(bench, p1=dict(outstanding=(32 << 16) | 96),
                     p2=dict(mshr=mshr_field(reserve, 8)))
    memory = bench.memory[0]
    memory.set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(20, 20))
    watch = CapWatch(bench, 0)
    lifetime = MEMORY_LATENCY + bench.variant.beats + 3

    # the aggressor fills the shared pool and parks the rest of its 90 reads
    stop = []
    tasks, _ = await flood(bench, 0, AGGRESSOR, range(30), 3, stop)
    await bench.until(lambda: memory_reads_of(bench, 0, AGGRESSOR) >= MSHRS - reserve, limit=2000,
                      what="aggressor holding every unreserved MSHR")
    await bench.cycles(MEMORY_LATENCY)
    held = watch.highest.get(AGGRESSOR, 0)
    bench.expect(held == MSHRS - reserve, f"aggressor reached {held} memory reads, expected exactly "
                                          f"{MSHRS - reserve} with {reserve} MSHRs reserved")

    # each reserved read gets its MSHR within one MSHR lifetime, several times over
    waits = []
    for round_index in range(3):
        starts = {}
        events = []
        for k in range(reserve):
            addr = bench.address(0, bench.variant.sets - 32 + round_index * 8 + k, 3)
            starts[addr] = bench.cycle()
            events.append(bench.ports[0].start_read(addr, 64, arid=30 + k % 2, partid=TENANT))
        for event in events:
            await event.wait()
        for addr, start in starts.items():
            issued = [c for (s, a, p, c) in bench.memory_reads if s == 0 and a == addr and p == TENANT]
            if not issued:
                bench.expect(False, f"tenant read {addr:#x} never reached memory")
                continue
            waits.append(issued[0] - start)
    stop.append(True)
    for task in tasks:
        await task
    report(bench, f"reserved progress ({bench.variant.name}): tenant waited {min(waits)} to "
                  f"{max(waits)} cycles for its memory reads, bound {lifetime}; aggressor held {held}")
    bench.expect(max(waits) <= lifetime, f"a reserved read waited {max(waits)} cycles for its MSHR, "
                                         f"more than one MSHR lifetime ({lifetime})")


@cocotb.test()
async def test_reserved_progress(dut):
    await run(dut, reserved_progress, budget=60000)


async def mshr_caps(bench):
    caps = {AGGRESSOR: 40, TENANT: 6}
    await set_config(bench, p1=dict(mshr=mshr_field(0, caps[AGGRESSOR]), outstanding=(32 << 16) | 96),
                     p2=dict(mshr=mshr_field(2, caps[TENANT]), outstanding=(32 << 16) | 24))
    memory = bench.memory[0]
    memory.set_latency(read=(150, 250), write=(20, 20))
    watch = CapWatch(bench, 0)
    stop = []
    aggressor, served_aggressor = await flood(bench, 0, AGGRESSOR, range(24), 3, stop)
    tenant, served_tenant = await flood(bench, 0, TENANT, range(24, 30), 3, stop, first_tag=3000)
    await bench.cycles(3000)

    # a cap lowered in mid-traffic holds from the apply on
    caps[AGGRESSOR] = 20
    await bench.configure(AGGRESSOR, mshr=mshr_field(0, caps[AGGRESSOR]))
    old = [dict(cfg) for cfg in bench.model.config.active]
    await bench.commit()
    watch.applied(old)
    await bench.cycles(2000)
    stop.append(True)
    for task in aggressor + tenant:
        await task
    report(bench, f"MSHR caps ({bench.variant.name}): highest outstanding {watch.highest}, caps {caps}; "
                  f"{served_aggressor[0]} aggressor and {served_tenant[0]} tenant reads served; "
                  f"up to {watch.old_seen} reads from before the apply seen over the cap")
    bench.expect(served_tenant[0] > 0 and served_aggressor[0] > 0, "a PARTID made no progress")
    bench.expect(watch.highest.get(TENANT, 0) == caps[TENANT],
                 f"tenant peaked at {watch.highest.get(TENANT, 0)} reads, it should reach its cap "
                 f"{caps[TENANT]}")


@cocotb.test()
async def test_mshr_caps(dut):
    await run(dut, mshr_caps, budget=60000)


async def reservations_sum_64(bench):
    r = bench.regs
    v = bench.variant
    latency = 60
    await bench.set_epoch(64)
    await bench.apb.write(r.IRQ_STATUS, r.IRQ_COMMIT_REJ)

    # 32 + 32 leaves no shared pool and must be rejected at PARTID 2
    await bench.configure(1, mshr=mshr_field(32, 64))
    await bench.configure(2, mshr=mshr_field(32, 64))
    wanted = r.COMMIT_REJECTED | r.COMMIT_ERR_RES_SUM | (2 << r.COMMIT_ERR_PARTID_LSB)
    status = await bench.commit()
    bench.expect(status == wanted, f"reservations of 32 and 32: COMMIT reads {status:#x}, expected {wanted:#x}")
    pending = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(pending & r.IRQ_COMMIT_REJ, f"IRQ_STATUS {pending:#x} lacks COMMIT_REJ")
    for partid in (1, 2):
        active = await bench.apb.part_cfg(partid, "MSHR", active=True)
        bench.expect(active == r.PART_MSHR_RESET, f"PARTID {partid}: PART_ACTIVE MSHR {active:#x} after "
                                                  f"the rejected COMMIT, expected {r.PART_MSHR_RESET:#x}")

    # 32 + 31 leaves a pool of one MSHR, which PARTID 3 uses read by read
    await bench.configure(2, mshr=mshr_field(31, 64))
    status = await bench.commit()
    bench.expect(status == r.COMMIT_APPLIED, f"reservations of 32 and 31: COMMIT reads {status:#x}")
    await bench.cycles(v.num_partids + 2)
    bench.memory[0].set_latency(read=(latency, latency), write=(20, 20))

    # The reads run one after another on the single pooled MSHR. A refused miss
    # is retried in a time that the specification leaves open, so each read is
    # allowed twice an MSHR lifetime.
    start = bench.cycle()
    events = [bench.ports[0].start_read(bench.address(0, 200 + k, 1), 64, arid=k, partid=3) for k in range(8)]
    lifetime = latency + v.beats + 3
    bound = 8 * 2 * lifetime + 100
    most = 0
    while not all(event.is_set() for event in events):
        if bench.cycle() - start > bound:
            raise TestFailure(f"{sum(e.is_set() for e in events)} of 8 reads of PARTID 3 done {bound} cycles "
                              f"after they started, with reservations of 32 and 31")
        most = max(most, memory_reads_of(bench, 0, 3))
        await RisingEdge(bench.dut.clk)
    took = bench.cycle() - start
    report(bench, f"reservations 32 + 31: 8 reads of PARTID 3 took {took} cycles (bound {bound}), "
                  f"at most {most} at memory at once")
    bench.expect(most == 1, f"PARTID 3 had {most} line reads at memory at once, the shared pool holds one MSHR")


@cocotb.test()
async def test_reservations_sum_64(dut):
    await run(dut, reservations_sum_64, budget=20000)
