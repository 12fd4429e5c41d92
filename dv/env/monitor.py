"""One sampler for every handshake of the block, upstream and toward memory.

It wakes once a clock, reads the valid and ready vectors of all slices and
decodes only the channels that fired. Upstream it rebuilds reads and writes for
the scoreboard. Toward memory it checks the rules the slice must keep there.
"""

import logging
from collections import deque

from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from ..model import axi
from ..model.variant import LINE_BYTES


class Vectors:
    """Integer values of a side's vectors, read at most once per clock."""

    def __init__(self, ports, variant):
        self.ports = ports
        self.variant = variant
        self.cache = {}

    def clear(self):
        self.cache = {}

    def get(self, name):
        if name not in self.cache:
            self.cache[name] = int(self.ports.handles[name].value)
        return self.cache[name]

    def field(self, name, index):
        width = self.ports.widths[name]
        return (self.get(name) >> (index * width)) & ((1 << width) - 1)

    def fired(self, channel):
        valid = self.get(f"{channel}valid")
        return valid & self.get(f"{channel}ready") if valid else 0


class PortState:
    def __init__(self):
        self.reads = {}
        self.aw_waiting = deque()
        self.w_done = deque()
        self.w_current = None
        self.writes = {}
        self.aw_seq = 0
        self.r_open = None


