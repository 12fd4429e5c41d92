"""pyuvm environment, scoreboard and scenario runner for bll_top."""

import logging
import random
import time
import warnings

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiMaster
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_root, uvm_test

from ..model import axi
from ..model import variant as variants
from ..model.llc_model import LlcModel, reclaim_bound
from ..model.regmap import RegisterMap
from ..model.variant import LINE_BYTES
from . import coverage
from .backdoor import Backdoor
from .interconnect import LimitedPort, OutstandingLimiter
from .memory import MemoryPort, MemoryStore
from .monitor import BusMonitor
from .registers import RegisterAgent
from .signals import PortVectors
from .targets import Targets

PERIOD_PS = 4000

# cocotbext-axi still calls cocotb APIs that 2.x deprecates; the notices only hide real output.
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")


class TestFailure(AssertionError):
    pass


class UpstreamPort:
    """AxiMaster on one slice's slave port, with PARTID and stash in AxUSER."""

    def __init__(self, entity, dut, variant, index):
        self.index = index
        self.variant = variant
        bus = AxiBus.from_prefix(entity, "s_axi")
        self.master = AxiMaster(bus, dut.clk, dut.rst_n, reset_active_level=False)
        self.limited = None
        for name in ("cocotb." + entity._name, "cocotb." + entity._name + ".s_axi"):
            logging.getLogger(name).setLevel(logging.WARNING)

    @staticmethod
    def user(partid, stash=False):
        return (partid & 0x1F) | (int(stash) << 5)

    async def read(self, addr, length, arid=0, partid=0, burst=axi.INCR, size=None, lock=0):
        if self.limited:
            return await self.limited.read(addr, length, arid=arid, partid=partid, burst=burst,
                                           size=size, lock=lock)
        return await self.master.read(addr, length, arid=arid, burst=burst, size=size,
                                      lock=lock, user=self.user(partid))

    async def write(self, addr, data, awid=0, partid=0, stash=False, burst=axi.INCR, size=None,
                    lock=0):
        if self.limited:
            return await self.limited.write(addr, data, awid=awid, partid=partid, stash=stash,
                                            burst=burst, size=size, lock=lock)
        return await self.master.write(addr, bytes(data), awid=awid, burst=burst, size=size,
                                       lock=lock, user=self.user(partid, stash))

    def start_read(self, addr, length, arid=0, partid=0, burst=axi.INCR, size=None, lock=0):
        if self.limited:
            return self.limited.start(self.limited.read(addr, length, arid=arid, partid=partid,
                                                        burst=burst, size=size, lock=lock))
        return self.master.init_read(addr, length, arid=arid, burst=burst, size=size, lock=lock,
                                     user=self.user(partid))

    def start_write(self, addr, data, awid=0, partid=0, stash=False, burst=axi.INCR, size=None,
                    lock=0):
        if self.limited:
            return self.limited.start(self.limited.write(addr, data, awid=awid, partid=partid,
                                                         stash=stash, burst=burst, size=size,
                                                         lock=lock))
        return self.master.init_write(addr, bytes(data), awid=awid, burst=burst, size=size,
                                      lock=lock, user=self.user(partid, stash))


