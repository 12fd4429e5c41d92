"""R channel turns when RREADY stalls on a given beat of a burst."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Event, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import TestFailure, run  # noqa: E402
from dv.env.signals import SliceSignal  # noqa: E402

# Hit latency target, AR handshake to first R beat
HIT_LATENCY = 14

STREAM, TENANT = 3, 1


def report(bench, text):
    bench.log.info(text)
    print(text)


class FollowedReady(SliceSignal):
    """RREADY as the R sink sees it. The sink still samples it, but its writes are dropped."""

    def __init__(self, signal):
        super().__init__(signal.handle, signal.index, signal.width, signal.shared)

    @property
    def value(self):
        return (int(self.handle.value) >> (self.index * self.width)) & 1

    @value.setter
    def value(self, new):
        pass


class ReadyDriver:
    """Drives RREADY of one slice cycle by cycle and keeps what R showed."""

    def __init__(self, bench, slice_index):
        self.bench = bench
        self.slice_index = slice_index
        sink = bench.ports[slice_index].master.read_if.r_channel
        sink.ready = FollowedReady(sink.ready)
        self.vector = bench.upstream_vectors.shared["rready"]
        self.width = len(bench.dut.s_axi_rid) // bench.variant.num_slices
        self.hold = False
        self.plan = None
        self.beat = 0
        self.samples = {}
        self.misses = 0
        self.dropped = Event()
        self.released = Event()
        self.drop_cycle = None
        self.release_cycle = None
        self.vector.set(slice_index, 1)
        cocotb.start_soon(self.run())

    def bit(self, name):
        return (int(getattr(self.bench.dut, name).value) >> self.slice_index) & 1

    def arm(self, phase, length):
        """RREADY low in a cycle in which R shows beat `phase` of a burst, for `length` cycles."""
        self.plan = dict(phase=phase, length=length, state="armed")
        self.dropped = Event()
        self.released = Event()
        self.drop_cycle = None
        self.release_cycle = None

    async def run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.bench.cycle()
            valid, ready, last = self.bit("s_axi_rvalid"), self.bit("s_axi_rready"), self.bit("s_axi_rlast")
            rid = (int(dut.s_axi_rid.value) >> (self.slice_index * self.width)) & ((1 << self.width) - 1)
            self.samples[cycle] = (valid, ready, rid if valid else None, self.beat, last)
            if valid and ready:
                self.beat = 0 if last else self.beat + 1
            self.vector.set(self.slice_index, int(self.next_ready(cycle, valid, ready, last)))

    def next_ready(self, cycle, valid, ready, last):
        plan = self.plan
        if plan is None:
            return not self.hold
        if plan["state"] == "armed":
            # Drop after the beat before the wanted one, which streams in the next cycle
            wanted = plan["phase"]
            if valid and ready and self.beat == wanted:
                plan["state"] = "check"
                return False
            return True
        if plan["state"] == "check":
            beats = self.bench.variant.beats
            shown = valid and not ready and self.beat == plan["phase"] and \
                bool(last) == (plan["phase"] == beats - 1)
            if not shown:
                self.misses += 1
                plan["state"] = "armed"
                return True
            plan["state"] = "stalled"
            plan["low"] = 1
            self.drop_cycle = cycle
            self.dropped.set()
        if plan["state"] == "stalled":
            if plan["low"] >= plan["length"]:
                self.release_cycle = cycle + 1
                self.plan = None
                self.released.set()
                return True
            plan["low"] += 1
            return False
        return True


class RowWatch:
    """Read requests and data-unit rows at the ingress of one slice."""

    def __init__(self, bench, slice_index):
        self.bench = bench
        self.ingress = bench.dut.g_slice[slice_index].u_slice.u_ingress
        self.requests = []
        self.rows = []
        cocotb.start_soon(self.run())

    async def run(self):
        ingress = self.ingress
        while True:
            await RisingEdge(self.bench.dut.clk)
            cycle = self.bench.cycle()
            if int(ingress.ig_req_valid.value) and int(ingress.ig_req_ready.value) and \
                    not int(ingress.ig_req_write.value):
                self.requests.append((cycle, int(ingress.ig_req_line.value), int(ingress.ig_req_partid.value),
                                      int(ingress.ig_req_handle.value)))
            if int(ingress.dt_rd_valid.value):
                self.rows.append((cycle, int(ingress.dt_rd_handle.value), int(ingress.dt_rd_beat.value)))

    def rows_since(self, start):
        return len([row for row in self.rows if row[0] >= start])

    def first_row(self, addr, partid, since):
        """Cycle in which row 0 of the read of addr by partid reached the ingress."""
        line = (addr >> 6) & ((1 << 34) - 1)
        handles = [(cycle, handle) for cycle, req_line, req_partid, handle in self.requests
                   if cycle >= since and req_line == line and req_partid == partid]
        if not handles:
            return None
        asked, handle = handles[0]
        arrived = [cycle for cycle, row_handle, beat in self.rows
                   if cycle > asked and row_handle == handle and beat == 0]
        return arrived[0] if arrived else None


def presented(samples, start, end):
    """(cycle, RID) of every burst whose first beat is on R for the first time in start..end."""
    shown = False
    bursts = []
    for cycle in range(start, end + 1):
        if cycle not in samples:
            continue
        valid, ready, rid, beat, last = samples[cycle]
        if valid and beat == 0 and not shown:
            bursts.append((cycle, rid))
            shown = True
        if valid and ready:
            shown = not last
    return bursts


async def wait_ar(bench, arid, addr, since):
    await bench.until(lambda: any(t.arid == arid and t.addr == addr and t.ar_cycle >= since
                                  for t in bench.read_log[-40:]), limit=400, what=f"AR of ID {arid}")
    return [t for t in bench.read_log if t.arid == arid and t.addr == addr and t.ar_cycle >= since][-1]


def bursts_after(bench, start):
    return sorted((t.beats[0][0], t.user & 0x1F, t.arid) for t in bench.read_log
                  if t.beats and t.beats[0][0] >= start)


async def r_stall_last_beat(bench):
    port = bench.ports[0]
    v = bench.variant
    last = v.beats - 1
    bench.memory[0].set_latency(read=(20, 20))
    driver = ReadyDriver(bench, 0)
    watch = RowWatch(bench, 0)

    # (kind, phase, bursts before the drop, stall length, tenant offset)
    # kind "stall": the tenant's AR comes this many cycles after the drop.
    # kind "waiting": RREADY drops at the first wanted beat this many cycles
    # after the tenant's AR.
    # Every stall outlasts the tenant's hit latency, and R opens only once
    # every stream row is in the ROB, so the tenant's first row arrives
    # during the stall. The bound is counted from that arrival, which the
    # ingress ports show.
    middle = last // 2
    rounds = [
        ("stall", last, 1, 24, 0),
        ("stall", last, 2, 40, 3),
        ("stall", last, 3, 64, 9),
        ("stall", last, 2, 18, 1),
        ("stall", last, 4, 32, 6),
        ("stall", last, 1, 22, 5),
        ("stall", 0, 2, 32, 2),
        ("stall", middle, 3, 40, 4),
        ("waiting", last, 2, 24, 1),
        ("waiting", last, 3, 40, 4),
        ("waiting", last, 1, 16, 8),
        ("waiting", last, 2, 20, 2),
    ]

    # resident lines for both PARTIDs
    stream_lines = [bench.address(0, 300 + k, 1) for k in range(32)]
    tenant_lines = [bench.address(0, 40 + k, 0) for k in range(len(rounds))]
    for k, addr in enumerate(stream_lines):
        await port.read(addr, 64, arid=k % 16, partid=STREAM)
    for addr in tenant_lines:
        await port.read(addr, 64, arid=20, partid=TENANT)
    await bench.wait_quiet()

    results = []
    for index, (kind, phase, skip, length, offset) in enumerate(rounds):
        # Every stream read has its data before RREADY rises. The ROB takes
        # one row a cycle, so in edge the 128 rows of the stream outlast a
        # fixed wait after the last AR.
        driver.hold = True
        start = bench.cycle()
        events = [port.start_read(addr, 64, arid=k % 16, partid=STREAM) for k, addr in enumerate(stream_lines)]
        await bench.until(lambda: len([t for t in bench.read_log if t.ar_cycle >= start]) >= len(events),
                          limit=800, what="every stream AR")
        await bench.until(lambda: watch.rows_since(start) >= len(stream_lines) * v.beats, limit=800,
                          what="every stream row in the ROB")
        await bench.cycles(8)
        driver.hold = False
        opened = bench.cycle()
        await bench.until(lambda: len(bursts_after(bench, opened)) >= skip, limit=400,
                          what="stream bursts before the drop")

        arid = 32 + index
        tenant_addr = tenant_lines[index]
        if kind == "stall":
            driver.arm(phase, length)
            await driver.dropped.wait()
            await bench.cycles(offset)
            since = bench.cycle()
            hit = port.start_read(tenant_addr, 64, arid=arid, partid=TENANT)
            tenant = await wait_ar(bench, arid, tenant_addr, since)
        else:
            since = bench.cycle()
            hit = port.start_read(tenant_addr, 64, arid=arid, partid=TENANT)
            tenant = await wait_ar(bench, arid, tenant_addr, since)
            await bench.until(lambda: bench.cycle() >= tenant.ar_cycle + offset, limit=100,
                              what="drop point")
            driver.arm(phase, length)
            await driver.dropped.wait()
        await driver.released.wait()
        await hit.wait()
        for event in events:
            await event.wait()
        await bench.cycles(4)

        drop, release = driver.drop_cycle, driver.release_cycle
        if kind == "stall" and not drop <= tenant.ar_cycle < release:
            raise TestFailure(f"round {index}: tenant AR at {tenant.ar_cycle} outside the stall "
                              f"{drop} to {release}")
        if kind == "waiting" and not tenant.ar_cycle < drop < tenant.beats[0][0]:
            raise TestFailure(f"round {index}: tenant read (AR {tenant.ar_cycle}, first beat "
                              f"{tenant.beats[0][0]}) was not waiting at the drop in {drop}")

        if release - max(drop, tenant.ar_cycle) < HIT_LATENCY:
            raise TestFailure(f"round {index}: RREADY rose {release - max(drop, tenant.ar_cycle)} cycles "
                              f"after the tenant's AR and the drop, short of the hit latency")
        arrival = watch.first_row(tenant_addr, TENANT, tenant.ar_cycle)
        if arrival is None:
            raise TestFailure(f"round {index}: no data-unit row 0 seen at the ingress for the tenant's read")
        if kind == "stall" and not drop <= arrival < release:
            raise TestFailure(f"round {index}: the tenant's first row arrived in {arrival}, outside the "
                              f"stall {drop} to {release}, so the round shows nothing")

        # Counted from the cycle in which the tenant's first row arrives. A
        # burst already on R in that cycle is not counted.
        shown = presented(driver.samples, opened, bench.cycle())
        tenant_shown = [c for c, ident in shown if ident == arid]
        if not tenant_shown:
            raise TestFailure(f"round {index}: the tenant's burst was not seen on R")
        first = tenant_shown[0]
        counted = [(c, ident) for c, ident in shown if ident != arid and arrival < c < first]
        later = [c for c, p, _ in bursts_after(bench, opened) if p == STREAM]
        if not [c for c in later if c > first]:
            raise TestFailure(f"round {index}: the stream ran dry before the tenant's read, so "
                              f"the round shows nothing")
        results.append(len(counted))
        report(bench, f"round {index} ({kind}, beat {phase}, {length} cycles low): drop {drop}, "
                      f"release {release}, tenant AR {tenant.ar_cycle}, first row {arrival}, "
                      f"first beat {first}, stream bursts between {len(counted)} {counted}")
        bench.expect(len(counted) <= 1,
                     f"round {index}: RREADY low for {length} cycles from beat {phase} of a burst, the "
                     f"tenant's read hit waited for {len(counted)} stream bursts after its first row "
                     f"arrived, at most one is allowed")
        await bench.wait_quiet()

    if driver.misses:
        report(bench, f"{driver.misses} drops found R without the wanted beat and were tried again")
    report(bench, f"stream bursts ahead of the tenant per round: {results}, worst {max(results)}")


@cocotb.test()
async def test_r_stall_last_beat(dut):
    await run(dut, r_stall_last_beat, budget=40000)
