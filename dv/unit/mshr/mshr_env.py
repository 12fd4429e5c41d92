"""Harness and reference model for the bll_mshr unit tests."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

LINE_BYTES = 64
FULL_MASK = (1 << LINE_BYTES) - 1
NUM_MSHR = 64
NUM_TARGETS = 8

ALLOC_READ = 0
ALLOC_LINE = 1
ADD_READ = 2
MERGE_WRITE = 3
WRITE_THRU = 4
FILL_DONE = 5
EVICT = 6
ALLOC_WAIT = 7

RSP_ACCEPT = 0
RSP_NACK_MSHR = 2
RSP_NACK_LINE = 5

ERR_MEM_READ = 7
ERR_MEM_WRITE = 8
ERR_MEM_POISON = 9


class CheckError(AssertionError):
    pass


def expand(mask):
    bits = 0
    for index in range(LINE_BYTES):
        if (mask >> index) & 1:
            bits |= 0xFF << (8 * index)
    return bits


def merge(old, new, mask):
    bits = expand(mask)
    return (old & ~bits) | (new & bits)


def initial_line(line):
    return random.Random(line * 7919 + 17).getrandbits(512)


class ReservationModel:
    """MSHR reservation and cap arithmetic as the interface states it."""

    def __init__(self, num_partids):
        self.num_partids = num_partids
        self.cap = [64] * num_partids
        self.reserve = [0] * num_partids
        self.used = [0] * num_partids

    def pool(self):
        free = NUM_MSHR - sum(self.used)
        unused = sum(max(0, r - u) for r, u in zip(self.reserve, self.used))
        return free - unused

    def may_allocate(self, partid):
        if sum(self.used) >= NUM_MSHR:
            return False
        used = self.used[partid]
        if used >= self.cap[partid]:
            return False
        return used < self.reserve[partid] or self.pool() > 0

    def flags(self):
        return sum(1 << p for p in range(self.num_partids) if self.may_allocate(p))


class Entry:
    """An MSHR or fill-queue entry as the model sees it, by line."""

    def __init__(self, line, partid, kind):
        self.line = line
        self.partid = partid
        self.kind = kind  # read, copy, line
        self.handles = []
        self.merged = FULL_MASK if kind == "line" else 0
        self.last_merge_cycle = -100
        self.err = False
        self.poison = False
        self.issued = False
        self.lb = None
        self.requested = False
        self.closed = False
        self.expected = None
        self.slverr = False


class Record:
    def __init__(self, line, partid, mask, data, kind):
        self.line = line
        self.partid = partid
        self.mask = mask
        self.data = data
        self.kind = kind
        self.sent = False
        self.wbb = None
        self.b_err = False
        self.poison = 0


class MshrEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.data_w = int(dut.DATA_W.value)
        self.partid_w = int(dut.PARTID_W.value)
        self.num_partids = 1 << self.partid_w
        self.beats = 512 // self.data_w
        self.words_beat = self.data_w // 64
        self.rng = random.Random(seed)
        self.cycle = 0
        self.log = dut._log

        # Golden image and memory
        self.golden = {}
        self.mem = {}

        # Tagpipe stand-in
        self.pending = deque()
        self.retry = []
        self.fills = deque()
        self.t2 = None
        self.t3 = None
        self.t4 = None
        self.sets = 8
        self.ways = 4
        self.cache = {}  # line -> {"dirty", "owner"}
        self.entries = {}  # line -> open Entry
        self.waiting = {}  # line -> Entry of a read miss waiting for an MSHR
        self.allow_wait = True
        self.wait_log = []
        self.promote_log = []
        self.adopt_log = []
        self.hold_log = []
        self.decide_log = []
        self.refuse_log = []
        self.closed_entries = {}  # lb -> closed Entry
        self.by_lb = {}
        self.p_install = 0.7
        self.p_fq_ready = 0.8
        self.fq_waiting = None
        self.fq_first_seen = None
        self.force_bypass = set()
        self.unlimited_ways = False

        # Records as the model sees them, oldest first per line
        self.records = {}

        # Data unit stand-in
        self.data_jobs = deque()
        self.data_job = None
        self.lb_rd_pending = None
        self.lb_line = {}

        # Egress and memory stand-ins
        self.mr_enable = True
        self.mw_enable = True
        self.read_latency = 60
        self.b_latency = (3, 30)
        self.mw_id_free = True
        self.r_queue = []
        self.r_active = None
        self.w_queue = deque()
        self.w_active = None
        self.wbb_rd_pending = None
        self.release_at = []
        self.b_queue = []
        self.inject = {}
        self.b_err_lines = set()
        self.mem_poison = {}
        self.writes_outstanding = {}
        self.ar_log = []
        self.aw_log = []
        self.release_log = []
        self.b_log = []

        # Ingress stand-in
        self.handles_free = list(range(128))
        self.handle_entry = {}
        self.beats_seen = {}
        self.handle_rows = {}
        self.serving = None
        self.row_log = []
        self.rows_got = {}
        self.served_log = []
        self.p_rd_ready = 0.8
        self.served = 0

        # Configuration
        self.res_model = ReservationModel(self.num_partids)
        self.cfg_reserve = [0] * self.num_partids
        self.cfg_cap = [64] * self.num_partids
        self.cfg_apply_now = False

        # Results
        self.expected_errors = []
        self.errors_seen = []
        self.line_events = 0
        self.mop_count = {}
        self.alloc_cycles = []
        self.last_cam = None
        self.cam_log = []
        self.nacks = 0
        self.flags = {}
        self.mop_log = []
        self.last_installed = {}
        self.retire_log = []
        self.nack_reasons = {}
        self.copies = 0
        self.urgent_takes = 0
        self.moves_waited = 0
        self.on_alloc = None
        self.data_stall = 0.2
        self.mw_enable_at = None
        self.p_mw_take = 1.0
        self.mw_granted = None
        self.mw_grant = None

        # Staged reads as the egress keeps them. stage_tokens is the set of
        # PARTIDs with two read tokens, ar_busy the cycles the AR register
        # stays busy after a staged read falls due, r_interleave the chance
        # that the port switches to another line between two beats.
        self.port_beat = None
        self.stage = None
        self.stage_tokens = (1 << self.num_partids) - 1
        self.ar_busy = 0
        self.r_interleave = 0.0
        self.r_open = []
        self.stage_log = []
        self.stage_skips = []
        self.stage_seconds = 0
        self.fire_log = []
        self.read_log = []
        self.port_log = []
        self.last_beat_delay = 0

        # Walk-end snapshot: handles in scope at mt_snap that are not served yet
        self.snap_request = None
        self.snap_driven = False
        self.snap_scope = None
        self.snap_handles = set()
        self.snap_cycle = None

    # ------------------------------------------------------------------
    # Helpers

    def line_of(self, line):
        if line not in self.golden:
            self.golden[line] = initial_line(line)
            self.mem[line] = initial_line(line)
        return line

    def set_of(self, line):
        return line % self.sets

    def fail(self, message):
        raise CheckError("cycle %d: %s" % (self.cycle, message))

    def beat_of(self, value, beat):
        return (value >> (beat * self.data_w)) & ((1 << self.data_w) - 1)

    def live_records(self, line):
        return self.records.get(line, [])

    def write_cfg(self):
        reserve = 0
        cap = 0
        for p in range(self.num_partids):
            reserve |= self.cfg_reserve[p] << (7 * p)
            cap |= self.cfg_cap[p] << (7 * p)
        self.dut.cfg_mshr_reserve.value = reserve
        self.dut.cfg_mshr_cap.value = cap

    # ------------------------------------------------------------------
    # Requests from tests

    def new_handle(self):
        if not self.handles_free:
            return None
        return self.handles_free.pop(self.rng.randrange(len(self.handles_free)))

    def read(self, line, partid, not_before=0, rows=None):
        """A read of line. rows is the mask of R beats its burst reads, random when not given."""
        self.line_of(line)
        if rows is None:
            rows = self.rng.randrange(1, 1 << self.beats)
        op = {"kind": "read", "line": line, "partid": partid, "handle": None, "not_before": not_before,
              "rows": rows}
        self.pending.append(op)
        return op

    def write(self, line, partid, mask, data, not_before=0):
        self.line_of(line)
        op = {"kind": "write", "line": line, "partid": partid, "mask": mask, "data": data, "not_before": not_before}
        self.pending.append(op)
        return op

    def evict(self, line, not_before=0):
        op = {"kind": "evict", "line": line, "not_before": not_before}
        self.pending.append(op)
        return op

    def snapshot(self, partid=None):
        """Pulse mt_snap in the next cycle, for partid or with every busy entry in scope."""
        self.snap_request = "all" if partid is None else partid

    def preload(self, line, owner, dirty, value=None, poison=0):
        """Put a line into the stand-in cache, optionally dirty with a new value.

        poison marks 64-bit words that the data unit will read out as bad.
        """
        self.line_of(line)
        if value is not None:
            self.golden[line] = value
        self.cache[line] = {"dirty": dirty, "owner": owner, "poison": poison}

    # ------------------------------------------------------------------
    # Start and main loop

    async def start(self):
        Clock(self.dut.clk, 10, unit="ns").start(start_high=False)
        await self.reset()

    async def reset(self):
        dut = self.dut
        zero_inputs = [
            "cam_valid", "mop_valid", "fq_req_ready", "fq_rd_ready", "lb_rd_valid", "mshr_refuse_valid",
            "dt_fill_done_valid", "wbb_wr_valid", "mr_take", "mw_take", "wbb_rd_valid",
            "wbb_release_valid", "mem_r_valid", "mem_b_valid", "cfg_apply", "port_r_stage", "mr_stage_ok",
            "mt_snap", "mt_snap_all",
        ]
        for name in zero_inputs:
            getattr(dut, name).value = 0
        dut.mw_id_free.value = 1
        for name in [
            "cam_line", "mop_op", "mop_line", "mop_partid", "mop_lb", "mop_handle", "mop_rows", "mop_mask",
            "mop_wdata", "mop_copy", "mop_copy_wbb", "mop_installed", "mop_way", "mop_wbb",
            "mop_victim_dirty", "mop_victim_line", "mop_victim_partid", "lb_rd_lb", "lb_rd_beat",
            "dt_fill_done_lb", "wbb_wr_idx", "wbb_wr_beat", "wbb_wr_data", "wbb_wr_poison",
            "wbb_wr_last", "mr_take_partid", "mw_take_partid", "wbb_rd_idx", "wbb_rd_beat",
            "wbb_release_idx", "mem_r_mshr", "mem_r_beat", "mem_r_data", "mem_r_poison",
            "mem_r_err", "mem_r_last", "mem_b_wrec", "mem_b_err", "mshr_refuse_record", "port_r_mshr",
            "mt_snap_partid",
        ]:
            getattr(dut, name).value = 0
        self.write_cfg()
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        if not condition():
            self.fail("timed out waiting for %s (%s)" % (what, self.summary()))

    def summary(self):
        entries = ["0x%x:%s%s" % (e.line, e.kind, "+issued" if e.issued else "") for e in self.entries.values()]
        return "pending %d, retry %d, fills %d, open %s, waiting %d, closed %d, handles %d, reads queued %d, " \
            "records %d" % (
            len(self.pending), len(self.retry), len(self.fills), entries[:6], len(self.waiting), len(self.closed_entries),
            len(self.handle_entry), len(self.r_queue), sum(len(r) for r in self.records.values()))

    def idle(self):
        return (
            not self.pending
            and not self.retry
            and not self.fills
            and self.t2 is None
            and self.t3 is None
            and self.t4 is None
            and not self.entries
            and not self.waiting
            and not self.closed_entries
            and not self.handle_entry
            and self.data_job is None
            and not self.data_jobs
        )

    def records_idle(self):
        return (all(not recs for recs in self.records.values()) and self.w_active is None and not self.w_queue
                and self.mw_grant is None)

    async def drain(self, limit=20000):
        await self.run_until(self.idle, limit, "traffic to drain")
        for line, state in list(self.cache.items()):
            if state["dirty"]:
                self.evict(line)
        await self.run_until(self.idle, limit, "flush evictions")
        await self.run_until(self.records_idle, limit, "memory writes to finish")
        await self.run(10)

    def check_final(self):
        dut = self.dut
        for line in self.golden:
            if line in self.cache and self.cache[line]["dirty"]:
                continue
            if self.mem[line] != self.golden[line]:
                self.fail("memory holds the wrong data for line 0x%x" % line)
        if int(dut.mr_pending.value) != 0:
            self.fail("memory read still pending when idle")
        if int(dut.mw_pending.value) != 0:
            self.fail("memory write still pending when idle")
        if not int(dut.mshr_fq_ok.value) or not int(dut.mshr_wbb_ok.value):
            self.fail("fill queue or writeback buffer not free when idle")
        expected = self.res_model.flags()
        if int(dut.mshr_alloc_ok.value) != expected:
            self.fail("alloc_ok 0x%x when idle, model 0x%x" % (int(dut.mshr_alloc_ok.value), expected))
        if sorted(self.errors_seen) != sorted(self.expected_errors):
            self.fail("error log %s, model %s" % (sorted(self.errors_seen), sorted(self.expected_errors)))

    # ------------------------------------------------------------------
    # One cycle, evaluated at the falling edge

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        self.drive = {}

        self.sample_outputs()
        if self.mw_granted is not None:
            self.write_record(self.mw_granted)
            self.mw_granted = None
        self.snapshot_cycle()
        self.tagpipe_cycle()
        self.ingress_cycle()
        self.data_unit_cycle()
        self.memory_cycle()
        self.config_cycle()

        if self.t2 is not None and self.t2["kind"] == "read":
            self.t2["t2_records"] = list(self.live_records(self.t2["line"]))
        for name, value in self.drive.items():
            getattr(dut, name).value = value
        if self.drive.get("mr_take") or self.drive.get("mw_take") or self.drive.get("port_r_stage"):
            await Timer(1, unit="ns")
            self.takes_after_drive()
        for cycle, skipped, staged in self.stage_skips:
            if self.cycle > cycle + self.ar_busy + 8:
                self.fail("stage to line 0x%x in cycle %d passed over 0x%x, which got no MSHR in that cycle" % (
                    staged, cycle, skipped))

    def sample_outputs(self):
        dut = self.dut
        self.flags = {
            "alloc_ok": int(dut.mshr_alloc_ok.value),
            "wait_ok": int(dut.mshr_wait_ok.value),
            "wait_ok_t4": int(dut.mshr_wait_ok_t4.value),
            "fq_ok": int(dut.mshr_fq_ok.value),
            "wbb_ok": int(dut.mshr_wbb_ok.value),
            "wbb_free": int(dut.mshr_wbb_free.value),
        }
        if int(dut.mshr_line_event.value):
            self.line_events += 1
            for op in self.retry:
                if op.get("wait_event"):
                    op["ready"] = self.cycle
        self.cam_now = {
            "hit": int(dut.cam_lb_hit.value),
            "lb": int(dut.cam_lb_idx.value),
            "closed": int(dut.cam_lb_closed.value),
            "tgt_full": int(dut.cam_tgt_full.value),
            "wrec_hit": int(dut.cam_wrec_hit.value),
            "wrec_full": int(dut.cam_wrec_full.value),
            "wrec_wbb": int(dut.cam_wrec_wbb.value),
        }
        if int(dut.err_valid.value):
            self.errors_seen.append((int(dut.err_type.value), int(dut.err_line.value), int(dut.err_partid.value)))
        self.mr_pending = int(dut.mr_pending.value)
        self.mw_pending = int(dut.mw_pending.value)
        self.mw_urgent = int(dut.mw_urgent.value)
        self.drained = int(dut.mt_drained.value)
        unserved = [handle for handle in self.snap_handles if not self.snap_may_clear(handle)]
        if unserved and self.drained and self.cycle > self.snap_cycle:
            self.fail("mt_drained set while handles %s in scope of the snapshot in cycle %d are not served" % (
                sorted(unserved), self.snap_cycle))

    # ------------------------------------------------------------------
    # Walk-end snapshot

    def in_snap_scope(self, partid):
        return self.snap_scope == "all" or self.snap_scope == partid

    def snap_may_clear(self, handle):
        """A target counts as served once its last row has been read from the
        line buffer, which the ports do not show. The rows are read only after
        FILL_DONE and, for an installed line, the data unit's fill, so we
        expect mt_drained low until then and allow it from then on."""
        entry = self.handle_entry.get(handle)
        return entry is None or (entry.closed and not getattr(entry, "waiting_data", False))

    def snapshot_cycle(self):
        """Drive a requested mt_snap and note the handles it must wait for, those
        of every waiting miss, MSHR and fill-queue entry in scope."""
        if self.snap_request is None:
            if self.snap_driven:
                self.drive["mt_snap"] = 0
                self.snap_driven = False
            return
        scope = self.snap_request
        self.snap_request = None
        self.snap_driven = True
        self.drive["mt_snap"] = 1
        self.drive["mt_snap_all"] = int(scope == "all")
        self.drive["mt_snap_partid"] = 0 if scope == "all" else scope
        self.snap_scope = scope
        self.snap_cycle = self.cycle
        self.snap_handles = set()
        busy = list(self.waiting.values()) + list(self.entries.values()) + list(self.closed_entries.values())
        for entry in busy:
            if self.in_snap_scope(entry.partid):
                self.snap_handles.update(entry.handles)

    # ------------------------------------------------------------------
    # Tagpipe stand-in

    def locked_sets(self):
        sets = set()
        for op in (self.t3, self.t4):
            if op is not None:
                sets.update(op["sets"])
        return sets

    def pick_t2(self):
        locked = self.locked_sets()
        if self.fills:
            fill = self.fills[0]
            if self.set_of(fill["line"]) not in locked:
                self.fills.popleft()
                fill["sets"] = {self.set_of(fill["line"])}
                return fill
        for index, op in enumerate(self.retry):
            if op.get("ready", 0) <= self.cycle and self.set_of(op["line"]) not in locked:
                del self.retry[index]
                op["sets"] = {self.set_of(op["line"])}
                return op
        for index, op in enumerate(self.pending):
            if op.get("not_before", 0) > self.cycle:
                break
            if self.set_of(op["line"]) not in locked:
                del self.pending[index]
                op["sets"] = {self.set_of(op["line"])}
                return op
            break
        return None

    def tagpipe_cycle(self):
        self.t4 = self.t3
        self.t3 = self.t2
        if self.t3 is not None:
            self.t3["cam"] = dict(self.cam_now)
            self.t3.setdefault("cams", []).append((self.cycle, dict(self.cam_now)))
            self.cam_log.append((self.cycle, self.t3["line"], dict(self.cam_now)))
        self.t2 = self.pick_t2()
        if self.t2 is not None:
            self.t2["t2_cycle"] = self.cycle
            self.drive["cam_valid"] = 1
            self.drive["cam_line"] = self.t2["line"]
        else:
            self.drive["cam_valid"] = 0

        # Fill pass channel. The payload must not change while the request
        # waits, so the flags are those of the first cycle it was offered.
        valid = int(self.dut.fq_req_valid.value)
        payload = self.fill_payload() if valid else None
        if self.fq_waiting is not None:
            if payload != self.fq_waiting:
                self.fail("fill pass changed while waiting: %s, then %s" % (self.fq_waiting, payload))
        elif valid:
            entry = self.entries.get(payload["line"])
            if entry is not None:
                self.fq_first_seen = (self.cycle, entry.merged, entry.last_merge_cycle)
        ready = int(self.rng.random() < self.p_fq_ready)
        self.drive["fq_req_ready"] = ready
        self.fq_waiting = payload if valid and not ready else None
        if ready and valid:
            self.accept_fill()

        self.drive["mop_valid"] = 0
        self.drive["mshr_refuse_valid"] = 0
        if self.t4 is not None:
            self.decide(self.t4)
        self.check_wait_t4(self.t4)

    def check_wait_t4(self, op):
        """mshr_wait_ok_t4 is mshr_wait_ok, except that it is low for every
        PARTID while the T4 line has a waiting miss. A staged miss answers
        NACK_LINE through the CAM, so the flag does not matter then."""
        seen = self.flags["wait_ok_t4"]
        state = op.get("wait_state") if op is not None else None
        if state == "staged":
            return
        if state == "waiting":
            if seen:
                self.fail("mshr_wait_ok_t4 0x%x with a waiting miss of the T4 line 0x%x" % (seen, op["line"]))
        elif seen != self.flags["wait_ok"]:
            self.fail("mshr_wait_ok_t4 0x%x, mshr_wait_ok 0x%x, no waiting miss of the T4 line" % (
                seen, self.flags["wait_ok"]))

    def fill_payload(self):
        dut = self.dut
        return {
            "line": int(dut.fq_req_line.value),
            "lb": int(dut.fq_req_lb.value),
            "partid": int(dut.fq_req_partid.value),
            "wbb": int(dut.fq_req_wbb.value),
            "dirty": int(dut.fq_req_dirty.value),
            "full": int(dut.fq_req_full.value),
            "err": int(dut.fq_req_err.value),
        }

    def accept_fill(self):
        dut = self.dut
        line = int(dut.fq_req_line.value)
        entry = self.entries.get(line)
        if entry is None or entry.requested:
            self.fail("fill pass for line 0x%x without an open entry" % line)
        lb = int(dut.fq_req_lb.value)
        entry.lb = lb
        entry.requested = True
        self.by_lb[lb] = entry
        fill = {
            "kind": "fill",
            "line": line,
            "lb": lb,
            "partid": int(dut.fq_req_partid.value),
            "wbb": int(dut.fq_req_wbb.value),
            "dirty": int(dut.fq_req_dirty.value),
            "full": int(dut.fq_req_full.value),
            "err": int(dut.fq_req_err.value),
        }
        if fill["partid"] != entry.partid:
            self.fail("fill pass PARTID %d, entry %d" % (fill["partid"], entry.partid))
        offered, merged, last_merge = self.fq_first_seen
        if offered - last_merge > 4:
            if fill["dirty"] != int(merged != 0) or fill["full"] != int(merged == FULL_MASK):
                self.fail("fill pass dirty/full %d/%d for merge mask 0x%x when offered in cycle %d"
                          % (fill["dirty"], fill["full"], merged, offered))
        if fill["err"] != int(entry.err):
            self.fail("fill pass err %d, model %d" % (fill["err"], entry.err))
        self.fills.append(fill)

    def mop(self, op, **fields):
        self.drive["mop_valid"] = 1
        self.drive["mop_op"] = op
        for name in [
            "line", "partid", "lb", "handle", "rows", "mask", "wdata", "copy", "copy_wbb",
            "installed", "way", "wbb", "victim_dirty", "victim_line", "victim_partid",
        ]:
            self.drive["mop_" + name] = fields.get(name, 0)
        self.mop_count[op] = self.mop_count.get(op, 0) + 1
        self.mop_log.append((self.cycle, op, dict(fields)))
        if op == ALLOC_READ and self.on_alloc is not None:
            self.on_alloc(fields["partid"])

    def answer_read(self, op, code, record=False):
        # The tagpipe's mop_partid carries the T4 request's PARTID in every cycle
        if op["kind"] == "read" and code == RSP_NACK_MSHR:
            self.drive["mshr_refuse_valid"] = 1
            self.drive["mshr_refuse_record"] = int(record)
            self.drive["mop_partid"] = op["partid"]
            self.refuse_log.append((self.cycle, op["line"], op["partid"], int(record)))

    def promote(self, line):
        """A waiting miss of line has been given an MSHR."""
        self.stage_skips = [skip for skip in self.stage_skips if skip[1] != line]
        entry = self.waiting.pop(line)
        entry.waiting = False
        self.entries[line] = entry
        self.promote_log.append((self.cycle, line))
        return entry

    def adopt(self, line, entry, op):
        """The waiting miss of line joins the ALLOC_READ or ALLOC_LINE at T4
        as its next read target."""
        waiter = self.waiting.pop(line)
        self.stage_skips = [skip for skip in self.stage_skips if skip[1] != line]
        for handle in waiter.handles:
            entry.handles.append(handle)
            self.handle_entry[handle] = entry
        self.adopt_log.append((self.cycle, line, op["kind"], entry.partid, waiter.partid, list(waiter.handles)))

    def locked_lines(self):
        """Lines of the requests in T2 to T4, whose waiting misses take no MSHR."""
        return {op["line"] for op in (self.t2, self.t3, self.t4) if op is not None}

    def nack(self, op, reason, wait_event=False, record=False):
        self.answer_read(op, {"mshr": RSP_NACK_MSHR, "line": RSP_NACK_LINE}.get(reason, 3), record)
        self.nacks += 1
        self.nack_reasons[reason] = self.nack_reasons.get(reason, 0) + 1
        op["ready"] = self.cycle + (32 if wait_event else self.rng.randint(1, 8))
        op["wait_event"] = wait_event
        self.retry.append(op)

    def add_record(self, line, partid, mask, data, kind):
        rec = Record(line, partid, mask, data, kind)
        self.records.setdefault(line, []).append(rec)
        return rec

    def check_cam(self, op):
        cam = op["cam"]
        line = op["line"]
        op["wait_state"] = None
        if line in self.waiting:
            # Only a staged waiting miss shows, as a closed entry. An open hit
            # is the MSHR that the miss took before T2.
            staged = self.stage is not None and self.stage["line"] == line and self.stage["cycle"] < op["t2_cycle"]
            if staged:
                op["wait_state"] = "staged"
                if not (cam["hit"] and cam["closed"]):
                    self.fail("CAM answers hit %d closed %d for the staged waiting miss of line 0x%x" % (
                        cam["hit"], cam["closed"], line))
            elif cam["hit"] and cam["closed"]:
                self.fail("CAM reports the waiting miss of line 0x%x, which is not staged" % line)
            elif cam["hit"]:
                self.promote(line)
            else:
                op["wait_state"] = "waiting"
        entry = self.entries.get(line)
        if cam["hit"] and not cam["closed"]:
            if entry is None:
                self.fail("CAM reports an open entry for line 0x%x that the model does not have" % line)
            if entry.lb is not None and cam["lb"] != entry.lb:
                self.fail("CAM line buffer %d, model %d" % (cam["lb"], entry.lb))
            if cam["tgt_full"] != int(len(entry.handles) >= NUM_TARGETS):
                self.fail("CAM target-full %d with %d targets" % (cam["tgt_full"], len(entry.handles)))
        elif entry is not None and not entry.closed and not cam["hit"]:
            self.fail("CAM misses open entry for line 0x%x" % line)
        # A closed entry answers the CAM until it retires, also when its fill
        # installed the line. The model retires an entry when its last row
        # reaches the ingress and does not follow the write-through copy, so a
        # closed hit only needs an entry of the line closed in the model lately.
        if cam["hit"] and cam["closed"] and line not in self.waiting \
                and not any(c >= op["t2_cycle"] - 2 for c, l in self.promote_log if l == line) \
                and not any(e.line == line for e in self.closed_entries.values()) \
                and not any(c >= op["t2_cycle"] - 2000 and l == line for c, l in self.retire_log):
            self.fail("CAM reports a closed entry for line 0x%x that the model has not had lately" % line)
        if self.live_records(line) and not any(r.sent for r in self.live_records(line)) and not cam["wrec_hit"]:
            self.fail("CAM misses the write record of line 0x%x" % line)
        if not self.live_records(line) and cam["wrec_hit"] and not self.recent_b(line, op["t2_cycle"]):
            self.fail("CAM reports a write record for line 0x%x that the model does not have" % line)

    def recent_b(self, line, cycle):
        return any(c >= cycle - 2 and l == line for c, l in self.b_log[-16:])

    def decide(self, op):
        kind = op["kind"]
        if kind == "fill":
            self.decide_fill(op)
            return
        line = op["line"]
        if kind == "evict":
            state = self.cache.get(line)
            if state is None:
                return
            if not state["dirty"]:
                del self.cache[line]
                return
            if not self.flags["wbb_ok"]:
                self.nack(op, "wbb")
                return
            wbb = self.flags["wbb_free"]
            del self.cache[line]
            rec = self.add_record(line, state["owner"], FULL_MASK, self.golden[line], "victim")
            rec.wbb = wbb
            rec.poison = state.get("poison", 0)
            self.mop(EVICT, victim_line=line, victim_partid=state["owner"], wbb=wbb)
            self.data_jobs.append({"kind": "evict", "wbb": wbb, "data": self.golden[line], "poison": rec.poison})
            return

        self.check_cam(op)
        cam = op["cam"]
        partid = op["partid"]
        if line in self.cache:
            if kind == "write":
                self.golden[line] = merge(self.golden[line], op["data"], op["mask"])
                self.cache[line]["dirty"] = True
            return
        if kind == "read":
            if cam["hit"]:
                entry = self.entries.get(line)
                if cam["closed"] or cam["tgt_full"]:
                    self.nack(op, "line" if cam["closed"] else "target", wait_event=True)
                    return
                handle = op["handle"] if op["handle"] is not None else self.new_handle()
                if handle is None:
                    self.nack(op, "handle")
                    return
                op["handle"] = handle
                entry.handles.append(handle)
                self.handle_entry[handle] = entry
                self.handle_rows[handle] = op["rows"]
                self.answer_read(op, RSP_ACCEPT)
                self.mop(ADD_READ, line=line, partid=partid, lb=cam["lb"], handle=handle, rows=op["rows"])
                return
            self.decide_log.append((self.cycle, line, partid, self.flags["alloc_ok"], self.flags["wait_ok"],
                                    self.flags["wait_ok_t4"]))
            if not (self.flags["alloc_ok"] >> partid) & 1:
                wait_ok = (self.flags["wait_ok_t4"] >> partid) & 1
                if self.allow_wait and wait_ok and not cam["wrec_hit"]:
                    handle = op["handle"] if op["handle"] is not None else self.new_handle()
                    if handle is None:
                        self.nack(op, "handle")
                        return
                    op["handle"] = handle
                    entry = Entry(line, partid, "read")
                    entry.waiting = True
                    entry.handles.append(handle)
                    self.waiting[line] = entry
                    self.handle_entry[handle] = entry
                    self.handle_rows[handle] = op["rows"]
                    self.wait_log.append((self.cycle, line, partid))
                    if self.snap_cycle == self.cycle and self.in_snap_scope(partid):
                        self.snap_handles.add(handle)
                    self.answer_read(op, RSP_ACCEPT)
                    self.mop(ALLOC_WAIT, line=line, partid=partid, handle=handle, rows=op["rows"])
                    return
                self.nack(op, "mshr", record=self.allow_wait and bool(wait_ok))
                return
            handle = op["handle"] if op["handle"] is not None else self.new_handle()
            if handle is None:
                self.nack(op, "handle")
                return
            op["handle"] = handle
            copy = cam["wrec_full"]
            entry = Entry(line, partid, "copy" if copy else "read")
            entry.handles.append(handle)
            self.entries[line] = entry
            self.handle_entry[handle] = entry
            self.handle_rows[handle] = op["rows"]
            self.alloc_cycles.append(self.cycle)
            if copy:
                recs = op.get("t2_records", [])
                if recs and recs[-1].poison:
                    entry.err = True
                    entry.poison = True
                    self.expected_errors.append((ERR_MEM_POISON, line, partid))
                if not recs:
                    self.fail("copy offered for line 0x%x without a record" % line)
                youngest = recs[-1]
                if youngest.mask != FULL_MASK:
                    self.fail("copy offered from a partial record of line 0x%x" % line)
                if youngest.wbb != cam["wrec_wbb"]:
                    self.fail("copy from entry %d, youngest record is in %d" % (cam["wrec_wbb"], youngest.wbb))
            self.copies += copy
            if line in self.waiting:
                self.adopt(line, entry, op)
            self.answer_read(op, RSP_ACCEPT)
            self.mop(ALLOC_READ, line=line, partid=partid, handle=handle, rows=op["rows"], copy=copy,
                     copy_wbb=cam["wrec_wbb"])
            return
        # write
        if cam["hit"]:
            if cam["closed"]:
                self.nack(op, "line", wait_event=True)
                return
            entry = self.entries[line]
            self.golden[line] = merge(self.golden[line], op["data"], op["mask"])
            entry.merged |= op["mask"]
            entry.last_merge_cycle = self.cycle
            self.mop(MERGE_WRITE, line=line, partid=partid, lb=cam["lb"], mask=op["mask"], wdata=op["data"])
            return
        if op["mask"] == FULL_MASK:
            if not self.flags["fq_ok"]:
                self.nack(op, "fq")
                return
            self.golden[line] = op["data"]
            entry = Entry(line, partid, "line")
            self.entries[line] = entry
            if line in self.waiting:
                self.adopt(line, entry, op)
            self.mop(ALLOC_LINE, line=line, partid=partid, mask=FULL_MASK, wdata=op["data"])
            return
        if not self.flags["wbb_ok"]:
            self.nack(op, "wbb")
            return
        self.golden[line] = merge(self.golden[line], op["data"], op["mask"])
        rec = self.add_record(line, partid, op["mask"], op["data"], "wt")
        rec.wbb = self.flags["wbb_free"]
        if line in self.waiting:
            self.hold_log.append((self.cycle, line))
        self.mop(WRITE_THRU, line=line, partid=partid, mask=op["mask"], wdata=op["data"])

    def decide_fill(self, fill):
        line = fill["line"]
        entry = self.entries.pop(line)
        entry.closed = True
        self.closed_entries[fill["lb"]] = entry
        full = entry.merged == FULL_MASK
        bad = entry.err and not full
        install = not bad and line not in self.force_bypass and self.rng.random() < self.p_install
        victim = None
        if install:
            same_set = [l for l in self.cache if self.set_of(l) == self.set_of(line)]
            if len(same_set) >= self.ways and not self.unlimited_ways:
                victim = self.rng.choice(same_set)
        victim_dirty = victim is not None and self.cache[victim]["dirty"]
        entry.expected = self.golden[line]
        # read targets of a failed fill get SLVERR even when merged writes
        # cover the line and it is installed
        entry.slverr = entry.err
        entry.installed = install
        entry.waiting_data = install
        self.last_installed[line] = install
        fields = {
            "line": line,
            "partid": entry.partid,
            "lb": fill["lb"],
            "installed": int(install),
            "wbb": fill["wbb"],
        }
        if victim is not None:
            state = self.cache.pop(victim)
            if victim_dirty:
                rec = self.add_record(victim, state["owner"], FULL_MASK, self.golden[victim], "victim")
                rec.wbb = fill["wbb"]
                rec.poison = state.get("poison", 0)
                fields.update(victim_dirty=1, victim_line=victim, victim_partid=state["owner"])
        if install:
            self.cache[line] = {"dirty": entry.merged != 0, "owner": entry.partid}
            job = {"kind": "fill", "lb": fill["lb"], "line": line, "expected": entry.expected}
            if victim_dirty:
                job["victim_wbb"] = fill["wbb"]
                job["victim_data"] = self.golden[victim]
                job["poison"] = state.get("poison", 0)
            self.data_jobs.append(job)
        elif entry.merged:
            # A failed fill writes only the merged bytes and a bypass the
            # whole line, both under the PARTID that missed
            if bad:
                rec = self.add_record(line, entry.partid, entry.merged, self.golden[line], "wt")
            else:
                rec = self.add_record(line, entry.partid, FULL_MASK, self.golden[line], "wt")
            rec.wbb = fill["wbb"]
        self.mop(FILL_DONE, **fields)
        self.retire_if_done(entry)

    # ------------------------------------------------------------------
    # Ingress stand-in: read targets

    def ingress_cycle(self):
        dut = self.dut
        ready = int(self.rng.random() < self.p_rd_ready)
        self.drive["fq_rd_ready"] = ready
        if not (ready and int(dut.fq_rd_valid.value)):
            return
        handle = int(dut.fq_rd_handle.value)
        beat = int(dut.fq_rd_beat.value)
        data = int(dut.fq_rd_data.value)
        err = int(dut.fq_rd_err.value)
        entry = self.handle_entry.get(handle)
        if entry is None or not entry.closed:
            self.fail("beat for handle %d that has no closed entry" % handle)
        rows = self.handle_rows.get(handle, 0)
        if not (rows >> beat) & 1:
            self.fail("row %d sent to handle %d, whose burst reads rows 0x%x" % (beat, handle, rows))
        if self.serving is not None and self.serving != handle:
            self.fail("row for handle %d before handle %d had all its rows" % (handle, self.serving))
        seen = self.beats_seen.setdefault(handle, set())
        if beat in seen:
            self.fail("beat %d of handle %d sent twice" % (beat, handle))
        if seen and beat < max(seen):
            self.fail("row %d of handle %d after row %d" % (beat, handle, max(seen)))
        seen.add(beat)
        self.serving = handle
        self.row_log.append((self.cycle, handle, beat))
        self.rows_got.setdefault(handle, {})[beat] = data
        if err != int(entry.slverr):
            self.fail("handle %d beat %d err %d, model %d" % (handle, beat, err, entry.slverr))
        if not entry.slverr and data != self.beat_of(entry.expected, beat):
            self.fail("handle %d beat %d data mismatch (line 0x%x)" % (handle, beat, entry.line))
        if sum(1 << b for b in seen) == rows:
            self.serving = None
            del self.beats_seen[handle]
            del self.handle_entry[handle]
            del self.handle_rows[handle]
            entry.handles.remove(handle)
            self.handles_free.append(handle)
            self.served += 1
            self.served_log.append((self.cycle, handle, entry.line, self.rows_got.pop(handle)))
            self.snap_handles.discard(handle)
            self.retire_if_done(entry)

    def retire_if_done(self, entry):
        if entry.closed and not entry.handles and not getattr(entry, "waiting_data", False):
            if self.closed_entries.pop(entry.lb, None) is not None:
                self.retire_log.append((self.cycle, entry.line))

    # ------------------------------------------------------------------
    # Data unit stand-in

    def data_unit_cycle(self):
        dut = self.dut
        self.drive["lb_rd_valid"] = 0
        self.drive["wbb_wr_valid"] = 0
        self.drive["dt_fill_done_valid"] = 0

        # Line buffer rows return one cycle after their read
        if self.lb_rd_pending is not None:
            job, beat = self.lb_rd_pending
            job["got"] |= int(dut.lb_rd_data.value) << (beat * self.data_w)
            self.lb_rd_pending = None
            if beat == self.beats - 1:
                if job["got"] != job["expected"]:
                    self.fail("line buffer %d holds the wrong data for line 0x%x" % (job["lb"], job["line"]))
                self.drive["dt_fill_done_valid"] = 1
                self.drive["dt_fill_done_lb"] = job["lb"]
                entry = self.closed_entries.get(job["lb"])
                if entry is not None:
                    entry.waiting_data = False
                    self.retire_if_done(entry)

        if self.data_job is None:
            if not self.data_jobs:
                return
            self.data_job = self.data_jobs.popleft()
            job = self.data_job
            job["beat"] = 0
            job["got"] = 0
            if job["kind"] == "evict" or "victim_wbb" in job:
                job["phase"] = "victim"
            else:
                job["phase"] = "read"
        job = self.data_job
        if self.rng.random() < self.data_stall:
            return
        if job["phase"] == "victim":
            wbb = job["wbb"] if job["kind"] == "evict" else job["victim_wbb"]
            value = job["data"] if job["kind"] == "evict" else job["victim_data"]
            self.drive["wbb_wr_valid"] = 1
            self.drive["wbb_wr_idx"] = wbb
            self.drive["wbb_wr_beat"] = job["beat"]
            self.drive["wbb_wr_data"] = self.beat_of(value, job["beat"])
            words = (1 << self.words_beat) - 1
            self.drive["wbb_wr_poison"] = (job.get("poison", 0) >> (job["beat"] * self.words_beat)) & words
            self.drive["wbb_wr_last"] = int(job["beat"] == self.beats - 1)
            job["beat"] += 1
            if job["beat"] == self.beats:
                job["wbb_done_cycle"] = self.cycle
                if job["kind"] == "evict":
                    self.data_job = None
                else:
                    job["phase"] = "read"
                    job["beat"] = 0
        elif job["phase"] == "read":
            self.drive["lb_rd_valid"] = 1
            self.drive["lb_rd_lb"] = job["lb"]
            self.drive["lb_rd_beat"] = job["beat"]
            self.lb_rd_pending = (job, job["beat"])
            job["beat"] += 1
            if job["beat"] == self.beats:
                self.data_job = None

    # ------------------------------------------------------------------
    # Egress and memory stand-ins

    def memory_cycle(self):
        dut = self.dut
        self.drive["mr_take"] = 0
        self.drive["mw_take"] = 0
        self.drive["wbb_rd_valid"] = 0
        self.drive["wbb_release_valid"] = 0
        self.drive["mem_r_valid"] = 0
        self.drive["mem_b_valid"] = 0
        self.drive["mw_id_free"] = int(self.mw_id_free)

        # W data returned from the writeback buffer
        if self.wbb_rd_pending is not None:
            write, beat = self.wbb_rd_pending
            write["data"] |= int(dut.wbb_rd_data.value) << (beat * self.data_w)
            write["poison"] |= int(dut.wbb_rd_poison.value) << (beat * self.words_beat)
            self.wbb_rd_pending = None
            if beat == self.beats - 1:
                self.finish_write(write)

        # R beats at the port, and a staged read that falls due
        fire = self.port_cycle()

        # Memory reads
        if self.mr_enable and self.mr_pending and not fire:
            choices = [p for p in range(self.num_partids) if (self.mr_pending >> p) & 1]
            self.drive["mr_take"] = 1
            self.drive["mr_take_partid"] = self.rng.choice(choices)

        # Memory writes, urgent first
        if self.mw_enable_at is not None and self.cycle >= self.mw_enable_at:
            self.mw_enable = True
            self.mw_enable_at = None
        # A PARTID is granted from this cycle's vectors and taken in the next
        if self.mw_grant is not None:
            self.drive["mw_take"] = 1
            self.drive["mw_take_partid"] = self.mw_grant
            self.mw_grant = None
        elif (self.mw_enable and self.mw_pending and self.w_active is None and not self.w_queue
                and self.mw_granted is None and self.rng.random() < self.p_mw_take):
            source = self.mw_urgent if self.mw_urgent else self.mw_pending
            self.urgent_takes += int(self.mw_urgent != 0)
            choices = [p for p in range(self.num_partids) if (source >> p) & 1]
            self.mw_grant = self.rng.choice(choices)

        # W beats through wbb_rd
        if self.w_active is None and self.w_queue:
            self.w_active = self.w_queue.popleft()
            self.w_active["beat"] = 0
        if self.w_active is not None and self.w_active["beat"] < self.beats:
            write = self.w_active
            self.drive["wbb_rd_valid"] = 1
            self.drive["wbb_rd_idx"] = write["wbb"]
            self.drive["wbb_rd_beat"] = write["beat"]
            self.wbb_rd_pending = (write, write["beat"])
            write["beat"] += 1

        # Release pulses
        due = [item for item in self.release_at if item[0] <= self.cycle]
        if due:
            item = due[0]
            self.release_at.remove(item)
            self.drive["wbb_release_valid"] = 1
            self.drive["wbb_release_idx"] = item[1]
            self.release_log.append((self.cycle, item[1]))

        # B responses
        due = sorted([item for item in self.b_queue if item[0] <= self.cycle], key=lambda item: item[0])
        if due:
            item = due[0]
            self.b_queue.remove(item)
            _, wrec, rec = item
            self.drive["mem_b_valid"] = 1
            self.drive["mem_b_wrec"] = wrec
            self.drive["mem_b_err"] = int(rec.b_err)
            recs = self.records[rec.line]
            if recs[0] is not rec:
                self.fail("B for a record that is not the oldest of its line")
            recs.pop(0)
            self.writes_outstanding[rec.line] -= 1
            self.b_log.append((self.cycle, rec.line))
            if rec.b_err:
                self.expected_errors.append((ERR_MEM_WRITE, rec.line, rec.partid))

    def port_cycle(self):
        """Drives mem_r with last cycle's port beat and the port with this
        cycle's, and issues a staged read whose line's last beat is at the port
        now or has passed. Returns whether the AR register is used this cycle."""
        self.drive["port_r_stage"] = 0
        self.drive["mr_stage_ok"] = 0 if self.stage is not None else self.stage_tokens
        if self.port_beat is not None:
            self.beat_to_unit(*self.port_beat)
            self.port_beat = None

        # A line keeps the port unless the memory interleaves another
        ready = sorted((read for read in self.r_queue if read["due"] <= self.cycle + 1), key=lambda read: read["due"])
        read = None
        if self.r_active is not None and self.r_interleave and self.rng.random() < self.r_interleave:
            others = [other for other in self.r_open if other is not self.r_active] + ready[:1]
            if others:
                read = self.rng.choice(others)
        if read is None:
            read = self.r_active
        if read is None and self.r_open:
            read = self.r_open[0]
        if read is None and ready:
            read = ready[0]
        if read is not None and self.last_beat_delay and read.get("beat") == self.beats - 1:
            if read.setdefault("hold_until", self.cycle + self.last_beat_delay) > self.cycle:
                read = None
        beat = None
        if read is not None:
            if read in self.r_queue:
                self.r_queue.remove(read)
                read["beat"] = 0
                self.r_open.append(read)
            beat = read["beat"]
            read["beat"] += 1
            self.r_active = read
            self.port_log.append((self.cycle, read["mshr"], beat))
            if read["beat"] == self.beats:
                read["port_last"] = self.cycle
                self.r_open.remove(read)
                self.r_active = None
            self.port_beat = (read, beat)
            self.drive["port_r_mshr"] = read["mshr"]
            self.drive["port_r_stage"] = int(beat == self.beats - 2)

        # The staged read goes with its line's last beat, or once the AR
        # register is free
        if self.stage is None:
            return False
        if self.stage["due"] is None and read is not None and read["mshr"] == self.stage["mshr"] \
                and beat == self.beats - 1:
            self.stage["due"] = self.cycle + self.ar_busy
        if self.stage["due"] is None or self.stage["due"] > self.cycle:
            return self.stage["due"] is not None
        stage = self.stage
        self.stage = None
        self.fire_log.append((self.cycle, stage["line"], stage["mshr"]))
        if stage["line"] in self.waiting:
            self.promote(stage["line"])
        self.issue_read(stage["mshr"], stage["line"], stage["partid"])
        return True

    def beat_to_unit(self, read, beat):
        self.drive["mem_r_valid"] = 1
        self.drive["mem_r_mshr"] = read["mshr"]
        self.drive["mem_r_beat"] = beat
        self.drive["mem_r_data"] = self.beat_of(read["data"], beat)
        poison = 0
        if read["kind"] == "poison" and beat == self.beats - 1:
            poison = 1
        if read["kind"] == "stored":
            poison = (self.mem_poison[read["line"]] >> (beat * self.words_beat)) & ((1 << self.words_beat) - 1)
        self.drive["mem_r_poison"] = poison
        self.drive["mem_r_err"] = int(read["kind"] == "err" and beat == 0)
        self.drive["mem_r_last"] = int(beat == self.beats - 1)
        if beat == self.beats - 1:
            read["last_cycle"] = self.cycle
            if self.on_last_beat is not None:
                self.on_last_beat(read)

    on_last_beat = None

    def takes_after_drive(self):
        dut = self.dut
        if int(dut.mr_stage.value):
            self.take_stage()
        if self.drive.get("mr_take"):
            partid = self.drive["mr_take_partid"]
            mshr = int(dut.mr_mshr.value)
            line = int(dut.mr_line.value)
            if line in self.waiting:
                self.promote(line)
            self.issue_read(mshr, line, partid)
        if self.drive.get("mw_take"):
            self.mw_granted = self.drive["mw_take_partid"]

    def take_stage(self):
        """The unit staged a hand-over at this port beat: the line must be the
        oldest waiting miss of the PARTID of the MSHR whose beat it is."""
        dut = self.dut
        line = int(dut.mr_stage_line.value)
        partid = int(dut.mr_stage_partid.value)
        mshr = self.drive.get("port_r_mshr")
        if not self.drive.get("port_r_stage"):
            self.fail("staged hand-over without the beat before a line's last at the port")
        if self.stage is not None or not (self.stage_tokens >> partid) & 1:
            self.fail("staged hand-over while the egress had no room or no tokens for PARTID %d" % partid)
        port_read = self.port_beat[0] if self.port_beat is not None else None
        owner = self.entries.get(port_read["line"]) if port_read is not None else None
        if owner is None or port_read["mshr"] != mshr or owner.partid != partid:
            self.fail("staged hand-over of MSHR %d under PARTID %d, its line's owner %s" % (
                mshr, partid, owner.partid if owner is not None else None))
        # The second oldest only when the oldest has the MSHR of another free
        # of this cycle. Its read is then pending in the next cycle and goes
        # out right after the staged one. A miss of a line in T2 to T4 keeps
        # its place, so nothing is staged in front of it. A miss marked by a
        # write-through is never staged, and its read waits for the B, so its
        # hand-over beside the stage cannot be seen.
        locked = self.locked_lines()
        if line in locked or self.live_records(line):
            self.fail("staged hand-over to line 0x%x, which is in T2 to T4 or waits for a write-through's B" % line)
        oldest = [e.line for e in self.waiting.values() if e.partid == partid]
        if len(oldest) >= 2 and oldest[1] == line:
            if oldest[0] in locked:
                self.fail("staged hand-over to line 0x%x in place of 0x%x, whose line is in T2 to T4" % (
                    line, oldest[0]))
            if not self.live_records(oldest[0]):
                self.stage_skips.append((self.cycle, oldest[0], line))
            self.stage_seconds += 1
        elif not oldest or oldest[0] != line:
            self.fail("staged hand-over to line 0x%x, oldest waiting miss of PARTID %d is %s" % (
                line, partid, hex(oldest[0]) if oldest else None))
        self.stage = {"mshr": mshr, "line": line, "partid": partid, "due": None, "cycle": self.cycle}
        self.stage_log.append((self.cycle, line, mshr, partid, int(dut.mshr_fq_force.value)))

    def issue_read(self, mshr, line, partid):
        entry = self.entries.get(line)
        if entry is None or entry.kind != "read" or entry.issued:
            self.fail("memory read of line 0x%x that needs none" % line)
        if entry.partid != partid:
            self.fail("memory read of line 0x%x under PARTID %d, owner %d" % (line, partid, entry.partid))
        if self.live_records(line):
            self.fail("memory read of line 0x%x while one of its write records is valid" % line)
        if self.writes_outstanding.get(line, 0):
            self.fail("memory read of line 0x%x while a write to it is in memory" % line)
        entry.issued = True
        kind = self.inject.pop(line, None)
        if kind is None and self.mem_poison.get(line, 0):
            kind = "stored"
        if kind is not None:
            entry.err = True
            entry.poison = kind != "err"
            self.expected_errors.append((ERR_MEM_READ if kind == "err" else ERR_MEM_POISON, line, partid))
        read = {"mshr": mshr, "line": line, "partid": partid, "data": self.mem[line], "kind": kind,
                "due": self.cycle + self.read_latency - (self.beats - 1), "ar_cycle": self.cycle}
        self.r_queue.append(read)
        self.read_log.append(read)
        self.ar_log.append((self.cycle, line, mshr))

    def write_record(self, partid):
        """The record of the write taken in the cycle before, from registers."""
        dut = self.dut
        wrec = int(dut.mw_wrec.value)
        wbb = int(dut.mw_wbb.value)
        line = int(dut.mw_line.value)
        mask = int(dut.mw_mask.value)
        recs = self.live_records(line)
        unsent = [r for r in recs if not r.sent]
        if not unsent:
            self.fail("memory write of line 0x%x that the model does not hold" % line)
        rec = unsent[0]
        if any(r.sent for r in recs):
            self.fail("second write of line 0x%x sent before the first one's B" % line)
        if rec.partid != partid:
            self.fail("memory write of line 0x%x under PARTID %d, model %d" % (line, partid, rec.partid))
        if rec.wbb is not None and rec.wbb != wbb:
            self.fail("memory write from entry %d, model %d" % (wbb, rec.wbb))
        if mask != rec.mask:
            self.fail("memory write of line 0x%x with strobes 0x%x, model 0x%x" % (line, mask, rec.mask))
        rec.sent = True
        rec.wrec = wrec
        rec.b_err = line in self.b_err_lines
        self.writes_outstanding[line] = self.writes_outstanding.get(line, 0) + 1
        self.w_queue.append({"rec": rec, "wbb": wbb, "wrec": wrec, "line": line, "mask": mask, "data": 0,
                             "poison": 0})
        self.aw_log.append((self.cycle, line, wrec, wbb))

    def finish_write(self, write):
        rec = write["rec"]
        bits = expand(rec.mask)
        if write["data"] & bits != rec.data & bits:
            diff = (write["data"] ^ rec.data) & bits
            self.fail("memory write of line 0x%x carries the wrong data (bytes 0x%x differ, entry %d)" % (
                rec.line, sum(1 << i for i in range(LINE_BYTES) if (diff >> (8 * i)) & 0xFF), write["wbb"]))
        if write["poison"] != rec.poison:
            self.fail("memory write of line 0x%x with poison 0x%x, model 0x%x" % (rec.line, write["poison"], rec.poison))
        self.mem[rec.line] = merge(self.mem[rec.line], write["data"], rec.mask)
        # Memory keeps poison per word and clears it when the word is written whole
        whole = sum(1 << word for word in range(8) if (rec.mask >> (8 * word)) & 0xFF == 0xFF)
        self.mem_poison[rec.line] = (self.mem_poison.get(rec.line, 0) & ~whole) | rec.poison
        self.w_active = None
        self.release_at.append((self.cycle + 1, write["wbb"]))
        low, high = self.b_latency
        self.b_queue.append((self.cycle + self.rng.randint(low, high), write["wrec"], rec))

    def config_cycle(self):
        self.drive["cfg_apply"] = int(self.cfg_apply_now)
        if self.cfg_apply_now:
            self.write_cfg()
            self.cfg_apply_now = False


async def random_traffic(env, cycles, lines, partids, rates):
    """Queue random reads and writes over a small pool of lines."""
    rng = env.rng
    for _ in range(cycles):
        if len(env.pending) < 6 and rng.random() < rates.get("issue", 0.5):
            line = rng.choice(lines)
            partid = rng.choice(partids)
            pick = rng.random()
            if pick < rates.get("read", 0.55):
                env.read(line, partid)
            elif pick < rates.get("read", 0.55) + rates.get("full", 0.1):
                env.write(line, partid, FULL_MASK, rng.getrandbits(512))
            elif pick < 0.97:
                mask = rng.getrandbits(64) & rng.getrandbits(64)
                mask = mask or 1
                env.write(line, partid, mask, rng.getrandbits(512))
            else:
                dirty = [l for l, s in env.cache.items() if s["dirty"]]
                if dirty:
                    env.evict(rng.choice(dirty))
        if rng.random() < rates.get("error", 0.0):
            env.inject[rng.choice(lines)] = rng.choice(["err", "poison"])
        await env.step()
