"""Tests named in the design review table and the requirement corner cases."""

import itertools
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import coverage  # noqa: E402
from dv.env.bench import PERIOD_PS, run  # noqa: E402
from dv.model import axi  # noqa: E402
from test_reset import first_access  # noqa: E402

# Edge has no bandwidth target of its own, because its 128-bit memory port
# carries at most 0.25 lines a cycle. Its tests check that the port is kept busy.
MISS_BANDWIDTH_TARGET = {"srv": 0.32, "edge": 0.24}
WRITEBACK_BANDWIDTH_TARGET = {"srv": 0.32, "edge": 0.24}
MEMORY_LATENCY = 197


def report(bench, text):
    bench.log.info(text)
    print(text)


def margin(bench):
    return 8 * (bench.variant.num_slices - 1)


async def set_config(bench, epoch=64, **partids):
    """Write PART_CFG fields per PARTID (p3=dict(guarantee=...)) and commit them."""
    await bench.set_epoch(epoch)
    for key, fields in partids.items():
        await bench.configure(int(key[1:]), **fields)
    status = await bench.commit()
    bench.expect(status & bench.regs.COMMIT_APPLIED, f"configuration not applied, COMMIT {status:#x}")


async def make_victim(bench, port, slice_index, set_index, victim, partid, dirty=True):
    """Victim first in an empty set, 15 more lines that then hit, so SRRIP picks the victim.
    Returns the address whose read evicts it."""
    if dirty:
        await port.write(victim, bench.random_bytes(64), awid=1, partid=partid)
    else:
        await port.read(victim, 64, arid=1, partid=partid)
    others = [bench.address(slice_index, set_index, k) for k in range(1, 16)]
    for addr in others:
        await port.read(addr, 64, arid=1, partid=partid)
    for addr in others:
        await port.read(addr, 8, arid=1, partid=partid)
    await bench.wait_quiet()
    return bench.address(slice_index, set_index, 16)


def owned(bench, slice_index, set_index, partid):
    return sum(1 for e in bench.backdoor.set_entries(slice_index, set_index)
               if e.valid and e.owner == partid)