class BusMonitor:
    # The walk ends at most 8 cycles after its last set; READY follows a cycle later.
    INIT_SLACK = 10

    def __init__(self, dut, variant, upstream, memory, period_ps):
        self.dut = dut
        self.variant = variant
        self.up = Vectors(upstream, variant)
        self.mem = Vectors(memory, variant)
        self.period_ps = period_ps
        self.errors = []
        self.ports = [PortState() for _ in range(variant.num_slices)]
        self.mem_reads = [dict() for _ in range(variant.num_slices)]
        self.mem_writes = [dict() for _ in range(variant.num_slices)]
        self.mem_aw_waiting = [deque() for _ in range(variant.num_slices)]
        self.mem_w_current = [None] * variant.num_slices
        self.mem_w_bursts = [deque() for _ in range(variant.num_slices)]
        self.mem_line_writes = [dict() for _ in range(variant.num_slices)]
        self.listeners = []
        self.aw_log = []
        self.in_reset = True
        self.reset_cycles = 0
        self.reset_release_cycle = None
        self.ready_seen_cycle = None
        self.used_memory_ports = set()
        self.r_busy_cycles = [0] * variant.num_slices
        self.counting = False
        self.mem_reads_total = [0] * variant.num_slices
        self.mem_writes_total = [0] * variant.num_slices
        self.max_errors = 50
        self.log = logging.getLogger("cocotb.monitor")

    def cycle(self):
        return int(get_sim_time("ps")) // self.period_ps

    def error(self, text):
        if len(self.errors) < self.max_errors:
            self.errors.append(f"cycle {self.cycle()}: {text}")
            self.log.error("cycle %d: %s", self.cycle(), text)

    def add_listener(self, listener):
        self.listeners.append(listener)

    def _notify(self, event, *args):
        for listener in self.listeners:
            handler = getattr(listener, event, None)
            if handler is not None:
                handler(*args)

    def outstanding_reads(self):
        return sum(len(q) for p in self.ports for q in p.reads.values())

    def outstanding_writes(self):
        return sum(len(q) for p in self.ports for q in p.writes.values()) + \
            sum(len(p.aw_waiting) + len(p.w_done) for p in self.ports)

    def oldest_live_ar(self):
        oldest = self.cycle()
        for port in self.ports:
            for queue in port.reads.values():
                if queue:
                    oldest = min(oldest, queue[0].ar_cycle)
        return oldest

    def memory_idle(self):
        return not any(self.mem_reads[i] or self.mem_writes[i] or self.mem_aw_waiting[i]
                       for i in range(self.variant.num_slices))

    def quiet(self):
        return self.outstanding_reads() == 0 and self.outstanding_writes() == 0 and self.memory_idle()

    # Main loop
    async def run(self):
        clk = self.dut.clk
        n = self.variant.num_slices
        while True:
            await RisingEdge(clk)
            self.up.clear()
            self.mem.clear()
            reset_low = not int(self.dut.rst_n.value)
            if reset_low:
                if not self.in_reset:
                    self._drop_all()
                    self._notify("on_reset_start", self.cycle())
                if not self.in_reset:
                    self.reset_cycles = 0
                self.in_reset = True
                self._check_reset_quiet()
                continue
            if self.in_reset:
                self.in_reset = False
                self.reset_release_cycle = self.cycle()
                self.ready_seen_cycle = None
                self._notify("on_reset_end", self.cycle())
            if self.ready_seen_cycle is None:
                self._check_init_walk()

            if self.counting:
                rbusy = self.up.fired("r")
                for i in range(n):
                    if (rbusy >> i) & 1:
                        self.r_busy_cycles[i] += 1

            # upstream
            fired = {c: self.up.fired(c) for c in ("aw", "w", "b", "ar", "r")}
            if any(fired.values()):
                for i in range(n):
                    bit = 1 << i
                    if fired["ar"] & bit:
                        self._up_ar(i)
                    if fired["aw"] & bit:
                        self._up_aw(i)
                    if fired["w"] & bit:
                        self._up_w(i)
                    if fired["r"] & bit:
                        self._up_r(i)
                    if fired["b"] & bit:
                        self._up_b(i)

            # toward memory
            fired = {c: self.mem.fired(c) for c in ("aw", "w", "b", "ar", "r")}
            if any(fired.values()):
                for i in range(n):
                    bit = 1 << i
                    if fired["ar"] & bit:
                        self._mem_ar(i)
                    if fired["aw"] & bit:
                        self._mem_aw(i)
                    if fired["w"] & bit:
                        self._mem_w(i)
                    if fired["r"] & bit:
                        self._mem_r(i)
                    if fired["b"] & bit:
                        self._mem_b(i)

    # Reset
    def _drop_all(self):
        n = self.variant.num_slices
        self.ports = [PortState() for _ in range(n)]
        self.mem_reads = [dict() for _ in range(n)]
        self.mem_writes = [dict() for _ in range(n)]
        self.mem_aw_waiting = [deque() for _ in range(n)]
        self.mem_w_current = [None] * n
        self.mem_w_bursts = [deque() for _ in range(n)]
        self.mem_line_writes = [dict() for _ in range(n)]

    def _check_reset_quiet(self):
        # Outputs are only defined once a clock edge has seen rst_n low.
        self.reset_cycles += 1
        if self.reset_cycles < 2:
            return
        for channel in ("awready", "wready", "arready", "bvalid", "rvalid"):
            if self.up.get(channel):
                self.error(f"s_axi_{channel} high during reset")
        for channel in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            if self.mem.get(channel):
                self.error(f"m_axi_{channel} high during reset")
        for name in ("s_apb_pready", "s_apb_pslverr", "irq"):
            if int(getattr(self.dut, name).value):
                self.error(f"{name} high during reset")

    def _check_init_walk(self):
        ready = self.up.get("awready") | self.up.get("wready") | self.up.get("arready")
        if ready and self.ready_seen_cycle is None:
            self.ready_seen_cycle = self.cycle()
            walk = self.ready_seen_cycle - self.reset_release_cycle
            if walk < self.variant.init_cycles:
                self.error(f"upstream ready after {walk} cycles of init walk, "
                           f"expected at least {self.variant.init_cycles}")
            if walk > self.variant.init_cycles + self.INIT_SLACK:
                self.error(f"upstream ready only {walk} cycles after reset, the walk must end "
                           f"within {self.variant.init_cycles + 8}")

    # Upstream reads
    def _up_ar(self, i):
        u = self.up
        txn = axi.ReadTxn(port=i, arid=u.field("arid", i), addr=u.field("araddr", i),
                          length=u.field("arlen", i) + 1, size=u.field("arsize", i),
                          burst=u.field("arburst", i), lock=u.field("arlock", i),
                          user=u.field("aruser", i), ar_cycle=self.cycle())
        self.ports[i].reads.setdefault(txn.arid, deque()).append(txn)
        txn.outstanding = sum(len(q) for q in self.ports[i].reads.values()) - 1
        self._notify("on_read_request", txn)

    def _up_r(self, i):
        u = self.up
        rid = u.field("rid", i)
        queue = self.ports[i].reads.get(rid)
        if not queue:
            self.error(f"slice {i}: R beat with RID {rid:#x} and no read outstanding")
            return
        txn = queue[0]
        port = self.ports[i]
        if port.r_open is not None and port.r_open is not txn:
            self.error(f"slice {i}: R beat of ID {rid:#x} interleaved into the burst of ID "
                       f"{port.r_open.arid:#x}")
        port.r_open = txn
        last = u.field("rlast", i)
        resp = u.field("rresp", i)
        if txn.beats and txn.beats[0][2] != resp:
            self.error(f"slice {i}: read {txn.addr:#x} RRESP changes within the burst")
        txn.beats.append((self.cycle(), u.field("rdata", i), u.field("rresp", i), last))
        if len(txn.beats) > txn.length:
            self.error(f"slice {i}: read {txn.addr:#x} ID {rid:#x} got more than {txn.length} beats")
        if last:
            if len(txn.beats) != txn.length:
                self.error(f"slice {i}: RLAST after {len(txn.beats)} beats, ARLEN+1 is {txn.length}")
            queue.popleft()
            port.r_open = None
            txn.done_cycle = self.cycle()
            self._notify("on_read_done", txn)

    # Upstream writes
    def _up_aw(self, i):
        u = self.up
        port = self.ports[i]
        txn = axi.WriteTxn(port=i, awid=u.field("awid", i), addr=u.field("awaddr", i),
                           length=u.field("awlen", i) + 1, size=u.field("awsize", i),
                           burst=u.field("awburst", i), lock=u.field("awlock", i),
                           user=u.field("awuser", i), aw_cycle=self.cycle(), seq=port.aw_seq)
        port.aw_seq += 1
        txn.start_cycle = txn.aw_cycle
        self.aw_log.append(txn)
        port.aw_waiting.append(txn)
        port.writes.setdefault(txn.awid, deque()).append(txn)
        self._pair(i)

    def _up_w(self, i):
        u = self.up
        port = self.ports[i]
        if port.w_current is None:
            port.w_current = []
        last = u.field("wlast", i)
        port.w_current.append((self.cycle(), u.field("wdata", i), u.field("wstrb", i), last))
        if last:
            port.w_done.append(port.w_current)
            port.w_current = None
            self._pair(i)

    def _pair(self, i):
        port = self.ports[i]
        while port.aw_waiting and port.w_done:
            txn = port.aw_waiting.popleft()
            beats = port.w_done.popleft()
            txn.beats = beats
            txn.start_cycle = min(txn.aw_cycle, beats[0][0])
            txn.last_w_cycle = beats[-1][0]
            if len(beats) != txn.length:
                self.error(f"slice {i}: write {txn.addr:#x} has {len(beats)} W beats, AWLEN+1 is {txn.length}")
            txn.assemble(self.variant.beat_bytes)
            self._notify("on_write_request", txn)

    def _up_b(self, i):
        u = self.up
        bid = u.field("bid", i)
        queue = self.ports[i].writes.get(bid)
        if not queue:
            self.error(f"slice {i}: B with BID {bid:#x} and no write outstanding")
            return
        txn = queue[0]
        if txn.last_w_cycle is None:
            self.error(f"slice {i}: B for write {txn.addr:#x} before its last W beat")
            return
        queue.popleft()
        txn.b_cycle = self.cycle()
        txn.bresp = u.field("bresp", i)
        self._notify("on_write_done", txn)

    # Memory side
    def _mem_fields(self, channel, i):
        m = self.mem
        request = dict(id=m.field(f"{channel}id", i), addr=m.field(f"{channel}addr", i),
                       length=m.field(f"{channel}len", i) + 1, size=m.field(f"{channel}size", i),
                       burst=m.field(f"{channel}burst", i), user=m.field(f"{channel}user", i),
                       cycle=self.cycle())
        attributes = (m.field(f"{channel}lock", i), m.field(f"{channel}cache", i),
                      m.field(f"{channel}prot", i), m.field(f"{channel}qos", i), request["user"] >> 5)
        if attributes != (0, 0b0011, 0, 0, 0):
            self.error(f"slice {i}: memory {channel.upper()} lock/cache/prot/qos/user[7:5] "
                       f"{attributes}, expected (0, 3, 0, 0, 0)")
        return request

    def _check_line_burst(self, kind, i, request):
        v = self.variant
        if request["addr"] % LINE_BYTES or request["length"] != v.beats or \
                request["size"] != v.size_full or request["burst"] != axi.INCR:
            self.error(f"slice {i}: memory {kind} {request['addr']:#x} len {request['length']} "
                       f"size {request['size']} burst {request['burst']} is not one full-line INCR burst")
        if v.slice_of(request["addr"]) != i:
            self.error(f"slice {i}: memory {kind} for line {request['addr']:#x} of slice "
                       f"{v.slice_of(request['addr'])}")

    def _mem_ar(self, i):
        request = self._mem_fields("ar", i)
        self._check_line_burst("read", i, request)
        if request["id"] in self.mem_reads[i]:
            self.error(f"slice {i}: memory ARID {request['id']} reused while its read is outstanding")
        line = request["addr"] // LINE_BYTES
        if self.mem_line_writes[i].get(line):
            self.error(f"slice {i}: memory read of line {request['addr']:#x} while a write of it "
                       f"is outstanding")
        for other in self.mem_reads[i].values():
            if other["addr"] // LINE_BYTES == line:
                self.error(f"slice {i}: second memory read of line {request['addr']:#x} while "
                           f"the first is outstanding")
        request["beats"] = 0
        self.mem_reads[i][request["id"]] = request
        self.mem_reads_total[i] += 1
        self._notify("on_memory_read", i, request)

    def _mem_r(self, i):
        m = self.mem
        rid = m.field("rid", i)
        request = self.mem_reads[i].get(rid)
        if request is None:
            return
        if not request["beats"]:
            request["first_r_cycle"] = self.cycle()
        request["beats"] += 1
        if m.field("rlast", i):
            request["last_r_cycle"] = self.cycle()
            del self.mem_reads[i][rid]
            self._notify("on_memory_read_done", i, request)

    def _mem_aw(self, i):
        request = self._mem_fields("aw", i)
        self._check_line_burst("write", i, request)
        if request["id"] in self.mem_writes[i]:
            self.error(f"slice {i}: memory AWID {request['id']} reused before its B")
        line = request["addr"] // LINE_BYTES
        if self.mem_line_writes[i].get(line):
            self.error(f"slice {i}: second memory write of line {request['addr']:#x} before the "
                       f"first one's B")
        for read in self.mem_reads[i].values():
            if read["addr"] // LINE_BYTES == line:
                self.error(f"slice {i}: memory write of line {request['addr']:#x} while a read of "
                           f"it is outstanding")
        request["beats"] = []
        self.mem_writes[i][request["id"]] = request
        self.mem_line_writes[i][line] = self.mem_line_writes[i].get(line, 0) + 1
        self.mem_aw_waiting[i].append(request)
        self.mem_writes_total[i] += 1
        self._mem_pair(i)

    def _mem_w(self, i):
        m = self.mem
        if not self.mem_aw_waiting[i] and not (m.get("awvalid") >> i) & 1:
            self.error(f"slice {i}: memory W beat before the AWVALID of its write")
        beat = (m.field("wdata", i), m.field("wstrb", i), m.field("wuser", i), m.field("wlast", i))
        if self.mem_w_current[i] is None:
            self.mem_w_current[i] = []
        self.mem_w_current[i].append(beat)
        if beat[3]:
            self.mem_w_bursts[i].append((self.mem_w_current[i], self.cycle()))
            self.mem_w_current[i] = None
            self._mem_pair(i)

    def _mem_pair(self, i):
        while self.mem_aw_waiting[i] and self.mem_w_bursts[i]:
            request = self.mem_aw_waiting[i].popleft()
            request["beats"], request["last_w_cycle"] = self.mem_w_bursts[i].popleft()
            if len(request["beats"]) != request["length"]:
                self.error(f"slice {i}: memory write {request['addr']:#x} has "
                           f"{len(request['beats'])} beats")
            self._notify("on_memory_write", i, request)

    def _mem_b(self, i):
        bid = self.mem.field("bid", i)
        request = self.mem_writes[i].pop(bid, None)
        if request is None:
            return
        request["b_cycle"] = self.cycle()
        line = request["addr"] // LINE_BYTES
        self.mem_line_writes[i][line] -= 1
        if not self.mem_line_writes[i][line]:
            del self.mem_line_writes[i][line]
