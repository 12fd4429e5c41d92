"""AXI master, tagpipe and data-side model, and checks for the bll_ingress unit tests."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from model.refusals import RefusalLists

FIXED, INCR, WRAP = 0, 1, 2
OKAY, SLVERR = 0, 2
ACCEPT, ACCEPT_LATE, NACK_MSHR, NACK_TGT, NACK_WBB, NACK_LINE, NACK_ORDER, RETRY = range(8)
NACK_CODES = (NACK_MSHR, NACK_TGT, NACK_WBB, NACK_LINE, NACK_ORDER)
LINE_BYTES = 64
# A request whose PARTID is at its limit may still be taken into the address
# queue, which holds two, and waits there.
ADDRESS_QUEUE = 2
# Requests picked before a refusal is registered still reach ig_req after it:
# at most two younger ones of the refused slot, and at most three new ones of
# a PARTID held by a read parked on NACK_MSHR.
REFUSAL_WINDOW = 2
HOLD_WINDOW = 3
CLOCK_NS = 10
# A write slot's refusal list holds the eight partial-write locks' RETRYs
# and one NACK at most, a read slot's one number.
WRITE_LIST_DEPTH = 9


# Burst arithmetic, written from the AXI rules in the specification


def error_burst(addr, length, size, burst, bus_bytes):
    """True when a burst must be answered with SLVERR (length is AxLEN + 1)."""
    step = 1 << size
    if step > bus_bytes or burst not in (FIXED, INCR, WRAP):
        return True
    if burst == FIXED:
        return length != 1
    if burst == WRAP:
        return length not in (2, 4, 8, 16) or addr % step != 0 or step * length > LINE_BYTES
    last = (addr - addr % step) + step * length - 1
    return addr // LINE_BYTES != last // LINE_BYTES


def burst_beats(addr, length, size, burst, bus_bytes):
    """For each beat, the list of (byte address, lane) that it carries."""
    step = 1 << size
    aligned = addr - addr % step
    if burst == FIXED:
        starts = [addr] * length
    elif burst == WRAP:
        window = step * length
        base = addr - addr % window
        starts = [base + (aligned - base + k * step) % window for k in range(length)]
    else:
        starts = [addr] + [aligned + k * step for k in range(1, length)]
    beats = []
    for start in starts:
        row_base = start - start % bus_bytes
        first = start % bus_bytes
        last = (start - start % step) % bus_bytes + step
        beats.append([(row_base + lane, lane) for lane in range(first, last)])
    return beats


class Bench:
    """Drives bll_ingress and models everything around it."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed * 1000003 + cocotb.RANDOM_SEED)
        self.data_w = int(dut.DATA_W.value)
        self.partid_w = int(dut.PARTID_W.value)
        self.num_partids = 1 << self.partid_w
        self.bus_bytes = self.data_w // 8
        self.beats = 512 // self.data_w
        self.cycle = 0
        self.errors = []

        # memories: the model's line store and the expected one built from AXI bursts
        self.mem = {}
        self.expected_mem = {}

        # AXI master
        self.ar_queue = deque()
        self.ar_current = None
        self.ar_rate = 1.0
        self.aw_queue = deque()
        self.aw_current = None
        self.aw_rate = 1.0
        self.w_queue = deque()
        self.w_current = None
        self.w_rate = 1.0
        self.r_ready_rate = 1.0
        self.b_ready_rate = 1.0
        self.r_ready = 0
        self.b_ready = 0
        self.reads_pending = {}
        self.writes_pending = {}
        self.r_burst_open = None
        self.reads_done = 0
        self.writes_done = 0
        self.r_busy_log = []
        self.read_out = [0] * 32
        self.write_out = [0] * 32
        self.read_cap = [128] * self.num_partids
        self.write_cap = [32] * self.num_partids
        self.partid_err_expected = 0
        self.partid_err_seen = 0
        self.latencies_first_beat = []

        # tagpipe model
        self.req_ready_rate = 1.0
        self.req_ready = 0
        self.pipe = deque()
        self.late = deque()
        self.refusals = RefusalLists()
        self.parked = {}
        self.seen = set()
        self.parked_mshr = {}
        self.late_writes = {}
        self.late_reads = {}
        self.code_count = {}
        self.locked_lines = {}
        self.issued = {}
        self.accepted = {}
        self.late_retries = 0
        self.policy = default_policy
        self.t4_delay = 5
        self.hit_delay = 4 if self.beats == 2 else 6
        self.miss_delay = (20, 60)
        self.requests = []
        self.applied_writes = []
        self.req_valid_since = None
        self.nack_count = 0
        self.order_count = 0
        self.answered_writes = 0
        self.b_nonlocal = 0

        # data side
        self.dt_queue = deque()
        self.fq_queue = deque()
        self.fq_current = None
        self.wdone_queue = deque()

        # levels
        self.alloc_ok = [1] * self.num_partids
        self.alloc_avail = [7] * self.num_partids
        self.line_event_at = set()
        self.fq_ok = 1
        self.wbb_ok = 1
        self.line_event_rate = 0.0
        self.level_hook = None
        self.checks = []
        self.alloc_log = {}
        self.last_nack = {}
        self.bad_lines = set()
        self.late_error_lines = set()
        self.trace = deque(maxlen=400)
        self.after_refusal = {}
        self.ecc_retried = {}
        self.after_hold = {}

    # setup

    async def start(self, init_delay=4, clock=True):
        dut = self.dut
        self.zero_inputs()
        dut.rst_n.value = 0
        dut.init_done.value = 0
        if clock:
            # inputs settle before the first edge
            await Timer(1, unit="ns")
            Clock(dut.clk, CLOCK_NS, unit="ns").start()
        for _ in range(4):
            await FallingEdge(dut.clk)
            self.check_not_ready()
        dut.rst_n.value = 1
        for _ in range(init_delay):
            await FallingEdge(dut.clk)
            self.check_not_ready()
        dut.init_done.value = 1

    def check_not_ready(self):
        dut = self.dut
        for name in ("s_axi_arready", "s_axi_awready", "s_axi_wready"):
            if int(getattr(dut, name).value) != 0:
                self.fail("%s high during reset or before init_done" % name)

    def zero_inputs(self):
        dut = self.dut
        for name in (
            "s_axi_awvalid",
            "s_axi_wvalid",
            "s_axi_arvalid",
            "s_axi_rready",
            "s_axi_bready",
            "ig_req_ready",
            "tp_rsp_valid",
            "dt_rd_valid",
            "dt_wdone_valid",
            "fq_rd_valid",
            "mshr_line_event",
            "s_axi_awlock",
            "s_axi_arlock",
            "s_axi_wlast",
        ):
            getattr(dut, name).value = 0
        for name in ("s_axi_awcache", "s_axi_awprot", "s_axi_awqos", "s_axi_arcache", "s_axi_arprot", "s_axi_arqos"):
            getattr(dut, name).value = 0
        self.drive_caps()
        dut.mshr_alloc_ok.value = (1 << self.num_partids) - 1
        dut.mshr_alloc_avail.value = (1 << (3 * self.num_partids)) - 1
        dut.mshr_fq_ok.value = 1
        dut.mshr_wbb_ok.value = 1

    def drive_caps(self):
        read_caps = 0
        write_caps = 0
        for part in range(self.num_partids):
            read_caps |= self.read_cap[part] << (8 * part)
            write_caps |= self.write_cap[part] << (6 * part)
        self.dut.cfg_read_cap.value = read_caps
        self.dut.cfg_write_cap.value = write_caps

    def fail(self, message):
        if len(self.errors) < 20:
            self.errors.append("cycle %d: %s" % (self.cycle, message))

    def line_data(self, memory, line):
        if line not in memory:
            seed = random.Random(line * 7919 + 17)
            memory[line] = bytearray(seed.getrandbits(8) for _ in range(LINE_BYTES))
        return memory[line]

    # stimulus

    def read(self, arid, addr, length, size=None, burst=INCR, partid=0, user_partid=None):
        size = (self.bus_bytes.bit_length() - 1) if size is None else size
        user = partid if user_partid is None else user_partid
        served_partid = user if user < self.num_partids else 0
        self.ar_queue.append(
            dict(id=arid, addr=addr, len=length - 1, size=size, burst=burst, user=user, partid=served_partid)
        )

    def write(self, awid, addr, length, size=None, burst=INCR, partid=0, user_partid=None, stash=0, strobe_rate=1.0):
        size = (self.bus_bytes.bit_length() - 1) if size is None else size
        user = partid if user_partid is None else user_partid
        served_partid = user if user < self.num_partids else 0
        error = error_burst(addr, length, size, burst, self.bus_bytes)
        beats = []
        effect = {}
        if error:
            for _ in range(length):
                beats.append((self.rng.getrandbits(self.data_w), self.rng.getrandbits(self.bus_bytes)))
        else:
            for lanes in burst_beats(addr, length, size, burst, self.bus_bytes):
                data = self.rng.getrandbits(self.data_w)
                strobe = 0
                for byte_addr, lane in lanes:
                    if self.rng.random() < strobe_rate:
                        strobe |= 1 << lane
                        effect[byte_addr] = (data >> (8 * lane)) & 0xFF
                beats.append((data, strobe))
        burst_record = dict(
            id=awid,
            addr=addr,
            len=length - 1,
            size=size,
            burst=burst,
            user=user | (stash << 5),
            partid=served_partid,
            error=error,
            effect=effect,
            stash=stash,
        )
        self.aw_queue.append(burst_record)
        for index, (data, strobe) in enumerate(beats):
            self.w_queue.append(dict(data=data, strobe=strobe, last=int(index == length - 1)))
        return burst_record

    # main loop

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until_idle(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if self.idle():
                for _ in range(20):
                    await self.step()
                return True
        stuck = [r for queue in self.reads_pending.values() for r in queue][:4]
        stuck += [w for queue in self.writes_pending.values() for w in queue][:4]
        self.fail(
            "traffic did not finish in %d cycles: %s last events %s"
            % (limit, [(r["id"], hex(r["addr"])) for r in stuck], list(self.trace)[-30:])
        )
        return False

    def idle(self):
        return (
            not self.ar_queue
            and self.ar_current is None
            and not self.aw_queue
            and self.aw_current is None
            and not self.w_queue
            and self.w_current is None
            and not any(self.reads_pending.values())
            and not any(self.writes_pending.values())
        )

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()

        # AWREADY and ARREADY depend on the PARTID just driven
        await Timer(1, unit="ns")
        out = self.sample()
        self.transfer(out)
        self.log_cycle()
        for check in self.checks:
            check(self, out)

    def sample(self):
        dut = self.dut
        out = {}
        for name in (
            "s_axi_arready",
            "s_axi_awready",
            "s_axi_wready",
            "s_axi_rvalid",
            "s_axi_bvalid",
            "ig_req_valid",
            "fq_rd_ready",
            "partid_err",
        ):
            out[name] = int(getattr(dut, name).value)
        if out["s_axi_rvalid"]:
            out["rid"] = int(dut.s_axi_rid.value)
            out["rdata"] = int(dut.s_axi_rdata.value)
            out["rresp"] = int(dut.s_axi_rresp.value)
            out["rlast"] = int(dut.s_axi_rlast.value)
        if out["s_axi_bvalid"]:
            out["bid"] = int(dut.s_axi_bid.value)
            out["bresp"] = int(dut.s_axi_bresp.value)
        if out["ig_req_valid"]:
            write = int(dut.ig_req_write.value)
            out["req"] = dict(
                write=write,
                line=int(dut.ig_req_line.value),
                partid=int(dut.ig_req_partid.value),
                stash=int(dut.ig_req_stash.value),
                slot=int(dut.ig_req_slot.value),
                seq=int(dut.ig_req_seq.value),
                handle=int(dut.ig_req_handle.value),
                mask=int(dut.ig_req_mask.value),
                wdata=int(dut.ig_req_wdata.value) if write else 0,
                rows=0 if write else int(dut.ig_req_rows.value),
            )
        return out

    def drive(self):
        dut = self.dut
        rng = self.rng

        # AR
        if self.ar_current is None and self.ar_queue and rng.random() < self.ar_rate:
            self.ar_current = self.ar_queue.popleft()
        if self.ar_current is not None:
            burst = self.ar_current
            dut.s_axi_arvalid.value = 1
            dut.s_axi_arid.value = burst["id"]
            dut.s_axi_araddr.value = burst["addr"]
            dut.s_axi_arlen.value = burst["len"]
            dut.s_axi_arsize.value = burst["size"]
            dut.s_axi_arburst.value = burst["burst"]
            dut.s_axi_aruser.value = burst["user"]
            dut.s_axi_arlock.value = rng.getrandbits(1)
        else:
            dut.s_axi_arvalid.value = 0

        # AW and W
        if self.aw_current is None and self.aw_queue and rng.random() < self.aw_rate:
            self.aw_current = self.aw_queue.popleft()
        if self.aw_current is not None:
            burst = self.aw_current
            dut.s_axi_awvalid.value = 1
            dut.s_axi_awid.value = burst["id"]
            dut.s_axi_awaddr.value = burst["addr"]
            dut.s_axi_awlen.value = burst["len"]
            dut.s_axi_awsize.value = burst["size"]
            dut.s_axi_awburst.value = burst["burst"]
            dut.s_axi_awuser.value = burst["user"]
            dut.s_axi_awlock.value = rng.getrandbits(1)
        else:
            dut.s_axi_awvalid.value = 0
        if self.w_current is None and self.w_queue and rng.random() < self.w_rate:
            self.w_current = self.w_queue.popleft()
        if self.w_current is not None:
            dut.s_axi_wvalid.value = 1
            dut.s_axi_wdata.value = self.w_current["data"]
            dut.s_axi_wstrb.value = self.w_current["strobe"]
            dut.s_axi_wlast.value = self.w_current["last"]
        else:
            dut.s_axi_wvalid.value = 0

        self.r_ready = int(rng.random() < self.r_ready_rate)
        self.b_ready = int(rng.random() < self.b_ready_rate)
        dut.s_axi_rready.value = self.r_ready
        dut.s_axi_bready.value = self.b_ready

        # levels
        if self.level_hook is not None:
            self.level_hook(self)
        alloc = 0
        for part in range(self.num_partids):
            alloc |= self.alloc_ok[part] << part
        dut.mshr_alloc_ok.value = alloc
        dut.mshr_alloc_avail.value = sum(self.alloc_avail[part] << (3 * part) for part in range(self.num_partids)
                                         if self.alloc_ok[part])
        dut.mshr_fq_ok.value = self.fq_ok
        dut.mshr_wbb_ok.value = self.wbb_ok
        line_event = rng.random() < self.line_event_rate
        dut.mshr_line_event.value = int(line_event or self.cycle in self.line_event_at)
        self.drive_caps()

        # tagpipe
        self.req_ready = int(rng.random() < self.req_ready_rate)
        dut.ig_req_ready.value = self.req_ready
        self.drive_response()

        # data side
        if self.dt_queue and self.dt_queue[0][0] <= self.cycle:
            _, handle, beat, data, err = self.dt_queue.popleft()
            dut.dt_rd_valid.value = 1
            dut.dt_rd_handle.value = handle
            dut.dt_rd_beat.value = beat
            dut.dt_rd_data.value = data
            dut.dt_rd_err.value = err
        else:
            dut.dt_rd_valid.value = 0
        if self.fq_current is None and self.fq_queue and self.fq_queue[0][0] <= self.cycle:
            self.fq_current = self.fq_queue.popleft()
        if self.fq_current is not None:
            _, handle, beat, data, err = self.fq_current
            dut.fq_rd_valid.value = 1
            dut.fq_rd_handle.value = handle
            dut.fq_rd_beat.value = beat
            dut.fq_rd_data.value = data
            dut.fq_rd_err.value = err
        else:
            dut.fq_rd_valid.value = 0
        if self.wdone_queue and self.wdone_queue[0][0] <= self.cycle:
            _, handle, err = self.wdone_queue.popleft()
            self.unlock(self.late_writes[handle]["line"])
            dut.dt_wdone_valid.value = 1
            dut.dt_wdone_handle.value = handle
            dut.dt_wdone_err.value = err
            self.wdone_now = (handle, err)
        else:
            dut.dt_wdone_valid.value = 0
            self.wdone_now = None

    # tagpipe responses

    def drive_response(self):
        dut = self.dut
        self.rsp_now = None
        # A line with a write waiting for its old-word check is locked, so a
        # later request of that line waits at T0 (the pipe stalls).
        head_ready = self.pipe and self.pipe[0][0] <= self.cycle
        if head_ready and self.locked_lines.get(self.pipe[0][1]["line"]):
            head_ready = False
        if head_ready:
            _, req = self.pipe.popleft()
            code = self.decide(req)
            self.rsp_now = (req["write"], req["handle"], code, req)
        elif self.late and self.late[0][0] <= self.cycle:
            _, write, handle, code = self.late.popleft()
            self.rsp_now = (write, handle, code, None)
            if code == RETRY:
                self.late_retries += 1
                req = self.late_writes.pop(handle) if write else self.late_reads.pop(handle)
                if write:
                    self.unlock(req["line"])
                key = (write, req["slot"])
                self.accepted.get(key, set()).discard(req["seq"])
                # A read retried after ECC_INVAL blocks nothing at T4, and
                # reads of its ID may be accepted ahead of it.
                if write:
                    self.refuse(key, req["seq"], retry=True)
                else:
                    self.ecc_retried.setdefault(key, set()).add(req["seq"])
                self.parked.setdefault(key, set()).add(req["seq"])
                self.last_nack[key + (req["seq"],)] = self.cycle
        if self.rsp_now is not None:
            write, handle, code, _ = self.rsp_now
            dut.tp_rsp_valid.value = 1
            dut.tp_rsp_write.value = write
            dut.tp_rsp_handle.value = handle
            dut.tp_rsp_code.value = code
        else:
            dut.tp_rsp_valid.value = 0

    def decide(self, req):
        code = self.decide_code(req)
        self.code_count[code] = self.code_count.get(code, 0) + 1
        if code in NACK_CODES:
            self.last_nack[(req["write"], req["slot"], req["seq"])] = self.cycle
        self.trace.append((self.cycle, "rsp", req["write"], req["slot"], req["seq"], req["handle"], code))
        return code

    def decide_code(self, req):
        key = (req["write"], req["slot"])
        head = self.refusals.head(key)
        if head is not None and head != req["seq"]:
            self.order_count += 1
            self.refuse(key, req["seq"])
            self.parked.setdefault(key, set()).add(req["seq"])
            return NACK_ORDER
        code, how = self.policy(self, req)
        if code in NACK_CODES:
            self.nack_count += 1
            self.refuse(key, req["seq"])
            self.parked.setdefault(key, set()).add(req["seq"])
            if code == NACK_MSHR and not req["write"]:
                self.parked_mshr.setdefault(req["partid"], {})[key + (req["seq"],)] = self.cycle
            return code
        self.refusals.accept(key, req["seq"])

        # requests of one slot are accepted in sequence order
        accepted = self.accepted.setdefault(key, set())
        retried = self.ecc_retried.setdefault(key, set())
        for older in self.issued.get(key, set()):
            if older in retried and not req["write"]:
                continue
            if 0 < ((req["seq"] - older) & 0xFF) < 0x80 and older not in accepted:
                history = [t for t in self.trace if (t[2], t[3]) == key][-12:]
                self.fail("slot %s seq %d accepted before older seq %d %s" % (key, req["seq"], older, history))
        accepted.add(req["seq"])
        accepted.discard((req["seq"] + 0x80) & 0xFF)
        retried.discard(req["seq"])
        if req["write"]:
            if code == ACCEPT:
                self.apply_write(req)
                self.answered_writes += 1
            else:
                self.late_writes[req["handle"]] = req
                self.locked_lines[req["line"]] = self.locked_lines.get(req["line"], 0) + 1
                if how == "retry":
                    self.late.append((self.cycle + self.rng.randint(3, 12), 1, req["handle"], RETRY))
                else:
                    self.apply_write(req)
                    err = 1 if how == "error" else 0
                    self.wdone_queue.append((self.cycle + self.rng.randint(2, 10), req["handle"], err))
            return code
        line = self.line_data(self.mem, req["line"])
        if how == "ecc":
            self.late_reads[req["handle"]] = req
            self.late.append((self.cycle + self.rng.randint(3, 12), 0, req["handle"], RETRY))
            return ACCEPT
        err = 1 if how == "error" else 0
        if how == "miss":
            when = self.cycle + self.rng.randint(*self.miss_delay)
            queue = self.fq_queue
        else:
            when = max(self.cycle + self.hit_delay, self.dt_queue[-1][0] + 1 if self.dt_queue else 0)
            queue = self.dt_queue
        for beat in range(self.beats):
            # the fill queue sends only the rows that the request names
            if how == "miss" and not (req["rows"] >> beat) & 1:
                continue
            data = int.from_bytes(line[beat * self.bus_bytes : (beat + 1) * self.bus_bytes], "little")
            queue.append((when + beat, req["handle"], beat, data, err))
        return ACCEPT

    def unlock(self, line):
        self.locked_lines[line] -= 1
        if not self.locked_lines[line]:
            del self.locked_lines[line]

    def refuse(self, key, seq, retry=False):
        """Put a refusal in its slot's refusal list and check the list's bound."""
        waiting = self.refusals.refuse(key, seq, retry)
        if len(waiting) > (WRITE_LIST_DEPTH if key[0] else 1):
            self.fail("slot %s holds %d refusals: %s" % (key, len(waiting), waiting))

    def apply_write(self, req):
        line = self.line_data(self.mem, req["line"])
        data = req["wdata"].to_bytes(LINE_BYTES, "little")
        for byte in range(LINE_BYTES):
            if (req["mask"] >> byte) & 1:
                line[byte] = data[byte]
        self.applied_writes.append(req)

    # handshakes

    def transfer(self, out):
        dut = self.dut

        # AR handshake
        if self.ar_current is not None and out["s_axi_arready"]:
            burst = self.ar_current
            self.ar_current = None
            length = burst["len"] + 1
            error = error_burst(burst["addr"], length, burst["size"], burst["burst"], self.bus_bytes)
            record = dict(burst, error=error, beats=None, start=self.cycle)
            if not error:
                record["beats"] = burst_beats(burst["addr"], length, burst["size"], burst["burst"], self.bus_bytes)
            self.reads_pending.setdefault(burst["id"], deque()).append(record)
            self.read_out[burst["partid"]] += 1
            if self.read_out[burst["partid"]] > self.read_cap[burst["partid"]] + ADDRESS_QUEUE:
                self.fail("PARTID %d holds %d reads over its cap" % (burst["partid"], self.read_out[burst["partid"]]))
            if burst["user"] & 0x1F >= self.num_partids:
                self.partid_err_expected += 1

        # AW and W handshakes
        if self.aw_current is not None and out["s_axi_awready"]:
            burst = self.aw_current
            self.aw_current = None
            self.writes_pending.setdefault(burst["id"], deque()).append(dict(burst, start=self.cycle))
            self.write_out[burst["partid"]] += 1
            if self.write_out[burst["partid"]] > self.write_cap[burst["partid"]] + ADDRESS_QUEUE:
                self.fail("PARTID %d holds %d writes over its cap" % (burst["partid"], self.write_out[burst["partid"]]))
            if burst["user"] & 0x1F >= self.num_partids:
                self.partid_err_expected += 1
        if self.w_current is not None and out["s_axi_wready"]:
            self.w_current = None

        if out["partid_err"]:
            self.partid_err_seen += 1

        # R
        busy = out["s_axi_rvalid"] and self.r_ready
        self.r_busy_log.append(1 if busy else 0)
        if busy:
            self.check_r_beat(out)

        # B
        if out["s_axi_bvalid"] and self.b_ready:
            self.check_b(out)

        # ig_req
        if out["ig_req_valid"]:
            req = out["req"]
            if self.req_valid_since is None:
                self.req_valid_since = self.cycle
            if self.req_ready:
                self.accept_request(req, self.req_valid_since)
                self.req_valid_since = None
        else:
            self.req_valid_since = None

        # fill queue beat taken
        if self.fq_current is not None and out["fq_rd_ready"]:
            self.fq_current = None

    def accept_request(self, req, valid_since):
        key = (req["write"], req["slot"])
        ident = key + (req["seq"],)
        issued = self.issued.setdefault(key, set())
        issued.add(req["seq"])
        issued.discard((req["seq"] + 0x80) & 0xFF)
        self.trace.append((self.cycle, "req", req["write"], req["slot"], req["seq"], req["handle"], valid_since))
        new = ident not in self.seen
        self.seen.add(ident)
        self.requests.append(dict(req, cycle=self.cycle, new=new))

        # Parked requests of a slot go again in sequence order. Only the few
        # younger requests picked before the refusal was registered may
        # still come after it.
        parked = self.parked.get(key, set())
        for older in parked:
            nack = self.last_nack.get(key + (older,), -1)
            if older != req["seq"] and ((req["seq"] - older) & 0xFF) < 0x80 and valid_since > nack:
                window = key + (older, nack)
                self.after_refusal[window] = self.after_refusal.get(window, 0) + 1
                if self.after_refusal[window] > REFUSAL_WINDOW:
                    history = [t for t in self.trace if (t[2], t[3]) == key][-12:]
                    self.fail(
                        "slot %s issued seq %d, the %d. younger request after older seq %d was refused %s"
                        % (key, req["seq"], self.after_refusal[window], older, history)
                    )
        parked.discard(req["seq"])

        # A PARTID without MSHR credit and with a parked MSHR miss issues
        # nothing new, once the hold window after the refusal has passed.
        for ident_parked, nack_cycle in list(self.parked_mshr.get(req["partid"], {}).items()):
            if ident_parked == ident:
                del self.parked_mshr[req["partid"]][ident_parked]
        if new:
            for ident_parked, nack_cycle in self.parked_mshr.get(req["partid"], {}).items():
                if nack_cycle >= valid_since:
                    continue
                if any(self.alloc_history(req["partid"], cycle) for cycle in range(nack_cycle, valid_since)):
                    continue
                window = ident_parked + (nack_cycle,)
                self.after_hold[window] = self.after_hold.get(window, 0) + 1
                if self.after_hold[window] > HOLD_WINDOW:
                    self.fail(
                        "new request %d of PARTID %d after its read %s was refused NACK_MSHR in cycle %d"
                        % (self.after_hold[window], req["partid"], ident_parked, nack_cycle)
                    )

        if req["write"] == 0 and req["mask"] != 0:
            self.fail("read request with a non-zero mask")
        self.pipe.append((self.cycle + self.t4_delay, req))

    def alloc_history(self, partid, cycle):
        return self.alloc_log.get(cycle, (1 << self.num_partids) - 1) >> partid & 1

    def check_r_beat(self, out):
        arid = out["rid"]
        queue = self.reads_pending.get(arid)
        if not queue:
            self.fail("R beat for ID %d with no read outstanding" % arid)
            return
        record = queue[0]
        if self.r_burst_open is not None and self.r_burst_open is not record:
            self.fail("R beats of two bursts interleaved (ID %d)" % arid)
        self.r_burst_open = record
        index = record.setdefault("sent", 0)
        if index == 0:
            self.latencies_first_beat.append(self.cycle - record["start"])
        length = record["len"] + 1
        last = index == length - 1
        if out["rlast"] != int(last):
            self.fail("RLAST %d on beat %d of %d (ID %d)" % (out["rlast"], index, length, arid))
        if record["error"]:
            if out["rresp"] != SLVERR:
                self.fail("error burst beat without SLVERR (ID %d)" % arid)
        else:
            expect_error = record.get("expect_slverr", False)
            line_addr = record["addr"] // LINE_BYTES
            if self.rresp_expected(line_addr) != out["rresp"]:
                self.fail("RRESP %d for ID %d line %x" % (out["rresp"], arid, line_addr))
            elif out["rresp"] == OKAY and not expect_error:
                expected = self.line_data(self.expected_mem, line_addr)
                for byte_addr, lane in record["beats"][index]:
                    got = (out["rdata"] >> (8 * lane)) & 0xFF
                    want = expected[byte_addr % LINE_BYTES]
                    if got != want:
                        self.fail(
                            "ID %d beat %d lane %d: %02x, expected %02x (addr %x)"
                            % (arid, index, lane, got, want, record["addr"])
                        )
                        break
        record["sent"] = index + 1
        if last:
            queue.popleft()
            self.r_burst_open = None
            self.reads_done += 1
            self.read_out[record["partid"]] -= 1

    def rresp_expected(self, line_addr):
        return SLVERR if line_addr in self.bad_lines else OKAY

    def check_b(self, out):
        awid = out["bid"]
        queue = self.writes_pending.get(awid)
        if not queue:
            self.fail("B for ID %d with no write outstanding" % awid)
            return
        record = queue.popleft()
        expected = SLVERR if record["error"] or record.get("expect_slverr") else OKAY
        if out["bresp"] != expected:
            self.fail("BRESP %d for ID %d, expected %d" % (out["bresp"], awid, expected))
        if not record["error"]:
            for byte_addr, value in record["effect"].items():
                line = self.line_data(self.expected_mem, byte_addr // LINE_BYTES)
                line[byte_addr % LINE_BYTES] = value
        if not (record["error"] or not record["effect"]):
            self.b_nonlocal += 1
            if self.b_nonlocal > self.answered_writes:
                self.fail("B sent before the tagpipe or the data unit answered the write")
        self.writes_done += 1
        self.write_out[record["partid"]] -= 1

    def log_cycle(self):
        alloc = 0
        for part in range(self.num_partids):
            alloc |= self.alloc_ok[part] << part
        self.alloc_log[self.cycle] = alloc
        if self.wdone_now is not None:
            self.answered_writes += 1

    def report(self):
        assert not self.errors, "\n".join(self.errors)


def default_policy(bench, req):
    return ACCEPT, "hit"