# R2
async def guarantee_two_slices(bench):
    v = bench.variant
    q, p, r = 1, 2, 3
    n = v.num_slices
    guarantee = 6 * n + 8
    floor = -(-(guarantee + margin(bench)) // n)
    await set_config(bench, p1=dict(guarantee=guarantee), p3=dict(guarantee=4096))
    set_index, spare_set = 700, 701

    # q holds 15 lines of the set and r one, in both slices
    for s in (0, 1):
        for k in range(15):
            await bench.ports[s].read(bench.address(s, set_index, k), 64, arid=1, partid=q)
        await bench.ports[s].read(bench.address(s, set_index, 15), 64, arid=1, partid=r)

    # q is not over its guarantee with its margin, so p's fills bypass
    for s in (0, 1):
        await bench.ports[s].read(bench.address(s, set_index, 20), 64, arid=2, partid=p)
    await bench.wait_quiet()
    for s in (0, 1):
        bench.expect(owned(bench, s, set_index, q) == 15, f"slice {s}: a line of q within its guarantee was taken")

    # q two lines further over; slice 0 gets racing fills, slice 1 spaced ones
    for s in (0, 1):
        for k in range(2):
            await bench.ports[s].read(bench.address(s, spare_set, k), 64, arid=1, partid=q)
    await bench.wait_quiet()
    low = {0: 17, 1: 17}
    stop = []

    async def sample():
        while not stop:
            for s in (0, 1):
                low[s] = min(low[s], await bench.apb.counter(s, q, "OCCUPANCY"))

    sampler = cocotb.start_soon(sample())
    racing = [bench.ports[0].start_read(bench.address(0, set_index, 21 + k), 64, arid=5 + k, partid=p)
              for k in range(4)]
    for k in range(4):
        await bench.ports[1].read(bench.address(1, set_index, 21 + k), 64, arid=5, partid=p)
    for event in racing:
        await event.wait()
    await bench.wait_quiet()
    stop.append(True)
    await sampler
    for s in (0, 1):
        value = await bench.apb.counter(s, q, "OCCUPANCY")
        low[s] = min(low[s], value)
        bench.expect(low[s] >= floor, f"slice {s}: q fell to {low[s]} lines, below {floor} "
                                      f"= (G + MARGIN) / NUM_SLICES")


@cocotb.test()
async def test_guarantee_two_slices(dut):
    await run(dut, guarantee_two_slices, budget=40000, slices=(0, 1))


# R4
async def evict_writethrough_read(bench):
    port = bench.ports[0]
    set_index = 710
    b = bench.address(0, set_index, 0)
    evictor = await make_victim(bench, port, 0, set_index, b, partid=1)
    bench.memory[0].set_latency(read=(20, 20), write=(400, 400))

    # E1 (writeback of B) waits for its B while P2 writes through and a read follows
    await port.read(evictor, 64, arid=2, partid=1)
    data = bench.random_bytes(8)
    await port.write(b + 24, data, awid=3, partid=1)
    result = await port.read(b, 64, arid=4, partid=1)
    bench.expect(result.data[24:32] == data, "read after the write-through lost its bytes to the older writeback")


@cocotb.test()
async def test_evict_writethrough_read(dut):
    await run(dut, evict_writethrough_read, budget=30000)


# R6
async def merged_write_on_failed_fill(bench, addr, error, write_offset, write_length):
    port = bench.ports[0]
    types = {"rresp": bench.regs.ERR_MEM_READ, "poison": bench.regs.ERR_MEM_POISON}
    bench.memory[0].line_latency[addr // 64] = 300
    if error == "rresp":
        bench.memory[0].inject_read_error(addr, axi.SLVERR)
    else:
        bench.store.set_poison(addr, 1)
    coverage.sample_memory_error(error)
    bench.model.disturb(0, "failed fill")
    bench.model.expect_read_error(addr)
    reader = cocotb.start_soon(port.read(addr, 64, arid=1, partid=4))
    await bench.cycles(60)
    data = bench.random_bytes(write_length)
    written = await port.write(addr + write_offset, data, awid=2, partid=5)
    bench.expect(written.resp == axi.OKAY, f"merged write got {written.resp}")
    result = await reader
    bench.expect(result.resp == axi.SLVERR, f"read target of a failed fill got {result.resp}")
    bench.model.clear_expectation(addr)
    await bench.wait_quiet()
    await bench.expect_log(types[error], slice_index=0, addr=addr, partid=4, way=0)
    return data


async def fill_error_merged_write(bench):
    port = bench.ports[0]
    v = bench.variant

    # partial merge goes to memory with its own strobes only
    a = bench.address(0, 720, 0)
    data = await merged_write_on_failed_fill(bench, a, "rresp", 16, 8)
    through = [w for w in bench.memory_writes if w["addr"] == a]
    wanted = [0] * v.beats
    for offset in range(16, 24):
        wanted[offset // v.beat_bytes] |= 1 << (offset % v.beat_bytes)
    bench.expect(len(through) == 1 and through[0]["strobes"] == wanted,
                 f"merged bytes reached memory as {through}, expected one write with strobes {wanted}")
    result = await port.read(a, 64, arid=3, partid=4)
    bench.expect(result.data[16:24] == data, "merged bytes lost after a failed fill")

    # poison on word 0, repaired by the merged word
    b = bench.address(0, 721, 0)
    data = await merged_write_on_failed_fill(bench, b, "poison", 0, 8)
    result = await port.read(b, 64, arid=3, partid=4)
    bench.expect(result.resp == axi.OKAY and result.data[0:8] == data, "poisoned word not repaired by the merge")

    # whole-line merge installs the line dirty
    c = bench.address(0, 722, 0)
    data = await merged_write_on_failed_fill(bench, c, "rresp", 0, 64)
    entry = bench.backdoor.find(c)
    bench.expect(entry is not None and entry.dirty, f"whole-line merge not installed dirty ({entry})")
    reads = len(bench.memory_reads)
    result = await port.read(c, 64, arid=3, partid=4)
    bench.expect(result.data == data and len(bench.memory_reads) == reads,
                 "whole-line merged data not served from the cache")


@cocotb.test()
async def test_fill_error_merged_write(dut):
    await run(dut, fill_error_merged_write, budget=30000)


# R7
async def dirty_victim_uncorrectable(bench):
    port = bench.ports[0]
    r = bench.regs
    v = bench.variant
    set_index = 730
    a = bench.address(0, set_index, 0)
    await bench.apb.write(r.IRQ_ENABLE, r.IRQ_ERRLOG)
    evictor = await make_victim(bench, port, 0, set_index, a, partid=3)
    entry = bench.backdoor.flip_data(a, [4, 33], word=2)
    coverage.sample_ecc("victim_uncorrectable")
    bench.model.disturb(0, "victim with an uncorrectable word")

    # the writeback carries poison for word 2
    await port.read(evictor, 64, arid=2, partid=3)
    await bench.wait_quiet()
    writebacks = [w for w in bench.memory_writes if w["addr"] == a]
    bench.expect(len(writebacks) == 1, f"dirty victim written back {len(writebacks)} times")
    if writebacks:
        wanted = [0] * v.beats
        wanted[2 // v.words_per_beat] = 1 << (2 % v.words_per_beat)
        bench.expect(writebacks[0]["wuser"] == wanted and writebacks[0]["full"],
                     f"writeback WUSER {writebacks[0]['wuser']}, expected {wanted} with all strobes")
    await bench.expect_log(r.ERR_VICTIM, slice_index=0, addr=a, partid=3, way=entry.way)
    pending = await bench.apb.read(r.IRQ_STATUS)
    bench.expect(bool(pending & r.IRQ_ERRLOG) and int(bench.dut.irq.value) == 1, "no interrupt for VICTIM")

    # memory now returns the poison
    bench.model.expect_read_error(a)
    result = await port.read(a, 64, arid=3, partid=3)
    bench.expect(result.resp == axi.SLVERR, f"read of a poisoned line got {result.resp}")
    await bench.wait_quiet()
    await bench.expect_log(r.ERR_MEM_POISON, slice_index=0, addr=a, partid=3, way=0)


@cocotb.test()
async def test_dirty_victim_uncorrectable(dut):
    await run(dut, dirty_victim_uncorrectable, budget=30000)


# R8
async def first_cycle_after_reset(bench):
    await first_access(bench, after_traffic=False)
    await first_access(bench, after_traffic=True)


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    await run(dut, first_cycle_after_reset, budget=30000)


# R9
PROBE_PHASE = Path("bll_probe.phase")
PROBE_TRACE = Path("bll_probe.trace")
STEPS = (
    ("AR accept to issue", "ar_issue"),
    ("issue to T0 grant", "issue_grant"),
    ("  of which set interlock", "wait_set"),
    ("  of which arbitration", "wait_arb"),
    ("  of which bank credit", "wait_bank"),
    ("T1 to T4", "pipe"),
    ("T4 to first data beat", "data"),
    ("ROB wait", "rob"),
    ("R-channel wait", "r_wait"),
    ("AR accept to last R beat", "total"),
)


async def set_probe_phase(bench, phase):
    PROBE_PHASE.write_text("%d\n" % phase)
    await bench.cycles(160)


def probe_records(partid):
    """Per-read step times of one PARTID in slice 0, from the bound probe's trace,
    grouped by the phase in which the read's AR handshake was traced."""
    accepted = []
    handshakes = []
    open_reads = {}
    done = []
    for line in PROBE_TRACE.read_text().splitlines():
        fields = line.split()
        phase, cycle, kind = int(fields[0]), int(fields[1]), fields[2]
        args = [int(value) if value.isdigit() else value for value in fields[3:]]
        if kind == "A":
            handshakes.append((phase, cycle, args[1]))
            continue
        if kind == "K":
            # the AR skid is in order, so the n-th accept is the n-th handshake
            accepted.append(args[0])
            ar_phase, ar_cycle, ar_partid = handshakes[len(accepted) - 1]
            if ar_partid == partid:
                open_reads[args[0]] = dict(phase=ar_phase, ar=ar_cycle, events=[])
            else:
                open_reads.pop(args[0], None)
            continue
        read = open_reads.get(args[0])
        if read is None:
            continue
        read["events"].append((cycle, kind, args[1:]))
        if kind == "R" and args[1] == 1:
            done.append(read)
            del open_reads[args[0]]
    return done


def read_steps(read):
    first = {}
    last = {}
    waits = {"set": 0, "arb": 0, "bank": 0}
    for cycle, kind, args in read["events"]:
        first.setdefault(kind, cycle)
        last[kind] = cycle
        if kind == "W":
            waits[args[0]] += 1
    if not all(kind in first for kind in "IGTFR"):
        return None
    hit = "D" in first
    arrival = first["B"] if hit else first.get("Q", first["F"])
    steps = {
        "hit": hit,
        "ar_issue": first["I"] - read["ar"],
        "issue_grant": last["G"] - last["I"],
        "wait_set": waits["set"],
        "wait_arb": waits["arb"],
        "wait_bank": waits["bank"],
        "pipe": min(c for c, k, _ in read["events"] if k == "T" and c > last["G"]) - last["G"],
        "data": arrival - first["D"] if hit else None,
        "rob": max(0, first["F"] - arrival),
        "r_wait": first["R"] - first["F"],
        "total": last["R"] - read["ar"],
        "passes": sum(1 for _, k, _ in read["events"] if k == "G"),
    }
    return steps


def mean_p95(values):
    values = sorted(v for v in values if v is not None)
    if not values:
        return 0.0, 0
    return sum(values) / len(values), values[min(len(values) - 1, (95 * len(values) + 99) // 100 - 1)]


def breakdown(bench, partid, phases):
    records = probe_records(partid)
    table = {}
    for name, phase in phases.items():
        steps = [s for s in (read_steps(r) for r in records if r["phase"] == phase) if s]
        hits = [s for s in steps if s["hit"]]
        bench.expect(len(hits) >= 100, f"probe traced {len(hits)} {name} hits of PARTID {partid}")
        table[name] = (len(steps), len(hits), {key: mean_p95(s[key] for s in hits) for _, key in STEPS},
                       mean_p95(s["total"] for s in steps),
                       sum(s["passes"] for s in steps) / max(1, len(steps)))
    names = list(phases)
    report(bench, "isolation breakdown, slice 0 hits of PARTID %d (mean / p95 cycles): %s" %
           (partid, ", ".join("%s %d reads %d hits, %.2f passes a read" % (n, table[n][0], table[n][1], table[n][4])
                              for n in names)))
    for label, key in STEPS:
        report(bench, "  %-26s " % label + "   ".join(
            "%s %5.1f / %3d" % (n, table[n][2][key][0], table[n][2][key][1]) for n in names))
    report(bench, "  %-26s " % "all reads, AR to last R" + "   ".join(
        "%s %5.1f / %3d" % (n, table[n][3][0], table[n][3][1]) for n in names))


# The aggressor's share of the miss budget (0.24 lines a cycle on the edge port)
# once 4 of the 64 MSHRs are held for the tenant, rounded down
AGGRESSOR_MISS_TARGET = {"srv": 0.29, "edge": 0.22}
TENANT_SETS = list(range(800, 816))
OTHER_SETS = list(range(900, 916))

# A tenant hit that takes five memory latencies is taken as a hang
STRESS_READ_BOUND = 5 * MEMORY_LATENCY

# Readers of the tenant. Beside the aggressor the tenant runs two, because four
# take 0.79 R beats a cycle in edge and leave less than the aggressor's 0.22
# on the one R channel of the port.
HYPERVISOR_READERS = 2
STRESS_READERS = 4


async def hypervisor_config(bench, tenant, aggressor):
    """The tenant's 2 MiB guarantee with 4 reserved MSHRs, and a streaming
    aggressor capped at the 60 MSHRs left, with 64 reads outstanding and no
    bandwidth regulation."""
    r = bench.regs
    unlimited = r.PART_BW_UNLIMITED | (16 << r.PART_BW_BURST_LSB)
    await set_config(bench, **{
        f"p{tenant}": dict(guarantee=2 * 1024 * 1024 // 64,
                           mshr=(64 << r.PART_MSHR_CAP_LSB) | (4 << r.PART_MSHR_RESERVE_LSB),
                           outstanding=(16 << r.PART_OUT_WRITE_LSB) | (32 << r.PART_OUT_READ_LSB)),
        f"p{aggressor}": dict(mshr=60 << r.PART_MSHR_CAP_LSB,
                              outstanding=(16 << r.PART_OUT_WRITE_LSB) | (64 << r.PART_OUT_READ_LSB),
                              fill_bw=unlimited, wb_bw=unlimited),
    })


def aggressor_report(bench, aggressor, start, end):
    """Where the aggressor's reads spent their time in the tenant's window, taken
    at the ports: AR to the line's memory AR, the memory read, and the wait from
    the line's last memory R beat, or the last R of the older reads of its ID if
    later, to its own last R beat."""
    window = max(1, end - start)
    lines = {q["addr"] // 64: q for q in bench.memory_read_log
             if q["user"] & 0x1F == aggressor and start <= q["cycle"] < end and q.get("last_r_cycle")}
    reads = sorted((t for t in bench.read_log if t.user & 0x1F == aggressor and start <= t.ar_cycle < end
                    and getattr(t, "done_cycle", None) is not None), key=lambda t: t.ar_cycle)
    to_memory, at_memory, after_data = [], [], []
    older_done = {}
    for t in reads:
        q = lines.get(t.addr // 64)
        if q is None:
            continue
        to_memory.append(q["cycle"] - t.ar_cycle)
        at_memory.append(q["last_r_cycle"] - q["cycle"])
        after_data.append(t.done_cycle - max(q["last_r_cycle"], older_done.get(t.arid, 0)))
        older_done[t.arid] = t.done_cycle
    outstanding = sum(t.done_cycle - max(t.ar_cycle, start) for t in reads) / window
    at_port = sum(q["last_r_cycle"] - q["cycle"] for q in lines.values()) / window
    if not reads or not to_memory:
        bench.expect(False, "no aggressor read of the window reached memory")
        return
    report(bench, "aggressor reads (mean / max cycles): AR to memory AR %.0f / %d, memory AR to last "
                  "memory R %.0f / %d, then to its own last R %.0f / %d; %.1f reads in the slice and %.1f "
                  "at memory on average" %
           (sum(to_memory) / len(to_memory), max(to_memory), sum(at_memory) / len(at_memory), max(at_memory),
            sum(after_data) / len(after_data), max(after_data), outstanding, at_port))


async def isolation(bench, aggressor_sets, hypervisor):
    readers = HYPERVISOR_READERS if hypervisor else STRESS_READERS
    port = bench.ports[0]
    victim, aggressor = 1, 2
    if hypervisor:
        await hypervisor_config(bench, victim, aggressor)
    else:
        await set_config(bench, p1=dict(guarantee=2 * 1024 * 1024 // 64))
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(MEMORY_LATENCY, MEMORY_LATENCY))
    working = [bench.address(0, s, k) for s in TENANT_SETS for k in range(8)]

    # warm the working set with many IDs
    for k in range(0, len(working), 16):
        events = [port.start_read(addr, 64, arid=j, partid=victim) for j, addr in enumerate(working[k:k + 16])]
        for event in events:
            await event.wait()
    await bench.wait_quiet()
    PROBE_TRACE.unlink(missing_ok=True)

    async def victim_run(count):
        hits = await bench.apb.counter(0, victim, "READ_HIT")
        misses = await bench.apb.counter(0, victim, "READ_MISS")
        first = len(bench.read_log)
        start = bench.cycle()
        rng = bench.rng

        async def worker(worker_id):
            for _ in range(count // readers):
                await port.read(rng.choice(working), 64, arid=worker_id, partid=victim)

        tasks = [cocotb.start_soon(worker(40 + k)) for k in range(readers)]
        for task in tasks:
            await task
        end = bench.cycle()
        mine = [t for t in bench.read_log[first:] if t.user & 0x1F == victim]
        latencies = [t.done_cycle - t.ar_cycle for t in mine]
        hits = await bench.apb.counter(0, victim, "READ_HIT") - hits
        misses = await bench.apb.counter(0, victim, "READ_MISS") - misses
        return dict(rate=hits / max(1, hits + misses), latency=sum(latencies) / len(latencies),
                    worst=max(latencies), reads=len(mine), start=start, end=end)

    await set_probe_phase(bench, 1)
    solo = await victim_run(400)

    # streaming aggressor, 24 masters with 4 reads each
    stop = []
    aggressor_misses = await bench.apb.counter(0, aggressor, "READ_MISS")
    aggressor_nacks = await bench.apb.counter(0, aggressor, "NACK")

    async def stream(worker_id):
        tag = 100 + worker_id * 1000
        while not stop:
            events = []
            for _ in range(4):
                events.append(port.start_read(bench.address(0, aggressor_sets[tag % len(aggressor_sets)], tag), 16,
                                              arid=worker_id, partid=aggressor))
                tag += 1
            for event in events:
                await event.wait()

    await set_probe_phase(bench, 2)
    streams = [cocotb.start_soon(stream(k)) for k in range(24)]
    await bench.cycles(400)
    await set_probe_phase(bench, 3)
    mixed = await victim_run(400)
    PROBE_PHASE.write_text("0\n")
    stop.append(True)
    for task in streams:
        await task
    misses = await bench.apb.counter(0, aggressor, "READ_MISS") - aggressor_misses
    nacks = await bench.apb.counter(0, aggressor, "NACK") - aggressor_nacks

    # aggressor line reads at the memory port over the tenant's window
    lines = sum(1 for slice_index, _, partid, cycle in bench.memory_reads
                if slice_index == 0 and partid == aggressor and mixed["start"] <= cycle < mixed["end"])
    miss_rate = lines / max(1, mixed["end"] - mixed["start"])
    aggressor_report(bench, aggressor, mixed["start"], mixed["end"])
    where = "the same sets" if aggressor_sets == TENANT_SETS else "other sets"
    setup = "hypervisor set-up" if hypervisor else "unconstrained aggressor"
    held = ""
    if hypervisor:
        limiter = bench.limiters[0]
        held = (f"; aggressor at most {limiter.peak['read'][aggressor]} reads outstanding, "
                f"{limiter.holds['read'][aggressor]} reads held by the interconnect")
    report(bench, f"isolation ({setup}, {readers} tenant readers), aggressor in {where}: hit rate "
                  f"{100 * solo['rate']:.1f}% solo, {100 * mixed['rate']:.1f}% with the aggressor; mean read latency "
                  f"{solo['latency']:.1f} solo, {mixed['latency']:.1f} with the aggressor "
                  f"({100 * (mixed['latency'] / solo['latency'] - 1):+.1f}%), worst {mixed['worst']}; "
                  f"aggressor {miss_rate:.3f} line reads a cycle over the tenant's "
                  f"{mixed['end'] - mixed['start']} cycles, NACKs per miss {nacks / max(1, misses):.2f}{held}")
    await bench.cycles(200)
    assert mixed["reads"] == 400 and solo["reads"] == 400, \
        f"tenant reads seen {solo['reads']} solo and {mixed['reads']} mixed, 400 issued"
    assert PROBE_TRACE.exists(), "the probe wrote no trace"
    breakdown(bench, victim, {"solo": 1, "mixed": 3})
    if not hypervisor:
        bench.expect(mixed["worst"] <= STRESS_READ_BOUND,
                     f"a tenant read took {mixed['worst']} cycles beside the aggressor, "
                     f"bound {STRESS_READ_BOUND}")
        return

    # Target figures
    target = AGGRESSOR_MISS_TARGET[bench.variant.name]
    bench.check_target("isolation_aggressor_rate", miss_rate >= target,
                       f"aggressor missed {miss_rate:.3f} lines a cycle, below the {target} of full "
                       f"miss bandwidth")
    bench.check_target("isolation_hit_rate", abs(solo["rate"] - mixed["rate"]) <= 0.02,
                       f"hit rate moved from {100 * solo['rate']:.1f}% to {100 * mixed['rate']:.1f}%, "
                       f"more than 2 points")
    bench.check_target("isolation_latency", mixed["latency"] <= 1.15 * solo["latency"],
                       f"mean read latency grew from {solo['latency']:.1f} to {mixed['latency']:.1f}, "
                       f"more than 15%")


async def isolation_stream(bench):
    await isolation(bench, TENANT_SETS, hypervisor=True)


async def isolation_other_sets(bench):
    await isolation(bench, OTHER_SETS, hypervisor=True)


async def isolation_stress_same_sets(bench):
    await isolation(bench, TENANT_SETS, hypervisor=False)


async def isolation_stress_other_sets(bench):
    await isolation(bench, OTHER_SETS, hypervisor=False)



@cocotb.test()
async def test_isolation_stream(dut):
    await run(dut, isolation_stream, budget=60000, interconnect=True)


@cocotb.test()
async def test_isolation_other_sets(dut):
    await run(dut, isolation_other_sets, budget=60000, interconnect=True)


# The aggressor has no configuration and keeps 96 reads outstanding, beyond
# any limit the interconnect must keep, so these report latency without the target.
@cocotb.test()
async def test_isolation_stress_same_sets(dut):
    await run(dut, isolation_stress_same_sets, budget=60000)


@cocotb.test()
async def test_isolation_stress_other_sets(dut):
    await run(dut, isolation_stress_other_sets, budget=60000)


# Isolation target, whole-cache set-up
TARGET_REUSE_LINES = 16384
TARGET_PASSES = 1
TARGET_WARM_READERS = 32
AGGRESSOR_MASTERS = 24
AGGRESSOR_FIRST_TAG = 16


def isolation_target_budget(dut):
    return 400000 if len(dut.s_axi_arvalid) == 8 else 300000


async def isolation_target(bench):
    v = bench.variant
    tenant, aggressor = 1, 2
    await hypervisor_config(bench, tenant, aggressor)
    for memory in bench.memory.values():
        memory.set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(MEMORY_LATENCY, MEMORY_LATENCY))
    per_slice = TARGET_REUSE_LINES // v.num_slices
    reuse = {s: [bench.address(s, k % v.sets, k // v.sets) for k in range(per_slice)] for s in bench.slices}
    issued = {"warm": 0, "solo": 0, "ramp": 0, "mixed": 0}

    async def reader(slice_index, queue, arid, phase):
        port = bench.ports[slice_index]
        while queue:
            addr = queue.popleft()
            issued[phase] += 1
            await port.read(addr, 64, arid=arid, partid=tenant)

    # warm every line once
    warmers = []
    for s in bench.slices:
        queue = deque(reuse[s])
        warmers += [cocotb.start_soon(reader(s, queue, 32 + k, "warm")) for k in range(TARGET_WARM_READERS)]
    for task in warmers:
        await task
    await bench.wait_quiet()
    report(bench, f"isolation target: {issued['warm']} lines warmed by cycle {bench.cycle()}")

    async def counters():
        hits = misses = 0
        for s in bench.slices:
            hits += await bench.apb.counter(s, tenant, "READ_HIT")
            misses += await bench.apb.counter(s, tenant, "READ_MISS")
        return hits, misses

    # Both runs draw the same order from the seed, so they read the same lines in turn
    async def tenant_run(phase):
        rng = random.Random(bench.seed)
        queues = {}
        for s in bench.slices:
            order = []
            for _ in range(TARGET_PASSES):
                order += rng.sample(reuse[s], len(reuse[s]))
            queues[s] = deque(order)
        hits, misses = await counters()
        first = len(bench.read_log)
        start = bench.cycle()
        tasks = [cocotb.start_soon(reader(s, queues[s], 40 + k, phase))
                 for s in bench.slices for k in range(HYPERVISOR_READERS)]
        for task in tasks:
            await task
        end = bench.cycle()
        after_hits, after_misses = await counters()
        mine = [t for t in bench.read_log[first:] if t.user & 0x1F == tenant]
        done = [t for t in mine if getattr(t, "done_cycle", None) is not None]
        latencies = [t.done_cycle - t.ar_cycle for t in done]
        fetched = sum(1 for _, _, partid, cycle in bench.memory_reads if partid == tenant and start <= cycle <= end)
        counted = (after_hits - hits) + (after_misses - misses)
        return dict(start=start, end=end, reads=len(mine), done=len(done),
                    rate=1 - fetched / max(1, len(done)), fetched=fetched,
                    counter_rate=(after_hits - hits) / max(1, counted),
                    latency=sum(latencies) / max(1, len(latencies)), worst=max(latencies, default=0))

    solo = await tenant_run("solo")
    report(bench, f"isolation target: solo run ended at cycle {solo['end']}")

    # aggressor, distinct lines with the set index turning fastest
    stop = []
    next_line = {s: itertools.count() for s in bench.slices}

    async def stream(slice_index, arid):
        port = bench.ports[slice_index]
        lines = next_line[slice_index]
        while not stop:
            events = []
            for _ in range(4):
                n = next(lines)
                addr = bench.address(slice_index, n % v.sets, AGGRESSOR_FIRST_TAG + n // v.sets)
                events.append(port.start_read(addr, 16, arid=arid, partid=aggressor))
            for event in events:
                await event.wait()

    streams = [cocotb.start_soon(stream(s, k)) for s in bench.slices for k in range(AGGRESSOR_MASTERS)]

    # The tenant keeps reading while the aggressor fills every free way. Sets come
    # under pressure only once they are full, so the mixed run starts after that.
    ramp_start = bench.cycle()
    free = v.lines_per_slice - per_slice
    filled = {s: 0 for s in bench.slices}
    seen = len(bench.memory_reads)
    ramp_rng = random.Random(bench.seed + 1)
    ramp_stop = []

    async def ramp_reader(slice_index, arid):
        while not ramp_stop:
            issued["ramp"] += 1
            await bench.ports[slice_index].read(ramp_rng.choice(reuse[slice_index]), 64, arid=arid,
                                                partid=tenant)

    ramp_readers = [cocotb.start_soon(ramp_reader(s, 40 + k))
                    for s in bench.slices for k in range(HYPERVISOR_READERS)]
    while min(filled.values()) < free:
        await bench.cycles(200)
        for slice_index, _, partid, _ in bench.memory_reads[seen:]:
            if partid == aggressor:
                filled[slice_index] += 1
        seen = len(bench.memory_reads)
    ramp_stop.append(True)
    for task in ramp_readers:
        await task
    ramp_cycles = bench.cycle() - ramp_start
    report(bench, f"isolation target: aggressor ramp ended at cycle {bench.cycle()}")

    mixed = await tenant_run("mixed")
    stop.append(True)
    for task in streams:
        await task

    # aggressor line reads at each memory port over the tenant's mixed run
    window = max(1, mixed["end"] - mixed["start"])
    lines = {s: 0 for s in bench.slices}
    for slice_index, _, partid, cycle in bench.memory_reads:
        if partid == aggressor and mixed["start"] <= cycle < mixed["end"]:
            lines[slice_index] += 1
    rates = {s: lines[s] / window for s in bench.slices}
    slowest = min(rates.values())
    taken = bench.model.tracker.guarded_evictions
    limiter_peak = max(bench.limiters[s].peak["read"][aggressor] for s in bench.slices)

    report(bench, f"isolation target: {TARGET_REUSE_LINES} tenant lines ({per_slice} a slice) read in random "
                  f"order, {HYPERVISOR_READERS} reads outstanding a slice")
    report(bench, f"  solo: {solo['done']} reads in {solo['end'] - solo['start']} cycles, hit rate "
                  f"{100 * solo['rate']:.2f}% ({solo['fetched']} lines fetched, counters "
                  f"{100 * solo['counter_rate']:.2f}%), mean read latency {solo['latency']:.2f}, "
                  f"worst {solo['worst']}")
    report(bench, f"  aggressor ramp: {ramp_cycles} cycles until every slice had filled {free} lines")
    report(bench, f"  mixed: {mixed['done']} reads in {window} cycles, hit rate "
                  f"{100 * mixed['rate']:.2f}% ({mixed['fetched']} lines fetched, counters "
                  f"{100 * mixed['counter_rate']:.2f}%), mean read latency {mixed['latency']:.2f} "
                  f"({100 * (mixed['latency'] / solo['latency'] - 1):+.1f}%), worst {mixed['worst']}")
    report(bench, "  aggressor line reads a cycle per slice: " +
           ", ".join(f"{s}: {rates[s]:.3f}" for s in bench.slices) +
           f"; at most {limiter_peak} reads outstanding a slice; {taken} guaranteed lines taken so far")

    # data and completion
    for run_data, phase in ((solo, "solo"), (mixed, "mixed")):
        bench.expect(run_data["reads"] == issued[phase] and run_data["done"] == issued[phase],
                     f"{phase}: {issued[phase]} tenant reads issued, {run_data['reads']} seen at AR and "
                     f"{run_data['done']} completed")
    total = sum(issued.values())
    checked = bench.model.scoreboard.reads_checked_by_partid.get(tenant, 0)
    bench.expect(checked == total, f"scoreboard checked {checked} reads of the tenant, which issued {total}")

    # targets
    target = AGGRESSOR_MISS_TARGET[v.name]
    bench.check_target("isolation_aggressor_rate", slowest >= target,
                       f"set-up not met, the aggressor reached {slowest:.3f} line reads a cycle on its "
                       f"slowest slice, below {target}")
    bench.check_target("isolation_hit_rate", abs(solo["rate"] - mixed["rate"]) <= 0.02,
                       f"hit rate moved from {100 * solo['rate']:.2f}% to {100 * mixed['rate']:.2f}%, "
                       f"more than 2 points")
    bench.check_target("isolation_latency", mixed["latency"] <= 1.15 * solo["latency"],
                       f"mean read latency grew from {solo['latency']:.2f} to {mixed['latency']:.2f}, "
                       f"more than 15%")


@cocotb.test()
async def test_isolation_target(dut):
    await run(dut, isolation_target, budget=isolation_target_budget(dut),
              slices=tuple(range(len(dut.s_axi_arvalid))), interconnect=True)


# R10
# S2
async def fill_under_hit_streams(bench):
    """One miss of PARTID 3 while PARTIDs 1 and 2 send all-hit reads to slice 0 at up to one a
    cycle. The miss's fill pass must get T0 although the ingress is eligible in every cycle."""
    port = bench.ports[0]
    rng = bench.rng
    working = {partid: [bench.address(0, 600 + 16 * partid + s, k) for s in range(16) for k in range(4)]
               for partid in (1, 2)}
    for partid, addrs in working.items():
        for k in range(0, len(addrs), 16):
            events = [port.start_read(addr, 64, arid=j, partid=partid) for j, addr in enumerate(addrs[k:k + 16])]
            for event in events:
                await event.wait()
    await bench.wait_quiet()

    stop = []
    counts = {1: 0, 2: 0}

    async def stream(partid, worker_id):
        while not stop:
            events = [port.start_read(rng.choice(working[partid]), 16, arid=worker_id, partid=partid)
                      for _ in range(4)]
            for event in events:
                await event.wait()
            counts[partid] += 4

    streams = [cocotb.start_soon(stream(1 + k % 2, 10 + k)) for k in range(16)]
    start = bench.cycle()
    await bench.cycles(500)
    miss_addr = bench.address(0, 900, 40)
    issued = bench.cycle()
    first = len(bench.read_log)
    miss = cocotb.start_soon(port.read(miss_addr, 64, arid=60, partid=3))
    while not miss.done() and bench.cycle() - start < 10000:
        await bench.cycles(10)
    done = miss.done()
    waited = bench.cycle() - issued
    if bench.cycle() - start < 10000:
        await bench.cycles(10000 - (bench.cycle() - start))
    stop.append(True)
    for task in streams:
        await task
    if not done:
        await miss
    rate = (counts[1] + counts[2]) / (bench.cycle() - start)
    mine = [t for t in bench.read_log[first:] if t.user & 0x1F == 3]
    latency = mine[0].done_cycle - mine[0].ar_cycle if mine else None
    report(bench, f"fill under hit streams: miss of PARTID 3 done in {latency} cycles from AR "
                  f"(seen done within {waited} cycles of issue), hit streams {rate:.2f} reads a cycle")
    bench.expect(done, "the miss of PARTID 3 did not finish within 10,000 cycles of hit streams")
    bench.expect(latency is not None and latency <= 4 * MEMORY_LATENCY,
                 f"the miss of PARTID 3 took {latency} cycles")


@cocotb.test()
async def test_fill_under_hit_streams(dut):
    await run(dut, fill_under_hit_streams, budget=60000)


# Bandwidth streams. The testbench keeps STREAM_OPEN reads open over
# STREAM_IDS ARIDs for the whole run, and the figure is taken from event
# RAMP_EVENTS on, because the first misses all start together and complete
# faster than the steady state allows. 1152 reads leave a window of at least
# 1,800 cycles even at the srv port's 0.5 lines a cycle.
STREAM_READS = 1152
STREAM_OPEN = 120
STREAM_IDS = 32
RAMP_EVENTS = 128
MIN_WINDOW = 1800


async def stream_reads(bench, addresses):
    """Single-beat reads of PARTID 1, each issued as an older one returns, until
    the slice is quiet and every read has returned."""
    port = bench.ports[0]
    pending = iter(enumerate(addresses))
    first_read = len(bench.read_log)

    async def reader():
        for k, addr in pending:
            await port.read(addr, 16, arid=k % STREAM_IDS, partid=1)

    readers = [cocotb.start_soon(reader()) for _ in range(STREAM_OPEN)]
    for task in readers:
        await task
    await bench.wait_quiet()

    reads = bench.read_log[first_read:]
    returned = [t for t in reads if getattr(t, "done_cycle", None) is not None]
    assert len(reads) == len(addresses) and len(returned) == len(addresses), \
        f"{len(returned)} of {len(addresses)} reads returned ({len(reads)} accepted)"


def steady_rate(cycles, what):
    """Events a cycle between the end of the ramp and the last event before the stream drains.
    The last STREAM_OPEN events come after the final issue, so they are left out."""
    cycles = sorted(cycles)
    first, last = RAMP_EVENTS, len(cycles) - STREAM_OPEN
    assert last > first, f"{len(cycles)} {what}, too few for a steady window"
    window = cycles[last] - cycles[first]
    assert window >= MIN_WINDOW, f"steady window of {what} is {window} cycles, shorter than {MIN_WINDOW}"
    return (last - first) / window, window, last - first


async def miss_bandwidth(bench):
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY))
    sets = bench.variant.sets
    addresses = [bench.address(0, (k * 37) % sets, 1 + k // sets) for k in range(STREAM_READS)]
    first_fill = len(bench.memory_read_log)
    start = bench.cycle()

    await stream_reads(bench, addresses)

    # Each line fetched once
    fills = [q for q in bench.memory_read_log[first_fill:] if q.get("last_r_cycle") is not None]
    assert sorted(q["addr"] // 64 for q in fills) == sorted(addr // 64 for addr in addresses), \
        f"{len(fills)} lines fetched for {STREAM_READS} distinct lines"

    rate, window, count = steady_rate([q["last_r_cycle"] for q in fills], "line fills")
    target = MISS_BANDWIDTH_TARGET[bench.variant.name]
    report(bench, f"miss bandwidth {rate:.3f} lines a cycle with {MEMORY_LATENCY}-cycle memory, "
                  f"{count} fills over {window} cycles after the first {RAMP_EVENTS} "
                  f"({STREAM_READS} misses, {STREAM_OPEN} open, {bench.cycle() - start} cycles in all, "
                  f"{bench.variant.name} needs at least {target})")
    bench.check_target("miss_bandwidth", rate >= target, f"miss bandwidth {rate:.3f} below {target}")


@cocotb.test()
async def test_miss_bandwidth(dut):
    await run(dut, miss_bandwidth, budget=20000)


# R11
async def writeback_bandwidth(bench):
    port = bench.ports[0]
    set_count = STREAM_READS // 16
    sets = list(range(900, 900 + set_count))

    # whole-line write misses leave every way of the sets dirty
    for k in range(16):
        events = [port.start_write(bench.address(0, s, k), bench.random_bytes(64), awid=j % 16, partid=1)
                  for j, s in enumerate(sets)]
        for event in events:
            await event.wait()
    await bench.wait_quiet()
    bench.memory[0].set_latency(read=(MEMORY_LATENCY, MEMORY_LATENCY), write=(MEMORY_LATENCY, MEMORY_LATENCY))

    # Each set takes 16 new lines, each filling over one of its dirty lines.
    # A fill inserts at RRPV 2 while the aged dirty lines sit at 3, so even the
    # last fill of a set finds a dirty victim.
    addresses = [bench.address(0, sets[k % set_count], 16 + k // set_count) for k in range(STREAM_READS)]
    first_write = len(bench.memory_writes)
    start = bench.cycle()

    await stream_reads(bench, addresses)

    # One writeback each
    writebacks = [w for w in bench.memory_writes[first_write:] if w["full"]]
    assert len(writebacks) == STREAM_READS, f"{len(writebacks)} writebacks for {STREAM_READS} dirty victims"

    rate, window, count = steady_rate([w["cycle"] for w in writebacks], "writebacks")
    target = WRITEBACK_BANDWIDTH_TARGET[bench.variant.name]
    report(bench, f"writeback bandwidth {rate:.3f} lines a cycle with {MEMORY_LATENCY}-cycle memory, "
                  f"{count} writebacks over {window} cycles after the first {RAMP_EVENTS} "
                  f"({STREAM_READS} dirty victims, {STREAM_OPEN} reads open, {bench.cycle() - start} "
                  f"cycles in all, {bench.variant.name} needs at least {target})")
    bench.check_target("writeback_bandwidth", rate >= target, f"writeback bandwidth {rate:.3f} below {target}")


@cocotb.test()
async def test_writeback_bandwidth(dut):
    await run(dut, writeback_bandwidth, budget=40000)


# C1
async def merge_after_bypass(bench):
    port = bench.ports[0]
    owner, reader = 1, 2
    await set_config(bench, p1=dict(guarantee=4096))
    bench.memory[0].set_latency(read=(40, 40), write=(20, 20))
    set_index = 740
    for k in range(16):
        await port.read(bench.address(0, set_index, k), 64, arid=1, partid=owner)

    # eight targets of a bypassed fill, and a write landing at a sweep of delays
    for delay in range(0, 64, 6):
        x = bench.address(0, set_index, 100 + delay)
        events = [port.start_read(x, 64, arid=10 + j, partid=reader) for j in range(8)]
        await bench.cycles(38 + delay)
        data = bench.random_bytes(16)
        written = await port.write(x + 32, data, awid=3, partid=reader)
        bench.expect(written.resp == axi.OKAY, f"write after a bypassed fill got {written.resp}")
        for event in events:
            await event.wait()
        result = await port.read(x, 64, arid=4, partid=reader)
        bench.expect(result.data[32:48] == data, f"write {delay} cycles into target service was lost")
    bench.expect(owned(bench, 0, set_index, owner) == 16, "a line of the guaranteed owner was taken")


@cocotb.test()
async def test_merge_after_bypass(dut):
    await run(dut, merge_after_bypass, budget=40000)


# C2
async def recycle_own_lines(bench):
    port = bench.ports[0]
    await set_config(bench, p1=dict(guarantee=4096), p2=dict(guarantee=4096), p3=dict(guarantee=4096),
                     p4=dict(guarantee=4096))

    # one tenant, 17 lines of one set
    lines = [bench.address(0, 750, k) for k in range(17)]
    for addr in lines:
        await port.read(addr, 64, arid=1, partid=1)
    bypass = await bench.apb.counter(0, 1, "BYPASS")
    bench.expect(bypass == 0, f"tenant within its guarantee bypassed {bypass} times in its own set")
    reads = len(bench.memory_reads)
    await port.read(lines[16], 64, arid=1, partid=1)
    bench.expect(len(bench.memory_reads) == reads, "the 17th line was not installed")

    # four tenants share a set, tenant 1 moves to new lines
    for tenant in range(1, 5):
        for k in range(4):
            await port.read(bench.address(0, 751, tenant * 10 + k), 64, arid=tenant, partid=tenant)
    for k in range(4):
        await port.read(bench.address(0, 751, 100 + k), 64, arid=1, partid=1)
    reads = len(bench.memory_reads)
    for k in range(4):
        await port.read(bench.address(0, 751, 100 + k), 64, arid=1, partid=1)
    bench.expect(len(bench.memory_reads) == reads, "the new working set does not hit")


@cocotb.test()
async def test_recycle_own_lines(dut):
    await run(dut, recycle_own_lines, budget=30000)


# C3
async def wakeup_without_release(bench):
    port = bench.ports[0]
    await set_config(bench, p1=dict(mshr=1 << 8))
    x = bench.address(0, 760, 0)
    y = bench.address(0, 761, 0)
    z = bench.address(0, 762, 0)
    memory = bench.memory[0]
    memory.line_latency.update({x // 64: 400, y // 64: 40, z // 64: 40})

    fetch_x = cocotb.start_soon(port.read(x, 64, arid=1, partid=1))
    await bench.cycles(20)
    read_y = cocotb.start_soon(port.read(y, 64, arid=2, partid=1))
    read_z = cocotb.start_soon(port.read(z, 64, arid=3, partid=1))
    await bench.cycles(20)
    await port.read(y, 64, arid=4, partid=2)
    await fetch_x
    x_done = bench.cycle()
    await read_y
    await read_z
    waited = bench.cycle() - x_done
    bench.expect(waited <= 40 + 100, f"parked read completed {waited} cycles after the MSHR was freed")


@cocotb.test()
async def test_wakeup_without_release(dut):
    await run(dut, wakeup_without_release, budget=20000)


# C5
async def outstanding_limit(bench):
    port = bench.ports[0]
    tenant, other = 1, 2
    await set_config(bench, p1=dict(outstanding=(32 << 16) | 16))
    hot = bench.address(0, 770, 0)
    await port.read(hot, 64, arid=30, partid=other)
    bench.memory[0].set_latency(read=(400, 400))

    # The 17th read of the tenant may pass the AR handshake into the address
    # queue, but it is admitted only once one of the 16 is answered, and it
    # then misses with the full memory latency.
    first = len(bench.read_log)
    events = [port.start_read(bench.address(0, 771 + k, 0), 16, arid=k, partid=tenant) for k in range(17)]
    await bench.cycles(100)

    for event in events:
        await event.wait()
    mine = bench.read_log[first:first + 17]
    done = min(t.done_cycle for t in mine[:16])
    first_beat = mine[16].beats[0][0]
    bench.expect(first_beat >= done + 400, f"17th read returned data at {first_beat}, less than the memory "
                                           f"latency after the first of the 16 finished ({done})")

    # within the limit the port stays open for another tenant
    events = [port.start_read(bench.address(0, 800 + k, 0), 16, arid=k, partid=tenant) for k in range(16)]
    await bench.cycles(50)
    start = len(bench.read_log)
    await port.read(hot, 64, arid=31, partid=other)
    latency = bench.read_log[start].beats[0][0] - bench.read_log[start].ar_cycle
    bench.expect(latency <= 14, f"hit of another PARTID took {latency} cycles next to a tenant at its limit")
    for event in events:
        await event.wait()


@cocotb.test()
async def test_outstanding_limit(dut):
    await run(dut, outstanding_limit, budget=30000)


# C6
async def partial_write_bad_clean_word(bench):
    port = bench.ports[0]
    r = bench.regs

    # clean line: both writes survive
    x = bench.address(0, 780, 0)
    await port.read(x, 64, arid=1, partid=2)
    await bench.wait_quiet()
    bench.backdoor.flip_data(x, [1, 2], word=3)
    bench.model.disturb(0, "uncorrectable word")
    first = port.start_write(x + 25, b"\x5a", awid=1, partid=2)
    second = port.start_write(x, bench.random_bytes(8), awid=2, partid=2)
    await first.wait()
    await second.wait()
    bench.expect(first.data.resp == axi.OKAY and second.data.resp == axi.OKAY,
                 "writes to a clean line with a bad word must both get OKAY")
    await port.read(x, 64, arid=1, partid=2)
    await bench.wait_quiet()
    await bench.expect_log(r.ERR_DATA_CLEAN, slice_index=0, addr=x, partid=2)

    # dirty line: the partial write fails and leaves the word, the other write lands
    y = bench.address(0, 781, 0)
    await port.write(y, bench.random_bytes(64), awid=1, partid=2)
    await bench.wait_quiet()
    bench.backdoor.flip_data(y, [1, 2], word=3)
    bench.model.expect_write_error(y, (axi.OKAY, axi.SLVERR))
    first = port.start_write(y + 25, b"\xa5", awid=1, partid=2)
    data = bench.random_bytes(8)
    second = port.start_write(y + 56, data, awid=2, partid=2)
    await first.wait()
    await second.wait()
    bench.expect(first.data.resp == axi.SLVERR, f"partial write onto a bad dirty word got {first.data.resp}")
    bench.expect(second.data.resp == axi.OKAY, f"write to another word got {second.data.resp}")
    await bench.wait_quiet()
    await bench.expect_log(r.ERR_DATA_DIRTY, slice_index=0, addr=y, partid=2)

    # every read of the line fails until the bad word is rewritten whole
    bench.model.expect_read_error(y, (axi.SLVERR,))
    result = await port.read(y + 56, 8, arid=2, partid=2)
    bench.expect(result.resp == axi.SLVERR, "the bad word was changed by the failed write")
    await bench.wait_quiet()
    while await bench.pop_log() is not None:
        pass
    bench.expect(word_data(bench, y, 7) == int.from_bytes(data, "little"),
                 "the other write to the line did not land")
    bench.model.clear_expectation(y)
    repaired = await port.write(y + 24, bench.random_bytes(8), awid=3, partid=2)
    bench.expect(repaired.resp == axi.OKAY, f"whole-word write onto the bad word got {repaired.resp}")
    result = await port.read(y, 64, arid=2, partid=2)
    bench.expect(result.resp == axi.OKAY and result.data[56:64] == data,
                 "line not readable after the bad word was rewritten")


def word_data(bench, addr, word):
    """Data bits of one 64-bit word of a cached line, read through the backdoor."""
    v = bench.variant
    entry = bench.backdoor.find(addr)
    if entry is None:
        return None
    set_index = v.set_of(addr)
    ram = bench.backdoor.data_ram(v.slice_of(addr), set_index % 4)
    row = int(ram[bench.backdoor.data_row_index(set_index, entry.way, word // v.words_per_beat)].value)
    return (row >> ((word % v.words_per_beat) * 72)) & ((1 << 64) - 1)


@cocotb.test()
async def test_partial_write_bad_clean_word(dut):
    await run(dut, partial_write_bad_clean_word, budget=30000)


# Requirement corner cases
async def quota_cut_under_misses(bench):
    port = bench.ports[0]
    v = bench.variant
    r = bench.regs
    tenant = 1
    await bench.set_epoch(200)
    bench.watch_occupancy(interval=1)
    stop = []
    served = [0]

    async def misses(worker_id):
        tag = worker_id * 10000
        while not stop:
            await port.read(bench.address(0, tag % 64 + 820, tag // 64 + 1), 16, arid=worker_id, partid=tenant)
            served[0] += 1
            tag += 1

    workers = [cocotb.start_soon(misses(k)) for k in range(8)]
    await bench.cycles(1500)

    # the ceiling goes to half the occupancy while the misses go on
    before = await bench.apb.counter(0, tenant, "OCCUPANCY")
    ceiling = max(8, before // 2)
    await bench.configure(tenant, ceiling=ceiling)
    await bench.commit()
    at_apply = bench.model.tracker.totals.get(tenant, 0)
    bound = at_apply + 8 * (v.num_slices - 1)
    reads_at_apply = served[0]
    highest = 0
    seen_reclaim = False
    for _ in range(40):
        await Timer(25 * PERIOD_PS, "ps")
        value = await bench.apb.counter(0, tenant, "OCCUPANCY")
        status = await bench.apb.read(r.MAINT_STATUS)
        seen_reclaim |= bool(status & r.MAINT_STATUS_RECLAIM)
        if value > ceiling:
            highest = max(highest, value)
    stop.append(True)
    for worker in workers:
        await worker

    # once the tenant and the ring are quiet the reclaim ends at or under the ceiling
    await bench.wait_quiet()
    await bench.cycles(view_settle(bench))
    from dv.model.llc_model import reclaim_bound
    limit = bench.cycle() + reclaim_bound(v, max(0, before - ceiling))
    while True:
        status = await bench.apb.read(r.MAINT_STATUS)
        if not status & r.MAINT_STATUS_RECLAIM or bench.cycle() > limit:
            break
        await Timer(16 * PERIOD_PS, "ps")
    final = await bench.apb.counter(0, tenant, "OCCUPANCY")
    await bench.stop_watch()
    report(bench, f"quota cut: {before} lines before, ceiling {ceiling}, {at_apply} at the apply, highest "
                  f"{highest} while above the ceiling (bound {bound}), {final} at the end, "
                  f"{served[0] - reads_at_apply} reads served after the apply, RECLAIM seen {seen_reclaim}")
    bench.expect(before > ceiling + 2, f"occupancy {before} was not above the new ceiling {ceiling}")
    bench.expect(highest <= bound, f"occupancy reached {highest} above the ceiling, more than {bound}")
    bench.expect(seen_reclaim, "MAINT_STATUS.RECLAIM never seen set after the cut")
    bench.expect(not status & r.MAINT_STATUS_RECLAIM, "forced reclaim still running after the quiet bound")
    bench.expect(final <= ceiling, f"OCCUPANCY {final} above the ceiling {ceiling} once quiet")
    bench.expect(served[0] > reads_at_apply, "no read was served after the ceiling cut")
    bench.model.ownership.disturb(0)


def view_settle(bench):
    from dv.model.llc_model import view_settle_cycles
    return view_settle_cycles(bench.variant)


@cocotb.test()
async def test_quota_cut_under_misses(dut):
    sets = 2048 if len(dut.s_axi_arvalid) == 8 else 1024
    await run(dut, quota_cut_under_misses, budget=16 * sets + 16 * 1024 + 30000)


async def stash_to_evicted_line(bench):
    """A stash write meets the writeback of its own line. Decided before the
    eviction it is a write hit on an unmarked line, decided after it a miss that
    installs a marked line. Both are legal, and the counters must agree with the
    one that happened."""
    port = bench.ports[0]
    tenant = 1
    bench.stash_used = True
    await set_config(bench, p1=dict(stash_quota=4))
    outcomes = {"hit": 0, "stashed": 0}
    for delay in range(40, 76, 5):
        set_index = 830 + (delay - 40) // 5
        x = bench.address(0, set_index, 0)
        evictor = await make_victim(bench, port, 0, set_index, x, partid=tenant)
        bench.model.disturb(0, "stash write racing an eviction")
        bench.memory[0].set_latency(read=(60, 60), write=(60, 60))
        hits = await bench.apb.counter(0, tenant, "STASH_HIT")
        fallbacks = await bench.apb.counter(0, tenant, "STASH_FALLBACK")
        data = bench.random_bytes(64)
        evicting = port.start_read(evictor, 64, arid=2, partid=tenant)
        await bench.cycles(delay)
        written = await port.write(x, data, awid=3, partid=tenant, stash=True)
        bench.expect(written.resp == axi.OKAY, f"delay {delay}: stash write got {written.resp}")
        await evicting.wait()
        await bench.wait_quiet()
        entry = bench.backdoor.find(x)
        reads = len(bench.memory_reads)
        result = await port.read(x, 64, arid=4, partid=tenant)
        bench.expect(result.data == data, f"delay {delay}: stash write to an evicted line was lost")
        hit_count = await bench.apb.counter(0, tenant, "STASH_HIT") - hits
        fallback_count = await bench.apb.counter(0, tenant, "STASH_FALLBACK") - fallbacks
        if entry is not None and entry.stashed:
            outcomes["stashed"] += 1
            bench.expect(hit_count == 1 and len(bench.memory_reads) == reads,
                         f"delay {delay}: read of the stashed line counted {hit_count} stash hits")
        else:
            outcomes["hit"] += 1
            bench.expect(hit_count == 0, f"delay {delay}: {hit_count} stash hits without a mark")
        bench.expect(fallback_count == 0, f"delay {delay}: {fallback_count} fallbacks below the quota")
        bench.memory[0].set_latency()
    report(bench, f"stash to an evicted line: {outcomes}")


@cocotb.test()
async def test_stash_to_evicted_line(dut):
    await run(dut, stash_to_evicted_line, budget=60000)


async def set_held_by_guarantees(bench):
    port = bench.ports[0]
    await set_config(bench, p1=dict(guarantee=4096), p2=dict(guarantee=4096))
    set_index = 840
    for k in range(8):
        await port.read(bench.address(0, set_index, k), 64, arid=1, partid=1)
        await port.read(bench.address(0, set_index, 8 + k), 64, arid=2, partid=2)

    # a third tenant owning none of the set bypasses every time
    x = bench.address(0, set_index, 50)
    reads = len(bench.memory_reads)
    await port.read(x, 64, arid=3, partid=3)
    await port.read(x, 64, arid=3, partid=3)
    bench.expect(len(bench.memory_reads) == reads + 2, "bypassed line was served from the cache")
    bypass = await bench.apb.counter(0, 3, "BYPASS")
    bench.expect(bypass == 2, f"BYPASS of the third tenant is {bypass}, expected 2")
    bench.expect(owned(bench, 0, set_index, 1) == 8 and owned(bench, 0, set_index, 2) == 8,
                 "a guaranteed line was taken")


@cocotb.test()
async def test_set_held_by_guarantees(dut):
    await run(dut, set_held_by_guarantees, budget=30000)


async def guaranteed_set_full(bench):
    port = bench.ports[0]
    bench.stash_used = True
    await set_config(bench, p1=dict(guarantee=4096), p2=dict(guarantee=4096), p3=dict(stash_quota=4))
    bench.watch_occupancy(interval=1)
    set_index = 850
    for k in range(8):
        if k % 3 == 0:
            await port.write(bench.address(0, set_index, k), bench.random_bytes(64), awid=1, partid=1)
        else:
            await port.read(bench.address(0, set_index, k), 64, arid=1, partid=1)
        if k % 2:
            await port.write(bench.address(0, set_index, 8 + k), bench.random_bytes(64), awid=2, partid=2)
        else:
            await port.read(bench.address(0, set_index, 8 + k), 64, arid=2, partid=2)

    # a tenant that owns none of the set bypasses reads, whole-line and stash writes
    reads = len(bench.memory_reads)
    x, y, z = (bench.address(0, set_index, 50 + k) for k in range(3))
    await port.read(x, 64, arid=3, partid=3)
    await port.read(x, 64, arid=3, partid=3)
    bench.expect(len(bench.memory_reads) == reads + 2, "a bypassed line was served from the cache")
    await port.write(y, bench.random_bytes(64), awid=3, partid=3)
    await port.write(z, bench.random_bytes(64), awid=3, partid=3, stash=True)
    await bench.wait_quiet()
    full = [w for w in bench.memory_writes if w["addr"] in (y, z)]
    bench.expect(len(full) == 2 and all(w["full"] and w["partid"] == 3 for w in full),
                 f"bypassed whole-line writes reached memory as {full}")

    # guaranteed tenants recycle their own lines, the other's stay
    await port.read(bench.address(0, set_index, 60), 64, arid=1, partid=1)
    await port.write(bench.address(0, set_index, 61), bench.random_bytes(64), awid=2, partid=2)
    await port.write(bench.address(0, set_index, 62), bench.random_bytes(64), awid=2, partid=2, stash=True)
    await bench.check_occupancy()
    bench.expect(owned(bench, 0, set_index, 1) == 8 and owned(bench, 0, set_index, 2) == 8,
                 "a line of a tenant at its guarantee was taken")

    # the same from several IDs at once
    events = [port.start_read(bench.address(0, set_index, 70 + k), 64, arid=8 + k, partid=3) for k in range(6)]
    events += [port.start_read(bench.address(0, set_index, 80 + k), 64, arid=16 + k, partid=1) for k in range(3)]
    for event in events:
        await event.wait()
    await bench.wait_quiet()
    bench.expect(owned(bench, 0, set_index, 1) == 8 and owned(bench, 0, set_index, 2) == 8,
                 "a line of a tenant at its guarantee was taken by racing misses")
    for k in list(range(16)) + [50, 51, 52, 60, 61, 62] + list(range(70, 76)) + [80, 81, 82]:
        await port.read(bench.address(0, set_index, k), 64, arid=5, partid=4)


@cocotb.test()
async def test_guaranteed_set_full(dut):
    await run(dut, guaranteed_set_full, budget=40000)
