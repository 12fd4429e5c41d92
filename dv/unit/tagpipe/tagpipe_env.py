"""Cycle-level environment for the bll_tagpipe unit tests.

Small models of the ingress, the MSHR unit with its CAM, the data unit's bank
queues and the quota flags drive the ports. Every decision that leaves T4 is
checked against TagModel, group by group, in the cycle it appears.
"""

import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import tagpipe_model as tm
from tagpipe_model import CNT, DOP, MOP, RSP, RSP_NAME, WAYS, Entry, Geometry, TagModel

CLOCK_NS = 10
DATA_Q_DEPTH = tm.DEFS["DATA_Q_DEPTH"]
TAG_WQ_DEPTH = tm.DEFS["TAG_WQ_DEPTH"]
NUM_CNT = tm.DEFS["NUM_CNT"]
NUM_LB = tm.DEFS["NUM_LB"]
NUM_WBB = tm.DEFS["NUM_WBB"]
NUM_TARGETS = tm.DEFS["NUM_TARGETS"]


class Request:
    order = 0

    def __init__(self, write, line, partid, slot, seq, handle, mask=0, wdata=0, stash=0, rows=0):
        self.write = write
        self.rows = rows
        self.stash = stash
        self.line = line
        self.partid = partid
        self.slot = slot
        self.seq = seq
        self.handle = handle
        self.mask = mask
        self.wdata = wdata
        Request.order += 1
        self.order = Request.order
        self.wake = 0
        self.presented = None
        self.taken = []
        self.responses = []
        self.final_cycle = None
        self.done = False

    def __repr__(self):
        return "%s(line=%#x p=%d slot=%d seq=%d h=%s)" % (
            "W" if self.write else "R", self.line, self.partid, self.slot, self.seq, self.handle)


class Fill:
    def __init__(self, lb, line, partid, wbb, dirty=0, full=0, err=0, stash=0):
        self.lb = lb
        self.stash = stash
        self.line = line
        self.partid = partid
        self.wbb = wbb
        self.dirty = dirty
        self.full = full
        self.err = err
        self.wake = 0
        self.taken = None
        self.decision = None
        self.decision_cycle = None
        self.merged = 0
        self.merged_full = 0


class Operation:
    def __init__(self, op, line, way, handle=0, write=0, respond=True, partid=0):
        self.op = op
        self.partid = partid
        self.line = line
        self.way = way
        self.handle = handle
        self.write = write
        self.respond = respond
        self.taken = None
        self.answer = None


class CheckError(AssertionError):
    pass


class TagpipeEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.random = random.Random(seed)
        self.geometry = Geometry(int(dut.SET_W.value), int(dut.PARTID_W.value))
        self.rows_w = int(dut.ROWS_W.value)
        self.model = TagModel(self.geometry)
        partids = self.geometry.partids
        self.cycle = 0
        self.errors = []
        self.log = dut._log

        # quota inputs
        self.guarantee = [0] * partids
        self.ceiling = [1 << 30] * partids
        self.alloc_blocked = [0] * partids
        self.evict_blocked = [0] * partids
        self.occ = [0] * partids
        self.occ_delayed = [0] * partids
        self.flags_now = None
        self.flags_before = None
        self.flag_skew = 0
        self.flag_late = 0
        self.occ_history = {}

        # MSHR levels
        self.alloc_ok = lambda partid: True
        self.fq_ok = lambda: True
        self.wbb_ok = lambda: True
        self.levels_now = None

        # ingress
        self.to_issue = []
        self.parked = {}
        self.retrying = {}
        self.ig_current = None
        self.in_pipe = {}
        self.free_handles = {0: list(range(tm.DEFS["NUM_ROB"])), 1: list(range(tm.DEFS["NUM_WBUF"]))}
        self.seq = {}
        self.retry_delay = (1, 8)
        self.requests = []

        # fills and internal operations
        self.fq_queue = []
        self.fq_current = None
        self.fills_in_pipe = {}
        self.iop_queue = []
        self.iop_current = None
        self.iop_pending = {}
        self.mt_queue = []
        self.mt_current = None
        self.mt_pending = []
        self.scrub_pending = []

        # stash unit model: counts as seen at T4, room flags two cycles late
        self.stash_count = [0] * partids
        self.stash_count_delayed = [0] * partids
        self.stash_events = {"inc": 0, "dec": 0, "room_changes": 0}
        self.mt_answers = {"acted": 0, "more": 0, "retry": 0, "nothing": 0}

        # MSHR and CAM model
        self.mshr = {}
        self.free_lb = list(range(NUM_LB))
        self.records = []
        self.cam_query = None
        self.cam_answers = {}
        self.fill_latency = (8, 30)
        self.fill_error_rate = 0.0
        self.auto_fill = True
        self.wrec_full_rate = 0.5

        # data unit model
        self.bank_queue = [0] * 4
        self.drain_period = 1
        self.rmw_delay = (2, 8)
        self.rmw_bad = lambda request: False
        self.rmw_schedule = []
        self.rmw_pending_bad = {}
        self.afull_now = [0] * 4
        # The ingress may issue a new request of a slot while a retry of the
        # slot is in flight, once nothing of the slot is parked
        self.issue_behind_retry = False

        # measurements
        self.decisions = 0
        self.decision_log = []
        self.taken_ig = 0
        self.latencies = []
        self.events_seen = {}
        self.victim_classes = {}
        self.write_effects = {}
        self.busy = 0
        self.hooks = []

    # Setup
    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        self.drive_idle()
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        import cocotb
        cocotb.start_soon(self.run())

    def drive_idle(self):
        dut = self.dut
        for name in ("ig_req_valid", "fq_req_valid", "dt_iop_valid", "mt_iop_valid", "dt_rmw_valid",
                     "cam_lb_hit", "cam_lb_closed", "cam_tgt_full", "cam_wrec_hit", "cam_wrec_full"):
            getattr(dut, name).value = 0
        for name in ("ig_req_write", "ig_req_line", "ig_req_partid", "ig_req_stash", "ig_req_slot",
                     "ig_req_seq", "ig_req_handle", "ig_req_mask", "ig_req_wdata", "ig_req_rows", "fq_req_lb",
                     "fq_req_line",
                     "fq_req_partid", "fq_req_wbb", "fq_req_dirty", "fq_req_full", "fq_req_err", "fq_req_stash",
                     "dt_iop_op", "dt_iop_line", "dt_iop_way", "dt_iop_handle", "dt_iop_write", "mt_iop_op",
                     "mt_iop_line", "mt_iop_way", "dt_rmw_set", "dt_rmw_way", "dt_rmw_bad", "cam_lb_idx",
                     "cam_wrec_wbb", "mshr_wbb_free", "dt_bank_afull", "q_at_ceiling", "q_over_ceiling",
                     "q_over_guarantee", "q_alloc_blocked", "q_evict_blocked", "mt_iop_partid", "mt_cmd_busy",
                     "mt_cmd_op", "mt_cmd_scope", "mt_cmd_partid", "mt_cmd_way", "mt_cmd_lo_line",
                     "mt_cmd_hi_line", "stash_room", "mshr_wait_ok"):
            getattr(dut, name).value = 0
        dut.mshr_alloc_ok.value = (1 << self.geometry.partids) - 1
        dut.mshr_fq_ok.value = 1
        dut.mshr_wbb_ok.value = 1

    async def wait_init(self, limit=5000):
        waited = 0
        while not int(self.dut.init_done.value):
            await FallingEdge(self.dut.clk)
            waited += 1
            if waited > limit:
                raise CheckError("init_done never rose")
        return waited

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    def idle(self):
        return (not self.to_issue and not self.parked and self.ig_current is None and not self.in_pipe
                and not self.fq_queue and self.fq_current is None and not self.fills_in_pipe
                and not self.iop_queue and self.iop_current is None and not self.iop_pending
                and not self.mt_queue and self.mt_current is None and not self.mt_pending
                and not self.rmw_schedule and not self.rmw_pending_bad
                and not any(not request.done for request in self.requests))

    async def drain(self, limit=20000, settle=16):
        waited = 0
        while not self.idle() or any(entry["state"] != "retired" for entry in self.mshr.values()):
            await FallingEdge(self.dut.clk)
            waited += 1
            self.check_errors()
            if waited > limit:
                pending = [request for request in self.requests if not request.done][:8]
                raise CheckError("traffic did not drain: %s parked=%s mshr=%d fq=%d" % (
                    pending, {key: len(value) for key, value in self.parked.items()},
                    len([entry for entry in self.mshr.values() if entry["state"] != "retired"]),
                    len(self.fq_queue)))
        await self.cycles(settle)
        self.settle_stash_clears()
        self.check_errors()
        return waited

    def error(self, message):
        if len(self.errors) < 50:
            self.errors.append("cycle %d: %s" % (self.cycle, message))

    def check_errors(self):
        if self.errors:
            raise CheckError("%d mismatches, first: %s" % (len(self.errors), "\n".join(self.errors[:10])))

    # Request helpers
    def new_request(self, write, line, partid, slot=None, mask=None, wdata=None, stash=0):
        if slot is None:
            slot = self.random.randrange(tm.DEFS["NUM_IDSLOT"])
        key = (write, slot)
        seq = self.seq.get(key, 0)
        self.seq[key] = (seq + 1) & ((1 << tm.DEFS["SEQ_W"]) - 1)
        rows = 0
        if write:
            mask = tm.FULL_MASK if mask is None else mask
            wdata = self.random.getrandbits(512) if wdata is None else wdata
        else:
            mask, wdata = 0, 0
            rows = self.random.randrange(1, 1 << self.rows_w)
        request = Request(write, line, partid, slot, seq, None, mask, wdata, stash, rows)
        self.to_issue.append(request)
        self.requests.append(request)
        return request

    def read(self, line, partid=0, slot=None):
        return self.new_request(0, line, partid, slot)

    def write(self, line, partid=0, slot=None, mask=None, wdata=None, stash=0):
        return self.new_request(1, line, partid, slot, mask, wdata, stash)

    def fill(self, line, partid, dirty=0, full=0, err=0, delay=0, stash=0):
        lb = self.free_lb.pop(0)
        fill = Fill(lb, line, partid, self.random.randrange(NUM_WBB), dirty, full, err, stash)
        fill.wake = self.cycle + delay
        self.mshr[line] = {"lb": lb, "partid": partid, "targets": 0, "mask": 0, "dirty": dirty,
                           "state": "queued", "retire": None, "full": full, "stash": stash}
        self.mshr[line]["fill"] = fill
        self.fq_queue.append(fill)
        return fill

    def ecc_inval(self, line, way, handle=None, write=0):
        if handle is None:
            handle = self.free_handles[write].pop(0)
        operation = Operation(tm.IOP["ECC_INVAL"], line, way, handle, write)
        self.iop_queue.append(operation)
        return operation

    def scrub_inval(self, line, way):
        """The data unit's invalidation after a scrub, which gets no response."""
        operation = Operation(tm.IOP["SCRUB"], line, way, 0, 0, respond=False)
        self.iop_queue.append(operation)
        return operation

    def set_command(self, scope=None, partid=0, way=0, lo=0, hi=0, op=3):
        """Hold a maintenance command scope on mt_cmd_*, or drop it with scope None."""
        if scope is None:
            self.model.command = None
        else:
            self.model.command = {"scope": scope, "partid": partid, "way": way, "lo": lo, "hi": hi, "op": op}

    def set_stash_quota(self, partid, quota):
        self.model.stash_quota[partid] = quota

    def preload(self, set_index, entries, rrpv=None, count_occupancy=True):
        """Write a set through the backdoor and into the model while the pipe is idle."""
        geometry = self.geometry
        bank, row = geometry.bank_row(set_index)
        model_entries, model_rrpv = self.model.row(set_index)
        for way in range(WAYS):
            old = model_entries[way]
            if old.valid and count_occupancy:
                self.occ[old.owner] -= 1
                self.occ_delayed[old.owner] -= 1
            new = entries[way].copy() if way < len(entries) and entries[way] is not None else Entry()
            model_entries[way] = new
            if new.valid and count_occupancy:
                self.occ[new.owner] += 1
                self.occ_delayed[new.owner] += 1
        if rrpv is not None:
            model_rrpv[:] = list(rrpv)
        tags, rrpvs = self.model.image(set_index)
        self.tag_mem(bank)[row].value = sum(code << (tm.CODE_W * way) for way, code in enumerate(tags))
        self.rrpv_mem(bank)[row].value = sum(value << (2 * way) for way, value in enumerate(rrpvs))

    def tag_mem(self, bank):
        return self.dut.g_bank[bank].u_tag_ram.g_flops.mem

    def rrpv_mem(self, bank):
        return self.dut.g_bank[bank].u_rrpv_ram.g_flops.mem

    def flip(self, set_index, way, bits):
        """Flip codeword bits of one way in the tag RAM and tell the model."""
        bank, row = self.geometry.bank_row(set_index)
        flip = 0
        for bit in bits:
            flip |= 1 << bit
        value = int(self.tag_mem(bank)[row].value)
        self.tag_mem(bank)[row].value = value ^ (flip << (tm.CODE_W * way))
        self.model.inject(set_index, way, flip)

    def check_image(self, sets=None):
        """Compare the tag and RRPV RAM rows of touched sets with the model."""
        mismatches = 0
        for set_index in (sets if sets is not None else self.model.touched_sets()):
            bank, row = self.geometry.bank_row(set_index)
            tags, rrpvs = self.model.image(set_index)
            value = int(self.tag_mem(bank)[row].value)
            rrpv_value = int(self.rrpv_mem(bank)[row].value)
            for way in range(WAYS):
                code = (value >> (tm.CODE_W * way)) & ((1 << tm.CODE_W) - 1)
                expected = tags[way]
                entry = self.model.entries[set_index][way]
                if entry.valid:
                    same = code == expected
                else:
                    same = not ((code >> 30) & 1) and tm.secded_model.decode(
                        code & ((1 << tm.ENTRY_W) - 1), code >> tm.ENTRY_W, tm.ENTRY_W)[1] == 0
                if not same:
                    mismatches += 1
                    self.error("set %#x way %d tag RAM %#x, model %s" % (set_index, way, code, entry))
                if ((rrpv_value >> (2 * way)) & 3) != rrpvs[way]:
                    mismatches += 1
                    self.error("set %#x way %d RRPV %d, model %d" % (
                        set_index, way, (rrpv_value >> (2 * way)) & 3, rrpvs[way]))
        self.check_errors()
        return mismatches

    def owned_lines(self):
        counts = [0] * self.geometry.partids
        for entries in self.model.entries.values():
            for entry in entries:
                if entry.valid:
                    counts[entry.owner] += 1
        return counts

    # Cycle loop
    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        geometry = self.geometry

        # quota flags trail the occupancy by two cycles
        partids = geometry.partids
        counts = self.occ_delayed
        flags = {
            "at_ceiling": [1 if counts[p] >= self.ceiling[p] else 0 for p in range(partids)],
            "over_ceiling": [1 if counts[p] > self.ceiling[p] else 0 for p in range(partids)],
            "over_guarantee": [1 if counts[p] > self.guarantee[p] else 0 for p in range(partids)],
            "alloc_blocked": list(self.alloc_blocked),
            "evict_blocked": list(self.evict_blocked),
        }
        self.flags_before = self.flags_now
        self.flags_now = flags
        self.occ_delayed = list(self.occ)
        for name, signal in (("at_ceiling", dut.q_at_ceiling), ("over_ceiling", dut.q_over_ceiling),
                             ("over_guarantee", dut.q_over_guarantee), ("alloc_blocked", dut.q_alloc_blocked),
                             ("evict_blocked", dut.q_evict_blocked)):
            signal.value = sum(bit << p for p, bit in enumerate(flags[name]))

        # stash room flags, formed like the quota flags from counts two cycles old
        room = 0
        for p in range(partids):
            flags = sum(1 << k for k in range(5)
                        if self.stash_count_delayed[p] + k - 2 < self.model.stash_quota[p])
            room |= flags << (5 * p)
        dut.stash_room.value = room
        self.stash_count_delayed = list(self.stash_count)

        # maintenance command scope
        command = self.model.command
        dut.mt_cmd_busy.value = 1 if command else 0
        if command:
            dut.mt_cmd_op.value = command["op"]
            dut.mt_cmd_scope.value = command["scope"]
            dut.mt_cmd_partid.value = command["partid"]
            dut.mt_cmd_way.value = command["way"]
            dut.mt_cmd_lo_line.value = command["lo"]
            dut.mt_cmd_hi_line.value = command["hi"]

        # MSHR levels
        alloc = sum(1 << p for p in range(partids) if self.alloc_ok(p))
        self.levels_now = {"alloc_ok": alloc, "fq_ok": 1 if self.fq_ok() else 0,
                           "wbb_ok": 1 if self.wbb_ok() else 0}
        dut.mshr_alloc_ok.value = alloc
        # The stand-in's MSHR unit has no wait queue
        dut.mshr_wait_ok.value = 0
        dut.mshr_fq_ok.value = self.levels_now["fq_ok"]
        dut.mshr_wbb_ok.value = self.levels_now["wbb_ok"]
        self.levels_now["wbb_free"] = self.random.randrange(NUM_WBB)
        dut.mshr_wbb_free.value = self.levels_now["wbb_free"]
        # fill queue nearly full: entries from the last data beat until they retire
        fill_queue = sum(1 for entry in self.mshr.values() if entry["state"] in ("queued", "closed"))
        dut.mshr_fq_force.value = 1 if fill_queue >= 6 else 0

        # CAM answer for last cycle's query
        answer = {"lb_hit": 0, "lb_idx": 0, "lb_closed": 0, "tgt_full": 0, "wrec_hit": 0, "wrec_full": 0,
                  "wrec_wbb": 0}
        if self.cam_query is not None:
            line = self.cam_query
            entry = self.mshr.get(line)
            if entry is not None and entry["state"] != "retired":
                answer.update({"lb_hit": 1, "lb_idx": entry["lb"], "lb_closed": 1 if entry["state"] == "closed"
                               else 0, "tgt_full": 1 if entry["targets"] >= NUM_TARGETS else 0})
            records = [record for record in self.records if record["line"] == line]
            if records:
                youngest = records[-1]
                answer.update({"wrec_hit": 1, "wrec_full": youngest["full"], "wrec_wbb": youngest["wbb"]})
            self.cam_answers[line] = answer
        dut.cam_lb_hit.value = answer["lb_hit"]
        dut.cam_lb_idx.value = answer["lb_idx"]
        dut.cam_lb_closed.value = answer["lb_closed"]
        dut.cam_tgt_full.value = answer["tgt_full"]
        dut.cam_wrec_hit.value = answer["wrec_hit"]
        dut.cam_wrec_full.value = answer["wrec_full"]
        dut.cam_wrec_wbb.value = answer["wrec_wbb"]

        # MSHR progress: fills become due, closed entries retire, records expire
        for line, entry in self.mshr.items():
            if entry["state"] == "open" and self.auto_fill and self.cycle >= entry["fill_at"]:
                err = 1 if self.random.random() < self.fill_error_rate else 0
                fill = Fill(entry["lb"], line, entry["partid"], self.random.randrange(NUM_WBB),
                            1 if entry["mask"] else 0, 1 if entry["mask"] == tm.FULL_MASK else 0, err,
                            entry.get("stash", 0))
                entry["state"] = "queued"
                entry["fill"] = fill
                self.fq_queue.append(fill)
            elif entry["state"] == "closed" and self.cycle >= entry["retire"]:
                entry["state"] = "retired"
                self.free_lb.append(entry["lb"])
        self.records = [record for record in self.records if record["expire"] > self.cycle]

        # data unit: bank queues drain, RMW results come back
        if self.cycle % self.drain_period == 0:
            self.bank_queue = [max(0, count - 1) for count in self.bank_queue]
        self.afull_now = [1 if count >= DATA_Q_DEPTH - 4 else 0 for count in self.bank_queue]
        dut.dt_bank_afull.value = sum(bit << bank for bank, bit in enumerate(self.afull_now))
        dut.dt_rmw_valid.value = 0
        due = [item for item in self.rmw_schedule if item[0] <= self.cycle]
        if due:
            item = due[0]
            self.rmw_schedule.remove(item)
            _, set_index, way, bad, request = item
            dut.dt_rmw_valid.value = 1
            dut.dt_rmw_set.value = set_index
            dut.dt_rmw_way.value = way
            dut.dt_rmw_bad.value = bad
            if bad:
                self.rmw_pending_bad[request.handle] = (request, set_index, way)
            else:
                self.model.rmw_good(set_index, way)
                self.finish(request)

        # ingress channel
        if self.ig_current is None:
            self.ig_current = self.pick_request()
        request = self.ig_current
        dut.ig_req_valid.value = 1 if request is not None else 0
        if request is not None:
            if request.presented is None:
                request.presented = self.cycle
            dut.ig_req_write.value = request.write
            dut.ig_req_line.value = request.line
            dut.ig_req_partid.value = request.partid
            dut.ig_req_stash.value = request.stash
            dut.ig_req_slot.value = request.slot
            dut.ig_req_seq.value = request.seq
            dut.ig_req_handle.value = request.handle
            dut.ig_req_mask.value = request.mask
            dut.ig_req_wdata.value = request.wdata
            dut.ig_req_rows.value = request.rows

        # fill channel
        if self.fq_current is None:
            for fill in self.fq_queue:
                if fill.wake <= self.cycle:
                    self.fq_current = fill
                    self.fq_queue.remove(fill)
                    break
        fill = self.fq_current
        dut.fq_req_valid.value = 1 if fill is not None else 0
        if fill is not None:
            dut.fq_req_lb.value = fill.lb
            dut.fq_req_line.value = fill.line
            dut.fq_req_partid.value = fill.partid
            dut.fq_req_wbb.value = fill.wbb
            dut.fq_req_dirty.value = fill.dirty
            dut.fq_req_full.value = fill.full
            dut.fq_req_err.value = fill.err
            dut.fq_req_stash.value = fill.stash

        # internal operations
        if self.iop_current is None and self.iop_queue:
            self.iop_current = self.iop_queue.pop(0)
        operation = self.iop_current
        dut.dt_iop_valid.value = 1 if operation is not None else 0
        if operation is not None:
            dut.dt_iop_op.value = operation.op
            dut.dt_iop_line.value = operation.line
            dut.dt_iop_way.value = operation.way
            dut.dt_iop_handle.value = operation.handle
            dut.dt_iop_write.value = operation.write

        # maintenance operations
        if self.mt_current is None and self.mt_queue:
            self.mt_current = self.mt_queue.pop(0)
        operation = self.mt_current
        dut.mt_iop_valid.value = 1 if operation is not None else 0
        if operation is not None:
            dut.mt_iop_op.value = operation.op
            dut.mt_iop_line.value = operation.line
            dut.mt_iop_way.value = operation.way
            dut.mt_iop_partid.value = operation.partid

        for hook in self.hooks:
            hook("drive")

    def pick_request(self):
        for key in sorted(self.parked, key=lambda item: self.parked[item][0].order):
            queue = self.parked[key]
            if queue and queue[0].wake <= self.cycle:
                request = queue.pop(0)
                if not queue:
                    del self.parked[key]
                self.retrying.setdefault(key, set()).add(request.order)
                return request
        seen = set()
        for request in self.to_issue:
            key = (request.write, request.slot)
            if key in seen:
                continue
            seen.add(key)
            in_flight = self.retrying.get(key) and not self.issue_behind_retry
            if key in self.parked or in_flight or request.wake > self.cycle:
                continue
            pool = self.free_handles[request.write]
            if not pool:
                continue
            request.handle = pool.pop(self.random.randrange(len(pool)))
            self.to_issue.remove(request)
            return request
        return None

    def park(self, request, delay):
        request.wake = self.cycle + delay
        queue = self.parked.setdefault((request.write, request.slot), [])
        queue.append(request)
        queue.sort(key=lambda item: item.order)

    def finish(self, request):
        request.done = True
        self.free_handles[request.write].append(request.handle)

    # Sampling and checking
    def value(self, name):
        return int(getattr(self.dut, name).value)

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        if not int(dut.init_done.value):
            for name in ("ig_req_ready", "fq_req_ready", "dt_iop_ready"):
                if int(getattr(dut, name).value):
                    self.error("%s high before init_done" % name)

        # handshakes
        if self.ig_current is not None and int(dut.ig_req_ready.value):
            request = self.ig_current
            request.taken.append(cycle)
            self.in_pipe[(request.write, request.handle)] = request
            self.ig_current = None
            self.taken_ig += 1
        if self.fq_current is not None and int(dut.fq_req_ready.value):
            fill = self.fq_current
            fill.taken = cycle
            self.fills_in_pipe[fill.lb] = fill
            self.fq_current = None
        if self.mt_current is not None and int(dut.mt_iop_ready.value):
            self.mt_current.taken = cycle
            self.mt_pending.append(self.mt_current)
            self.mt_current = None
        if self.iop_current is not None and int(dut.dt_iop_ready.value):
            operation = self.iop_current
            operation.taken = cycle
            if operation.respond:
                self.iop_pending[(operation.write, operation.handle)] = operation
            else:
                self.scrub_pending.append(operation)
            self.iop_current = None

        # CAM query for next cycle's answer
        self.cam_query = self.value("cam_line") if int(dut.cam_valid.value) else None

        # T4 outputs
        outputs = self.read_outputs()
        self.check_decision(outputs)

        # occupancy events feed the quota flags
        events = []
        if outputs["occ_inc"] is not None:
            self.occ[outputs["occ_inc"]] += 1
            events.append(outputs["occ_inc"])
        if outputs["occ_dec"] is not None:
            self.occ[outputs["occ_dec"]] -= 1
            events.append(outputs["occ_dec"])
        if outputs["stash_inc"] is not None:
            self.stash_count[outputs["stash_inc"]] += 1
            self.stash_events["inc"] += 1
        if outputs["stash_dec"] is not None:
            self.stash_count[outputs["stash_dec"]] -= 1
            self.stash_events["dec"] += 1
        self.occ_history[cycle] = events
        self.occ_history.pop(cycle - 8, None)
        for counter, partid in outputs["events"].items():
            name = tm.CNT_NAME.get(counter, str(counter))
            self.events_seen[name] = self.events_seen.get(name, 0) + 1

        # data unit and MSHR unit take the operations
        if outputs["dop"] is not None:
            self.take_dop(outputs["dop"])
        if outputs["mop"] is not None:
            self.take_mop(outputs["mop"])
        for hook in self.hooks:
            hook("sample")

    def read_outputs(self):
        dut = self.dut
        value = self.value
        partid_w = self.geometry.partid_w
        outputs = {"rsp": None, "mop": None, "dop": None, "occ_inc": None, "occ_dec": None, "events": {},
                   "err": None, "stash_inc": None, "stash_dec": None, "mt_rsp": None}
        if int(dut.tp_rsp_valid.value):
            outputs["rsp"] = (value("tp_rsp_write"), value("tp_rsp_handle"), value("tp_rsp_code"))
        if int(dut.mop_valid.value):
            outputs["mop"] = {name: value("mop_" + name) for name in (
                "op", "line", "partid", "lb", "handle", "rows", "mask", "wdata", "copy", "copy_wbb", "installed",
                "way", "wbb", "victim_dirty", "victim_line", "victim_partid", "stash")}
        if int(dut.dop_valid.value):
            outputs["dop"] = {name: value("dop_" + name) for name in (
                "op", "set", "way", "line", "partid", "handle", "mask", "wdata", "clean", "lb", "wbb",
                "victim_dirty", "victim_line", "victim_partid")}
        if int(dut.occ_inc_valid.value):
            outputs["occ_inc"] = value("occ_inc_partid")
        if int(dut.occ_dec_valid.value):
            outputs["occ_dec"] = value("occ_dec_partid")
        if int(dut.stash_inc_valid.value):
            outputs["stash_inc"] = value("stash_inc_partid")
        if int(dut.stash_dec_valid.value):
            outputs["stash_dec"] = value("stash_dec_partid")
        if int(dut.mt_rsp_valid.value):
            outputs["mt_rsp"] = (value("mt_rsp_acted"), value("mt_rsp_more"), value("mt_rsp_next_way"),
                                 value("mt_rsp_retry"))
        valid = value("ev_valid")
        partids = value("ev_partid")
        for counter in range(NUM_CNT):
            if valid >> counter & 1:
                outputs["events"][counter] = (partids >> (counter * partid_w)) & ((1 << partid_w) - 1)
        if int(dut.err_valid.value):
            outputs["err"] = {name: value("err_" + name) for name in ("type", "line", "partid", "way", "syndrome")}
        return outputs

    def quota_for(self, fill, mop):
        """Quota flags behind a fill decision.

        The flags may trail the decisions by up to two cycles, so the flags of
        the T3 cycle and of the T4 cycle are both legal views. The one that
        explains the decision seen is used, and when both explain it they
        agree on the state change as well.
        """
        views = [self.flags_before, self.flags_now]
        choices = []
        set_index = self.geometry.set_of(fill.line)
        for quota in views:
            if quota is None:
                continue
            if fill.err and not (fill.full or fill.merged_full):
                return quota
            way, _, _ = self.model.choose_victim(set_index, fill.partid, quota)
            choices.append((way, quota))
        seen = mop["way"] if mop["installed"] else None
        if len(set(choice[0] for choice in choices)) > 1:
            self.flag_skew += 1
        for index, (way, quota) in enumerate(choices):
            if way == seen:
                if index > 0:
                    self.flag_late += 1
                return quota
        return choices[0][1]

    def check_decision(self, outputs):
        rsp = outputs["rsp"]
        mop = outputs["mop"]
        decision = None
        source = None
        if rsp is not None:
            key = (rsp[0], rsp[1])
            if key in self.in_pipe:
                request = self.in_pipe.pop(key)
                cam = self.cam_answers.get(request.line)
                if cam is None:
                    self.error("no CAM answer was given for %r" % request)
                    cam = {"lb_hit": 0, "lb_closed": 0, "tgt_full": 0, "wrec_hit": 0, "wrec_full": 0,
                           "lb_idx": 0, "wrec_wbb": 0}
                self.cam_answers.pop(request.line, None)
                decision = self.model.request(request, cam, self.levels_now)
                source = ("request", request)
            elif key in self.iop_pending:
                operation = self.iop_pending.pop(key)
                decision = self.model.ecc_inval(operation)
                source = ("iop", operation)
            elif rsp[0] == 1 and rsp[1] in self.rmw_pending_bad:
                request, set_index, way = self.rmw_pending_bad.pop(rsp[1])
                decision = self.model.rmw_bad(request, set_index, way)
                source = ("rmw", request)
            else:
                self.error("response %r matches nothing in flight" % (rsp,))
                return
        elif mop is not None and mop["op"] == MOP["FILL_DONE"] and mop["lb"] in self.fills_in_pipe:
            fill = self.fills_in_pipe.pop(mop["lb"])
            quota = self.quota_for(fill, mop)
            decision = self.model.fill(fill, quota)
            fill.decision = decision
            fill.decision_cycle = self.cycle
            self.victim_classes[decision.note] = self.victim_classes.get(decision.note, 0) + 1
            source = ("fill", fill)
        elif outputs["mt_rsp"] is not None:
            if not self.mt_pending:
                self.error("maintenance answer with no operation in flight")
                return
            operation = self.mt_pending.pop(0)
            quota = self.flags_before if self.flags_before is not None else self.flags_now
            decision = self.model.maintenance(operation, self.levels_now, quota["evict_blocked"])
            operation.answer = outputs["mt_rsp"]
            source = ("mt", operation)
        elif self.model.stash_clears and tm.CNT["STASH_HIT"] in outputs["events"]:
            # Clears that found no mark showed nothing at their own T4
            while self.model.stash_clears:
                line, way = self.model.stash_clears.pop(0)
                decision = self.model.stash_clear(line, way)
                if decision.events or decision.err is not None:
                    break
            source = ("stash clear", (hex(line), way))
        elif self.scrub_pending and (outputs["occ_dec"] is not None or outputs["err"] is not None):
            operation = self.scrub_pending.pop(0)
            decision = self.model.scrub_inval(operation)
            source = ("scrub", operation)
        else:
            if (mop is not None or outputs["dop"] is not None or outputs["occ_inc"] is not None
                    or outputs["occ_dec"] is not None or outputs["events"] or outputs["err"] is not None
                    or outputs["stash_inc"] is not None or outputs["stash_dec"] is not None):
                self.error("outputs without a decision: %r" % {key: value for key, value in outputs.items()
                                                               if value not in (None, {})})
            return
        self.decisions += 1
        self.decision_log.append((self.cycle, source[0]))
        self.compare(decision, outputs, source)
        self.after_decision(decision, outputs, source)

    def settle_stash_clears(self):
        """Stash clears still pending after a drain must have found no mark."""
        for line, way in self.model.stash_clears:
            decision = self.model.stash_clear(line, way)
            if decision.events or decision.err is not None:
                self.error("stash clear of %#x way %d left no trace at T4" % (line, way))
        self.model.stash_clears = []

    def settle_scrubs(self):
        """Scrub invalidations that showed nothing at T4 must have been expected to show nothing."""
        for operation in self.scrub_pending:
            decision = self.model.scrub_inval(operation)
            if decision.occ_dec is not None or decision.err is not None:
                self.error("scrub invalidation of %#x left no trace at T4" % operation.line)
        self.scrub_pending = []
        self.check_errors()

    def maintenance_op(self, op, line, way=0, partid=0):
        operation = Operation(op, line, way, respond=False, partid=partid)
        self.mt_queue.append(operation)
        return operation

    def compare(self, decision, outputs, source):
        label = "%s %r" % (source[0], source[1])
        if decision.rsp != outputs["rsp"]:
            self.error("%s: response %s, expected %s" % (label, self.describe_rsp(outputs["rsp"]),
                                                         self.describe_rsp(decision.rsp)))
        for group in ("mop", "dop"):
            expected = getattr(decision, group)
            actual = outputs[group]
            if (expected is None) != (actual is None):
                self.error("%s: %s %s, expected %s" % (label, group, actual, expected))
                continue
            if expected is None:
                continue
            for field, value in expected.items():
                if actual[field] != value:
                    self.error("%s: %s_%s %#x, expected %#x" % (label, group, field, actual[field], value))
        if decision.occ_inc != outputs["occ_inc"]:
            self.error("%s: occ_inc %s, expected %s" % (label, outputs["occ_inc"], decision.occ_inc))
        if decision.occ_dec != outputs["occ_dec"]:
            self.error("%s: occ_dec %s, expected %s" % (label, outputs["occ_dec"], decision.occ_dec))
        if decision.events != outputs["events"]:
            self.error("%s: events %s, expected %s" % (
                label, {tm.CNT_NAME.get(k, k): v for k, v in outputs["events"].items()},
                {tm.CNT_NAME.get(k, k): v for k, v in decision.events.items()}))
        if decision.err != outputs["err"]:
            self.error("%s: error log %s, expected %s" % (label, outputs["err"], decision.err))
        for name in ("stash_inc", "stash_dec"):
            if getattr(decision, name) != outputs[name]:
                self.error("%s: %s %s, expected %s" % (label, name, outputs[name], getattr(decision, name)))
        expected = decision.mt_rsp
        actual = outputs["mt_rsp"]
        if (expected is None) != (actual is None):
            self.error("%s: maintenance answer %s, expected %s" % (label, actual, expected))
        elif expected is not None:
            acted, more, next_way, retry = expected
            if (actual[0], actual[1], actual[3]) != (acted, more, retry) or (
                    next_way is not None and actual[2] != next_way):
                self.error("%s: maintenance answer (acted, more, next_way, retry) %s, expected %s" % (
                    label, actual, expected))
            key = "retry" if retry else ("acted" if acted else "nothing")
            self.mt_answers[key] += 1
            self.mt_answers["more"] += more

    @staticmethod
    def describe_rsp(rsp):
        if rsp is None:
            return "none"
        return "(write=%d handle=%d %s)" % (rsp[0], rsp[1], RSP_NAME.get(rsp[2], rsp[2]))

    def after_decision(self, decision, outputs, source):
        kind, item = source
        if kind in ("request", "rmw"):
            self.retrying.get((item.write, item.slot), set()).discard(item.order)
        if kind == "request":
            request = item
            code = decision.rsp[2]
            request.responses.append((self.cycle, RSP_NAME[code]))
            if code in (RSP["ACCEPT"], RSP["ACCEPT_LATE"]):
                self.latencies.append(self.cycle - request.taken[-1])
                request.final_cycle = self.cycle
                if request.write:
                    self.write_effects.setdefault((request.slot, request.line), []).append(request)
                if code == RSP["ACCEPT"] or not decision.lock:
                    self.finish(request)
            else:
                self.park(request, self.random.randint(*self.retry_delay))
        elif kind == "rmw":
            request = item
            request.responses.append((self.cycle, "RETRY"))
            effects = self.write_effects.get((request.slot, request.line), [])
            if request in effects:
                effects.remove(request)
            self.park(request, 1)
        elif kind == "iop":
            self.free_handles[item.write].append(item.handle)

    def take_dop(self, dop):
        bank = dop["set"] & 3
        self.bank_queue[bank] += 1
        if self.bank_queue[bank] > DATA_Q_DEPTH:
            self.error("data bank %d queue overflow, dt_bank_afull not respected" % bank)
        if dop["op"] == DOP["WRITE"] and dop["clean"] and tm.partly_written(dop["mask"]):
            request = None
            for candidate in self.requests:
                if candidate.write and candidate.handle == dop["handle"] and not candidate.done:
                    request = candidate
            if request is None:
                self.error("RMW write for unknown handle %d" % dop["handle"])
                return
            bad = 1 if self.rmw_bad(request) else 0
            self.rmw_schedule.append((self.cycle + self.random.randint(*self.rmw_delay), dop["set"], dop["way"],
                                      bad, request))

    def take_mop(self, mop):
        op = mop["op"]
        line = mop["line"]
        if op == MOP["ALLOC_READ"] or op == MOP["ALLOC_LINE"]:
            if line in self.mshr and self.mshr[line]["state"] != "retired":
                self.error("second MSHR for line %#x" % line)
                return
            if not self.free_lb:
                self.error("testbench ran out of line buffers")
                return
            lb = self.free_lb.pop(0)
            full = op == MOP["ALLOC_LINE"]
            latency = 2 if full else self.random.randint(*self.fill_latency)
            self.mshr[line] = {"lb": lb, "partid": mop["partid"], "targets": 0 if full else 1,
                               "mask": tm.FULL_MASK if full else 0, "state": "open",
                               "fill_at": self.cycle + latency, "retire": None,
                               "stash": mop["stash"] if full else 0}
        elif op == MOP["ADD_READ"]:
            entry = self.mshr.get(line)
            if entry is not None:
                entry["targets"] += 1
        elif op == MOP["MERGE_WRITE"]:
            entry = self.mshr.get(line)
            if entry is not None:
                entry["mask"] |= mop["mask"]
                if entry["state"] == "queued":
                    # the fill request is already out, the tagpipe adds this merge
                    entry["fill"].merged = 1
                    if mop["mask"] == tm.FULL_MASK:
                        entry["fill"].merged_full = 1
        elif op == MOP["EVICT"]:
            self.records.append({"line": mop["victim_line"], "full": 1, "wbb": mop["wbb"],
                                 "expire": self.cycle + self.random.randint(10, 60)})
        elif op == MOP["WRITE_THRU"]:
            self.records.append({"line": line, "full": 0, "wbb": self.random.randrange(NUM_WBB),
                                 "expire": self.cycle + self.random.randint(10, 60)})
        elif op == MOP["FILL_DONE"]:
            for entry_line, entry in self.mshr.items():
                if entry["lb"] == mop["lb"] and entry["state"] == "queued":
                    entry["state"] = "closed"
                    entry["retire"] = self.cycle + self.random.randint(3, 16)
            if mop["installed"] and mop["victim_dirty"]:
                self.records.append({"line": mop["victim_line"], "full": 1, "wbb": mop["wbb"],
                                     "expire": self.cycle + self.random.randint(10, 60)})

    def check_write_order(self):
        """Writes of one slot to one line take effect in issue order."""
        for key, requests in self.write_effects.items():
            orders = [request.order for request in requests]
            if orders != sorted(orders):
                self.error("slot %d line %#x: writes took effect in order %s" % (key[0], key[1], orders))
        self.check_errors()

    def summary(self):
        return ("decisions %d, events %s, victim classes %s, fills whose T3 and T4 flags disagreed %d "
                "(decision explained by the T4 flags only %d), model %s" % (
                    self.decisions, dict(sorted(self.events_seen.items())),
                    dict(sorted(self.victim_classes.items())), self.flag_skew, self.flag_late,
                    dict(sorted(self.model.stats.items()))))