class BllScoreboard(uvm_component):
    """Checks every completed transaction against the reference model."""

    def build_phase(self):
        self.bench = ConfigDB().get(self, "", "BENCH")
        self.errors = []
        self.read_latencies = []
        self.max_errors = 50

    def error(self, text):
        self.logger.error(text)
        if len(self.errors) < self.max_errors:
            self.errors.append(text)

    @property
    def model(self):
        return self.bench.model

    def _concurrent(self, port_index, own_reads, own_writes):
        port = self.bench.monitor.ports[port_index]
        reads = sum(len(q) for q in port.reads.values())
        writes = sum(len(q) for q in port.writes.values())
        return reads > own_reads or writes > own_writes

    def on_read_request(self, txn):
        self.bench.touch(txn.port, txn.addr)
        self.bench.read_log.append(txn)
        self.model.on_read_request(txn, concurrent=self._concurrent(txn.port, 1, 0))
        coverage.sample_partid(txn.user & 0x1F)

    def on_read_done(self, txn):
        bench = self.bench
        v = bench.variant
        expected = self.model.expected_read_resps(txn)
        resp = txn.resp
        where = f"slice {txn.port} read {txn.addr:#x} ID {txn.arid:#x} len {txn.length} " \
                f"size {txn.size} burst {txn.burst}"
        if resp not in expected:
            self.error(f"{where}: RRESP {axi.RESP_NAMES[resp]}, expected "
                       f"{'/'.join(axi.RESP_NAMES[r] for r in sorted(expected))}")
        narrow = txn.size < v.size_full
        coverage.sample_read(txn, narrow, coverage.outstanding_bin(getattr(txn, "outstanding", 0)))
        self._sample_overlap(txn)
        if txn.beats:
            self.read_latencies.append(txn.beats[0][0] - txn.ar_cycle)
        if resp != axi.OKAY or self.model.protocol_error(txn):
            return
        layout = axi.burst_bytes(txn.addr, txn.length, txn.size, txn.burst, v.beat_bytes)
        values = []
        for (_, data, _, _), lanes in zip(txn.beats, layout):
            for byte_addr, lane in lanes:
                values.append((byte_addr, (data >> (8 * lane)) & 0xFF))
        problems = self.model.scoreboard.check(values, txn.ar_cycle, txn.done_cycle,
                                               partid=txn.user & 0x1F)
        for addr, seen, allowed in problems[:4]:
            self.error(f"{where}: byte {addr:#x} read {seen:#04x}, allowed "
                       f"{', '.join(f'{a:#04x}' for a in allowed)}")

    def _sample_overlap(self, txn):
        for write in self.model.scoreboard.history.get(txn.addr // LINE_BYTES, ()):
            if write.start > txn.done_cycle:
                continue
            if write.b_cycle is None or write.b_cycle >= txn.ar_cycle:
                coverage.sample_overlap("read_during_write")
            else:
                coverage.sample_overlap("read_after_b")

    def on_write_request(self, txn):
        self.bench.touch(txn.port, txn.addr, install=txn.full_line())
        self.model.on_write_request(txn, concurrent=self._concurrent(txn.port, 0, 1))
        if txn.strobe_violation and not self.model.protocol_error(txn):
            self.error(f"slice {txn.port} write {txn.addr:#x}: testbench drove strobes outside "
                       f"the active lanes")
        txn.record = None
        if not self.model.protocol_error(txn):
            txn.record = self.model.scoreboard.add_write(txn.port, txn.awid, txn.seq,
                                                         txn.start_cycle, txn.data)

    def on_write_done(self, txn):
        self.bench.touch(txn.port, txn.addr, install=txn.full_line())
        expected = self.model.expected_write_resps(txn)
        if txn.bresp not in expected:
            self.error(f"slice {txn.port} write {txn.addr:#x} ID {txn.awid:#x}: BRESP "
                       f"{axi.RESP_NAMES[txn.bresp]}, expected "
                       f"{'/'.join(axi.RESP_NAMES[r] for r in sorted(expected))}")
        coverage.sample_write(txn)
        record = getattr(txn, "record", None)
        if record is not None:
            # A maintenance check asks what memory may hold as of its GO, so the
            # history is kept from there until the check is done.
            oldest = self.bench.monitor.oldest_live_ar()
            if self.bench.history_from is not None:
                oldest = min(oldest, self.bench.history_from)
            self.model.scoreboard.complete_write(record, txn.b_cycle, txn.bresp == axi.OKAY, oldest)

    def on_memory_read(self, slice_index, request):
        self.bench.touch(slice_index, request["addr"])
        self.bench.memory_reads.append((slice_index, request["addr"], request["user"] & 0x1F,
                                        request["cycle"]))
        self.bench.memory_read_log.append(request)
        line = request["addr"] // LINE_BYTES
        partid = request["user"] & 0x1F
        history = self.model.ownership.lines[slice_index].get(line)
        if history is None or partid not in history.accessors:
            self.error(f"slice {slice_index}: memory read of {request['addr']:#x} with PARTID "
                       f"{partid}, which never requested that line")

    def on_memory_read_done(self, slice_index, request):
        self.bench.touch(slice_index, request["addr"], install=True)

    def on_memory_write(self, slice_index, request):
        self.bench.touch(slice_index, request["addr"])
        self.bench.memory_write_log.append(request)
        v = self.bench.variant
        line = request["addr"] // LINE_BYTES
        partid = request["user"] & 0x1F
        history = self.model.ownership.lines[slice_index].get(line)
        if history is None or partid not in history.accessors:
            self.error(f"slice {slice_index}: memory write of {request['addr']:#x} with PARTID "
                       f"{partid}, which never requested that line")
        full = True
        poisoned = False
        for k, (data, strobe, wuser, _) in enumerate(request["beats"]):
            if strobe != (1 << v.beat_bytes) - 1:
                full = False
            base = request["addr"] + k * v.beat_bytes
            for lane in range(v.beat_bytes):
                if not (strobe >> lane) & 1:
                    continue
                if (wuser >> (lane // 8)) & 1:
                    poisoned = True
                    continue
                value = (data >> (8 * lane)) & 0xFF
                if not self.model.scoreboard.plausible(base + lane, value):
                    self.error(f"slice {slice_index}: memory write of byte {base + lane:#x} = "
                               f"{value:#04x}, a value never written there")
                    return
        coverage.sample_memory_write(full, poisoned)
        wuser = [beat[2] for beat in request["beats"]]
        strobes = [beat[1] for beat in request["beats"]]
        self.bench.memory_writes.append(dict(slice=slice_index, addr=request["addr"], partid=partid,
                                             full=full, wuser=wuser, strobes=strobes,
                                             data=[beat[0] for beat in request["beats"]],
                                             cycle=request["cycle"], port_request=request))

    def on_reset_end(self, cycle):
        self.model.on_reset(self.bench.store.snapshot())


class BllEnv(uvm_env):
    def build_phase(self):
        self.bench = ConfigDB().get(self, "", "BENCH")
        self.scoreboard = BllScoreboard("scoreboard", self)

    def connect_phase(self):
        bench = self.bench
        for port in bench.memory.values():
            bench.monitor.add_listener(port)
        bench.monitor.add_listener(self.scoreboard)
        bench.scoreboard = self.scoreboard


class BllTest(uvm_test):
    def build_phase(self):
        self.bench = ConfigDB().get(self, "", "BENCH")
        self.env = BllEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.bench.run_body()
        finally:
            self.drop_objection()

    def check_phase(self):
        self.bench.verdict()


class Bench:
    """What a test body works with."""

    def __init__(self, dut, body, budget, slices=(0,), seed=None, name="test",
                 check_occupancy=True, reset_cycles=8, interconnect=False):
        self.dut = dut
        self.body = body
        self.budget = budget
        self.name = name
        self.variant = variants.current(dut)
        self.regs = RegisterMap()
        # cocotb mixes the runner's --seed with the test name. The SEED that
        # make exports is not read, because make exports it only when it is
        # given on the command line, and CI runs the runner directly.
        if seed is None:
            seed = int(cocotb.RANDOM_SEED)
        self.seed = seed
        self.rng = random.Random(self.seed)
        self.store = MemoryStore(self.seed)
        self.model = LlcModel(self.variant, self.regs, self.store.snapshot())
        self.slices = tuple(slices)
        self.check_occupancy_at_end = check_occupancy
        self.reset_cycles = reset_cycles
        self.log = logging.getLogger(f"cocotb.bench.{name}")
        self.extra_errors = []
        self.targets = Targets(self.log)
        self.memory_reads = []
        self.memory_writes = []
        self.read_log = []
        self.memory_read_log = []
        self.memory_write_log = []
        self.occupancy_offset = {}
        self.scoreboard = None
        self.touched = {}
        self.recent = {}
        self.installing = {}
        self.watch_task = None
        self.watch_stop = []
        self.watch_interval = 1
        self.watch_ceilings = True
        self.watch_seconds = 0.0
        self.stash_used = False
        self.history_from = None

        v = self.variant
        self.check_parameters()
        self.upstream_vectors = PortVectors(dut, v, "s_axi")
        self.memory_vectors = PortVectors(dut, v, "m_axi")
        self.monitor = BusMonitor(dut, v, self.upstream_vectors, self.memory_vectors, PERIOD_PS)
        self.ports = {}
        self.memory = {}
        for i in self.slices:
            self.ports[i] = UpstreamPort(self.upstream_vectors.entity(i), dut, v, i)
            self.memory[i] = MemoryPort(self.memory_vectors.entity(i), dut.clk, dut.rst_n, v,
                                        self.store, i, PERIOD_PS, self.seed)

        # With interconnect set, each port holds a PARTID's requests at its
        # active OUTSTANDING limits, as the interconnect must. Tests of the
        # slice's own hold at the limits leave it off.
        self.limiters = {}
        if interconnect:
            for i, port in self.ports.items():
                self.limiters[i] = OutstandingLimiter(self.model.config, v.num_partids)
                port.limited = LimitedPort(port, self.limiters[i])
        self.apb = RegisterAgent(dut, self.regs)
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host.s_apb").setLevel(logging.WARNING)
        self.backdoor = Backdoor(dut, v)
        dut.s_inst_valid.value = 0
        dut.s_inst_partid.value = 0
        dut.s_inst_count.value = 0

    def check_parameters(self):
        v = self.variant
        widths = {"s_axi_wdata": v.data_w * v.num_slices, "s_axi_arvalid": v.num_slices,
                  "m_axi_ruser": v.data_w // 64 * v.num_slices}
        for name, width in widths.items():
            actual = len(getattr(self.dut, name))
            if actual != width:
                raise TestFailure(f"{name} is {actual} bits; BLL_VARIANT={v.name} needs {width}")

    # Time
    def cycle(self):
        return self.monitor.cycle()

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def until(self, condition, limit=5000, what="condition"):
        """Wait clock by clock until condition() holds."""
        start = self.cycle()
        while not condition():
            if self.cycle() - start > limit:
                raise TestFailure(f"{what} not reached within {limit} cycles")
            await RisingEdge(self.dut.clk)

    async def wait_quiet(self, limit=20000, settle=64):
        start = self.cycle()
        while not self.monitor.quiet():
            if self.cycle() - start > limit:
                raise TestFailure(f"traffic still outstanding {limit} cycles after the last request")
            await Timer(16 * PERIOD_PS, "ps")
        await ClockCycles(self.dut.clk, settle)

    # Reset
    async def reset(self, cycles=None):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles or self.reset_cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def wait_init(self, limit=None):
        limit = limit or self.variant.init_cycles * 2 + 200
        for _ in range(limit // 16):
            status = await self.apb.read(self.regs.STATUS)
            if status & self.regs.STATUS_INIT_DONE:
                return
            await Timer(16 * PERIOD_PS, "ps")
        raise TestFailure("STATUS.INIT_DONE not set after the init walk")

    async def check_identity(self):
        v = self.variant
        r = self.regs
        ident = await self.apb.read(r.ID)
        config = await self.apb.read(r.CONFIG)
        if ident != r.ID_VALUE:
            raise TestFailure(f"ID reads {ident:#x}, expected {r.ID_VALUE:#x}")
        slices = (config >> r.CONFIG_SLICES_LSB) & 0xFF
        partids = (config >> r.CONFIG_PARTIDS_LSB) & 0xFF
        set_bits = (config >> r.CONFIG_SET_BITS_LSB) & 0xFF
        pctl = (config >> r.CONFIG_PCTL_BIT) & 1
        seen = (slices, partids, set_bits, pctl)
        expected = (v.num_slices, v.num_partids, v.set_w, int(v.has_pctl))
        if seen != expected:
            raise TestFailure(f"CONFIG {config:#x} gives slices/PARTIDs/set bits/controller "
                              f"{seen}, BLL_VARIANT={v.name} is {expected}")

    # Running
    async def watchdog(self):
        await Timer(self.budget * PERIOD_PS, "ps")
        raise TestFailure(f"{self.name} exceeded its budget of {self.budget} cycles")

    async def start(self):
        # Reset is held from time zero so no checker sees the random power-up state.
        self.dut.rst_n.value = 0
        await Timer(PERIOD_PS // 2, "ps")
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, "ps").start(start_high=False))
        cocotb.start_soon(self.monitor.run())
        self.watchdog_task = cocotb.start_soon(self.watchdog())
        await self.reset()
        await self.wait_init()

    async def run_body(self):
        await self.start()
        await self.check_identity()
        await self.body(self)
        await self.wait_quiet()

        # The watcher reports its findings even when the teardown check fails
        try:
            if self.check_occupancy_at_end:
                await self.check_occupancy()
        finally:
            await self.stop_watch()
        self.watchdog_task.cancel()

    def all_errors(self):
        return self.monitor.errors + (self.scoreboard.errors if self.scoreboard else []) + \
            self.extra_errors

    def expect(self, condition, text):
        if not condition:
            self.log.error(text)
            self.extra_errors.append(text)

    def check_target(self, name, ok, text):
        """A figure against its target. A miss fails the test at the verdict, after every other check."""
        self.targets.check(name, ok, text)

    def fail_now_if_errors(self):
        errors = self.all_errors()
        if errors:
            raise TestFailure(f"{len(errors)} check(s) failed, first: " + " | ".join(errors[:5]))

    def verdict(self):
        sb = self.model.scoreboard
        self.log.info("%s: %d reads and %d bytes checked", self.name, sb.reads_checked,
                      sb.bytes_checked)
        coverage.report(self.log, self.name)
        self.fail_now_if_errors()
        self.targets.raise_missed()

    # Whole-cache occupancy
    def touch(self, slice_index, addr, install=False):
        key = (slice_index, self.variant.set_of(addr))
        self.touched[key] = self.recent[key] = self.cycle()
        if install:
            self.installing[key] = self.cycle()

    def sample_rows(self, rows, cycle):
        tracker = self.model.tracker
        evictions = []
        for slice_index, set_index in rows:
            raw = self.backdoor.tag_row(slice_index, set_index)
            if tracker.raw.get((slice_index, set_index)) == raw:
                continue
            entries = self.backdoor.set_entries(slice_index, set_index)
            evictions += tracker.update(slice_index, set_index, raw, entries, cycle)

        # Rows that no install touches can lose lines to walks and reclaims. The
        # guarantee-only watch does not read them every cycle, so the rows of a
        # guaranteed victim are read again before its total is judged.
        if not self.watch_ceilings:
            victims = {victim for victim, _, _, _ in evictions
                       if self.model.config.in_force(victim, "GUARANTEE")[0]}
            for key in tracker.rows_of(victims):
                raw = self.backdoor.tag_row(*key)
                if tracker.raw.get(key) != raw:
                    entries = self.backdoor.set_entries(*key)
                    evictions += tracker.update(key[0], key[1], raw, entries, cycle)
        tracker.check(cycle, evictions, ceilings=self.watch_ceilings)

    def watch_occupancy(self, interval=1):
        """Sample the tag rows of recently used sets every interval cycles and check
        each PARTID's whole-cache occupancy against its ceiling and guarantee."""
        upgrade = self.watch_task is not None and not self.watch_ceilings
        self.watch_interval = interval
        self.watch_ceilings = True

        # The guarantee-only watch left out rows that no install touched
        if upgrade:
            self.sample_rows(sorted(self.touched), self.cycle())
        self._start_watch()

    def watch_guarantees(self):
        """Check every allocation against the guarantees only. Rows are read while
        an install can still land in them, which costs far less than the full watch."""
        if self.watch_task is None:
            self.watch_interval = 1
            self.watch_ceilings = False
            self._start_watch()

    def _start_watch(self):
        if self.watch_task is not None:
            return
        self.watch_stop = []
        self.sample_rows(sorted(self.touched), self.cycle())
        self.watch_task = cocotb.start_soon(self._watch())

    async def _watch(self):
        # Rows change only through requests of their own sets, and an install ends
        # within 64 cycles of the last transaction of its line (SLICE_STATUS.IDLE).
        # A row is therefore read until 128 cycles after the last upstream request,
        # memory transfer or write of its set.
        # Maintenance walks, forced reclaims and the scrubber change rows that no
        # request touches, so every row ever touched is read again now and then.
        # The guarantee-only watch reads a row only after a memory read or a
        # whole-line write of its set, because only installs take lines.
        window = 128
        full_every = 512
        last_full = self.cycle()
        while not self.watch_stop:
            await ClockCycles(self.dut.clk, self.watch_interval)
            if self.monitor.in_reset:
                continue
            now = self.cycle()
            rows = self.recent if self.watch_ceilings else self.installing
            stale = [key for key, last in rows.items() if now - last > window]
            for key in stale:
                del rows[key]
            started = time.process_time()
            if self.watch_ceilings and now - last_full >= full_every:
                last_full = now
                self.sample_rows(sorted(self.touched), now)
            else:
                self.sample_rows(list(rows), now)
            self.watch_seconds += time.process_time() - started

    async def stop_watch(self):
        if self.watch_task is None:
            return
        self.watch_stop.append(True)
        await self.watch_task
        self.watch_task = None
        tracker = self.model.tracker
        self.sample_rows(sorted(self.touched), self.cycle())
        for line in tracker.report():
            self.log.info("occupancy: %s", line)
            print(f"{self.name}: {line}")
        self.log.info("occupancy: %d samples, %d evictions by another PARTID, %d of them from a "
                      "PARTID with a guarantee", tracker.samples, tracker.evictions,
                      tracker.guarded_evictions)
        print(f"{self.name}: {tracker.samples} occupancy samples in {self.watch_seconds:.1f} CPU seconds, "
              f"{tracker.evictions} lines taken by another PARTID, {tracker.guarded_evictions} of them from a "
              f"PARTID with a guarantee")
        for problem in tracker.problems:
            self.expect(False, f"occupancy: {problem}")

    # Quiet-point ownership and occupancy
    async def wait_idle(self, slices, limit=5000):
        """Wait for SLICE_STATUS.IDLE of every slice in slices. A forced reclaim
        holds IDLE low, so its bound is allowed on top while RECLAIM is set."""
        v = self.variant
        for slice_index in slices:
            start = self.cycle()
            allowed = limit
            while True:
                status = await self.apb.read(self.regs.slice_status(slice_index))
                if status & self.regs.SLICE_STATUS_IDLE:
                    break
                if status & self.regs.SLICE_STATUS_RECLAIM:
                    allowed = limit + reclaim_bound(v, v.lines_per_slice)
                if self.cycle() - start > allowed:
                    raise TestFailure(f"slice {slice_index} not idle {limit} cycles after traffic stopped")
                await Timer(8 * PERIOD_PS, "ps")

    async def check_occupancy(self, slices=None, counters=True, views=False):
        """Tag RAM against the model, and OCCUPANCY (and, where exact, every counter).
        With views, VIEW of the PARTIDs that own lines as well."""
        v = self.variant
        slices = self.slices if slices is None else slices
        await self.wait_quiet()
        await self.wait_idle(slices)
        occupancy = [dict() for _ in range(v.num_slices)]
        for slice_index in range(v.num_slices):
            entries = self.backdoor.slice_entries(slice_index)
            problems, _ = self.model.ownership.check_tags(slice_index, entries)
            counts = self.model.ownership.model_counts(slice_index, entries)
            for problem in problems[:8]:
                self.expect(False, f"tag check: {problem}")
            if slice_index not in slices:
                self.expect(not entries, f"slice {slice_index} has {len(entries)} valid lines "
                                         f"and carried no traffic")
                continue
            exact = self.model.exact[slice_index]
            if exact.enabled:
                seen = {(e.set_index, e.way): (e.dirty, e.owner, e.tag) for e in entries}
                expected = exact.entries()
                for key in sorted(set(seen) | set(expected)):
                    if seen.get(key) != expected.get(key):
                        self.expect(False, f"slice {slice_index} set {key[0]} way {key[1]}: tag RAM "
                                           f"(dirty, owner, tag) {seen.get(key)}, model {expected.get(key)}")
                        break
                marks = {(e.set_index, e.way) for e in entries if e.stashed}
                self.expect(marks == exact.marks(), f"slice {slice_index}: stashed marks at (set, way) "
                                                    f"{sorted(marks)[:6]}, model {sorted(exact.marks())[:6]}")
            else:
                bound = self.model.ownership.exact_occupancy(slice_index, self.model.config)
                if bound is not None:
                    self.expect(counts == bound, f"slice {slice_index}: owners in the tag RAM "
                                                 f"{counts}, the model allocated exactly {bound}")
            if not counters:
                continue
            for partid in range(v.num_partids):
                value = await self.apb.counter(slice_index, partid, "OCCUPANCY")
                expected = counts.get(partid, 0) + self.occupancy_offset.get((slice_index, partid), 0)
                occupancy[slice_index][partid] = expected
                self.expect(value == expected,
                            f"slice {slice_index} PARTID {partid}: OCCUPANCY reads {value}, "
                            f"expected {expected}, the valid lines it owns in the model")
            if self.stash_used:
                await self.check_stash_occupancy(slice_index, entries)
            if exact.enabled:
                await self.check_counters(slice_index)
        if views:
            await self.check_views(slices, occupancy)
        self.fail_now_if_errors()

    async def check_stash_occupancy(self, slice_index, entries):
        """STASH_OCC of every PARTID against the marked lines it owns in the tag RAM."""
        marked = {}
        for e in entries:
            if e.valid and e.stashed:
                marked[e.owner] = marked.get(e.owner, 0) + 1
        for partid in range(self.variant.num_partids):
            value = await self.apb.counter(slice_index, partid, "STASH_OCC")
            self.expect(value == marked.get(partid, 0), f"slice {slice_index} PARTID {partid}: STASH_OCC "
                                                        f"reads {value}, {marked.get(partid, 0)} marked lines "
                                                        f"in the tag RAM")
            exact = self.model.exact[slice_index]
            if exact.enabled:
                self.expect(value == exact.stash_occupancy(partid), f"slice {slice_index} PARTID {partid}: "
                                                                    f"STASH_OCC {value}, model "
                                                                    f"{exact.stash_occupancy(partid)}")

    async def mapped_counter(self, slice_index, partid, name):
        """A counter that must be mapped. PSLVERR is a failed check, and reads as 0."""
        value, error = await self.apb.read_or_error(self.regs.counter(slice_index, partid, name))
        if error:
            self.expect(False, f"slice {slice_index} PARTID {partid}: {name} read gets PSLVERR")
            return 0
        return value

    async def check_views(self, slices, occupancy):
        """VIEW of every PARTID that owns a line somewhere, and of PARTID 0."""
        from ..model.llc_model import expected_view, view_settle_cycles
        owners = {0} | {p for counts in occupancy for p, n in counts.items() if n}
        await ClockCycles(self.dut.clk, view_settle_cycles(self.variant))
        for slice_index in slices:
            for partid in sorted(owners):
                value = await self.mapped_counter(slice_index, partid, "VIEW")
                expected = expected_view(self.variant, occupancy, slice_index, partid)
                self.expect(value == expected, f"slice {slice_index} PARTID {partid}: VIEW reads "
                                               f"{value}, expected {expected}")

    async def check_counters(self, slice_index, partids=None):
        """Every event counter against the exact model (only while it is exact)."""
        from ..model.llc_model import COUNTERS
        exact = self.model.exact[slice_index]
        if partids is None:
            partids = sorted({p for p, _ in exact.counters} | {0})
        # NACK is left out: a refusal while a line's fill retires depends on
        # pipeline timing the specification leaves open.
        for partid in partids:
            for name in COUNTERS[1:]:
                if name == "NACK":
                    continue
                value = await self.apb.counter(slice_index, partid, name)
                expected = exact.counter(partid, name)
                self.expect(value == expected, f"slice {slice_index} PARTID {partid}: {name} reads "
                                               f"{value}, expected {expected}")

    # Registers
    async def pop_log(self):
        """Head of the error log as a dict (None when empty), popped."""
        r = self.regs
        status = await self.apb.read(r.ERRLOG_STATUS)
        if not status & r.ERRLOG_COUNT_MASK:
            return None
        info = await self.apb.read(r.ERRLOG_INFO)
        low = await self.apb.read(r.ERRLOG_ADDR_LO)
        high = await self.apb.read(r.ERRLOG_ADDR_HI)
        await self.apb.write(r.ERRLOG_POP, r.ERRLOG_POP_HEAD)
        return dict(type=(info >> r.ERRLOG_TYPE_LSB) & 0xF, slice=(info >> r.ERRLOG_SLICE_LSB) & 0x7,
                    partid=(info >> r.ERRLOG_PARTID_LSB) & 0x1F, way=(info >> r.ERRLOG_WAY_LSB) & 0xF,
                    syndrome=(info >> r.ERRLOG_SYNDROME_LSB) & 0xFF, addr=(high & 0xFF) << 32 | low,
                    count=status & r.ERRLOG_COUNT_MASK)

    async def expect_log(self, kind, slice_index=None, addr=None, partid=None, way=None):
        """Pop one entry and compare the given fields; returns the entry."""
        entry = await self.pop_log()
        name = f"error log entry of type {kind}"
        if entry is None:
            self.expect(False, f"{name} missing, the log is empty")
            return None
        wanted = dict(type=kind, slice=slice_index, addr=addr, partid=partid, way=way)
        for field, value in wanted.items():
            if value is not None and entry[field] != value:
                self.expect(False, f"{name}: {field} is {entry[field]:#x}, expected {value:#x} "
                                   f"(entry {entry})")
        return entry

    async def expect_log_empty(self):
        status = await self.apb.read(self.regs.ERRLOG_STATUS)
        self.expect(status & self.regs.ERRLOG_COUNT_MASK == 0,
                    f"error log holds {status & self.regs.ERRLOG_COUNT_MASK} unexpected entries")
        while await self.pop_log() is not None:
            pass

    async def set_epoch(self, length):
        await self.apb.write(self.regs.EPOCH_LEN, length)
        self.epoch_start = self.cycle()
        self.epoch_length = length

    def next_boundary(self, cycle=None):
        """First epoch boundary after cycle, from the last EPOCH_LEN write."""
        cycle = self.cycle() if cycle is None else cycle
        length = getattr(self, "epoch_length", self.regs.EPOCH_LEN_RESET)
        start = getattr(self, "epoch_start", 0)
        return start + ((cycle - start) // length + 1) * length

    async def wait_until(self, cycle):
        if cycle > self.cycle():
            await ClockCycles(self.dut.clk, cycle - self.cycle())

    async def read_snapshot(self, slice_index, monitor):
        """Entries 0 to 17 of a monitor's snapshot in one slice."""
        r = self.regs
        base = r.SLICE_BASE + slice_index * r.SLICE_STRIDE + r.SLICE_UMON_BASE + monitor * r.SLICE_UMON_STRIDE
        return [await self.apb.read(base + 4 * entry) for entry in range(18)]

    async def bind_monitors(self, bindings):
        """Shadow UMON_BIND of every monitor from (enable, partid) pairs."""
        r = self.regs
        for monitor, (enable, partid) in enumerate(bindings):
            await self.apb.write(r.umon_bind(monitor), (r.UMON_BIND_ENABLE if enable else 0) | partid)

    async def commit(self, limit=None):
        """GO, then poll PENDING until it clears. Returns the final COMMIT value."""
        r = self.regs
        expected, accepted = self.model.config.expected_commit_status()
        if accepted:
            self.model.config.go()
        await self.apb.write(r.COMMIT, r.COMMIT_GO)
        limit = limit or 2 * getattr(self, "epoch_length", 1 << 20) + 400
        start = self.cycle()
        status = await self.apb.read(r.COMMIT)
        while status & r.COMMIT_PENDING:
            if self.cycle() - start > limit:
                raise TestFailure(f"COMMIT still pending {limit} cycles after GO")
            await Timer(8 * PERIOD_PS, "ps")
            status = await self.apb.read(r.COMMIT)
        self.expect(status == expected, f"COMMIT reads {status:#x} once settled, expected {expected:#x}")
        if accepted and status & r.COMMIT_APPLIED:
            self.apply_config()
            coverage.sample_commit("applied")
        elif not accepted:
            coverage.sample_commit("rejected")
        return status

    def apply_config(self):
        """The model takes the shadow as active. A PARTID whose ceiling went below its
        occupancy is reclaimed, and the tracker bounds its growth meanwhile."""
        config = self.model.config
        before = [p["CEILING"] for p in config.active]
        config.apply()
        for limiter in self.limiters.values():
            limiter.refresh()
        for partid, cfg in enumerate(config.active):
            if cfg["CEILING"] < before[partid]:
                self.model.tracker.ceiling_lowered(partid)

    async def configure(self, partid, **fields):
        """Write shadow PART_CFG fields by name and keep the model in step."""
        for name, value in fields.items():
            field = name.upper()
            await self.apb.write(self.regs.part_cfg(partid, field), value)
            self.model.config.write(partid, field, value)
            if field == "GUARANTEE" and value:
                self.watch_guarantees()

    # Traffic helpers
    def address(self, slice_index, set_index, tag_index=0, offset=0):
        return self.variant.address(slice_index, set_index, tag_index, offset)

    def random_bytes(self, count):
        return bytes(self.rng.getrandbits(8) for _ in range(count))


async def run(dut, body, budget, **options):
    """Build the environment around dut and run body(bench) as the test."""
    bench = Bench(dut, body, budget, name=options.pop("name", body.__name__), **options)
    ConfigDB().set(None, "*", "BENCH", bench)
    await uvm_root().run_test(BllTest, keep_singletons=False, keep_set={ConfigDB})
    return bench
