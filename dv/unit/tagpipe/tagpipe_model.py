"""Reference model of the tag pipeline's decisions and tag state.

The model is written from the unit interface description and the victim
selection rules of the specification. It is driven by the environment with
one call per decision, in the order the decisions leave the pipeline, and
returns the outputs that decision must produce.
"""

import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "lib"))

import secded_model  # noqa: E402
from model.refusals import RefusalLists  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))


def read_defines():
    values = {}
    pattern = re.compile(r"`define\s+BLL_(\w+)\s+(\d+)'([dbh])(\w+)|`define\s+BLL_(\w+)\s+(\d+)\s*$")
    with open(os.path.join(ROOT, "rtl", "include", "bll_defs.vh")) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            match = pattern.match(line)
            if not match:
                continue
            if match.group(1):
                base = {"d": 10, "b": 2, "h": 16}[match.group(3)]
                values[match.group(1)] = int(match.group(4), base)
            else:
                values[match.group(5)] = int(match.group(6))
    return values


DEFS = read_defines()

WAYS = DEFS["WAYS"]
ENTRY_W = DEFS["TAG_ENTRY_W"]
CODE_W = DEFS["TAG_CODE_W"]
LINE_W = DEFS["LINE_W"]

RSP = {name: DEFS["RSP_" + name] for name in
       ("ACCEPT", "ACCEPT_LATE", "NACK_MSHR", "NACK_TGT", "NACK_WBB", "NACK_LINE", "NACK_ORDER", "RETRY")}
RSP_NAME = {value: name for name, value in RSP.items()}
MOP = {name: DEFS["MOP_" + name] for name in
       ("ALLOC_READ", "ALLOC_LINE", "ADD_READ", "MERGE_WRITE", "WRITE_THRU", "FILL_DONE", "EVICT")}
MOP_NAME = {value: name for name, value in MOP.items()}
DOP = {name: DEFS["DOP_" + name] for name in ("READ", "WRITE", "FILL", "EVICT", "SCRUB")}
DOP_NAME = {value: name for name, value in DOP.items()}
IOP = {name: DEFS["IOP_" + name] for name in ("ECC_INVAL", "SCRUB", "CLEAN", "INVAL", "CLEAN_INVAL",
                                             "RECLAIM")}
CNT = {name: DEFS["CNT_" + name] for name in
       ("OCCUPANCY", "READ_HIT", "READ_MISS", "WRITE_HIT", "WRITE_MISS", "FILL", "BYPASS", "WRITEBACK",
        "NACK", "EVICTED", "STASH_HIT", "STASH_UNREAD", "STASH_FALLBACK")}
CNT_NAME = {value: name for name, value in CNT.items()}
ERR = {"TAG_CORR": DEFS["ERR_TAG_CORR"], "TAG_FATAL": DEFS["ERR_TAG_FATAL"]}

FULL_MASK = (1 << 64) - 1


def partly_written(mask):
    """True when some 64-bit word has a byte mask that is neither empty nor full."""
    for word in range(8):
        byte_mask = (mask >> (8 * word)) & 0xFF
        if byte_mask not in (0, 0xFF):
            return True
    return False


class Geometry:
    def __init__(self, set_w, partid_w):
        self.set_w = set_w
        self.partid_w = partid_w
        self.tag_w = LINE_W - set_w
        self.sets = 1 << set_w
        self.rows = self.sets >> 2
        self.partids = 1 << partid_w

    def set_of(self, line):
        return line & (self.sets - 1)

    def tag_of(self, line):
        return line >> self.set_w

    def line_of(self, tag, set_index):
        return (tag << self.set_w) | set_index

    def bank_row(self, set_index):
        return set_index & 3, set_index >> 2


class Entry:
    __slots__ = ("valid", "dirty", "stashed", "owner", "tag")

    def __init__(self, valid=0, dirty=0, stashed=0, owner=0, tag=0):
        self.valid = valid
        self.dirty = dirty
        self.stashed = stashed
        self.owner = owner
        self.tag = tag

    def copy(self):
        return Entry(self.valid, self.dirty, self.stashed, self.owner, self.tag)

    def pack(self, geometry):
        return ((self.valid << 30) | (self.dirty << 29) | (self.stashed << 28)
                | (self.owner << geometry.tag_w) | self.tag)

    @staticmethod
    def unpack(value, geometry):
        return Entry((value >> 30) & 1, (value >> 29) & 1, (value >> 28) & 1,
                     (value >> geometry.tag_w) & ((1 << geometry.partid_w) - 1),
                     value & ((1 << geometry.tag_w) - 1))

    def __repr__(self):
        return "Entry(v=%d d=%d o=%d t=%#x)" % (self.valid, self.dirty, self.owner, self.tag)


def codeword(data):
    return (secded_model.encode(data, ENTRY_W) << ENTRY_W) | data


class Decision:
    """Outputs expected from one decision. None means the group stays quiet."""

    def __init__(self):
        self.rsp = None      # (write, handle, code)
        self.mop = None      # dict of fields, op included
        self.dop = None
        self.occ_inc = None  # partid
        self.occ_dec = None
        self.events = {}     # counter -> partid
        self.err = None      # dict type, line, partid, way, syndrome
        self.note = ""
        self.lock = False
        self.stash_inc = None
        self.stash_dec = None
        self.mt_rsp = None   # (acted, more, next_way, retry)


class TagModel:
    def __init__(self, geometry):
        self.geometry = geometry
        self.entries = {}
        self.rrpv = {}
        self.faults = {}      # (set, way) -> flipped codeword
        self.refusals = RefusalLists()
        self.list_peak = [0, 0]  # longest read and write refusal list so far
        self.stats = {}
        self.stash_occ = [0] * geometry.partids
        self.stash_quota = [0] * geometry.partids
        # stash clears asked for by read hits, oldest first: (line, way)
        self.stash_clears = []
        # maintenance command scope: None, or dict busy, scope, partid, way, lo, hi
        self.command = None

    # Tag state
    def row(self, set_index):
        if set_index not in self.entries:
            self.entries[set_index] = [Entry() for _ in range(WAYS)]
            self.rrpv[set_index] = [0] * WAYS
        return self.entries[set_index], self.rrpv[set_index]

    def touched_sets(self):
        return sorted(self.entries)

    def count(self, name):
        self.stats[name] = self.stats.get(name, 0) + 1

    def inject(self, set_index, way, flip):
        """Remember a codeword with flipped bits, as the testbench wrote it."""
        entries, _ = self.row(set_index)
        self.faults[(set_index, way)] = codeword(entries[way].pack(self.geometry)) ^ flip

    def check_row(self, set_index, decision, line, partid, internal=False):
        """Apply the ECC result of a lookup of set_index and log one entry.

        For a maintenance operation a corrected entry gives the logged line and
        owner, and an uncorrectable one logs the set with PARTID 0.
        """
        entries, _ = self.row(set_index)
        fatal = []
        corrected = []
        for way in range(WAYS):
            flipped = self.faults.pop((set_index, way), None)
            if flipped is None:
                continue
            data = flipped & ((1 << ENTRY_W) - 1)
            check = flipped >> ENTRY_W
            fixed, syndrome, single, double = secded_model.decode(data, check, ENTRY_W)
            if double or (not single and syndrome):
                fatal.append((way, syndrome))
                entries[way] = Entry()
            elif single:
                assert fixed == entries[way].pack(self.geometry)
                corrected.append((way, syndrome))
        chosen = None
        if fatal:
            chosen = ("TAG_FATAL", fatal[0])
        elif corrected:
            chosen = ("TAG_CORR", corrected[0])
        if chosen:
            self.count(chosen[0])
            if internal and chosen[0] == "TAG_CORR":
                entry = entries[chosen[1][0]]
                line, partid = self.geometry.line_of(entry.tag, set_index), entry.owner
            decision.err = {"type": ERR[chosen[0]], "line": line, "partid": partid,
                            "way": chosen[1][0], "syndrome": chosen[1][1]}

    def lookup(self, line):
        set_index = self.geometry.set_of(line)
        tag = self.geometry.tag_of(line)
        entries, _ = self.row(set_index)
        hits = [way for way in range(WAYS) if entries[way].valid and entries[way].tag == tag]
        assert len(hits) <= 1, "model holds a line twice"
        return hits[0] if hits else None

    # Stash marks
    def unmark(self, decision, entry, event):
        """A marked line loses its mark: the owner's stash count drops."""
        if entry.valid and entry.stashed:
            decision.events[CNT[event]] = entry.owner
            decision.stash_dec = entry.owner
            self.stash_occ[entry.owner] -= 1
            entry.stashed = 0

    # Maintenance scope
    def way_in_scope(self, set_index, way, entry):
        command = self.command
        if not command or not entry.valid:
            return False
        scope = command["scope"]
        if scope == 0:
            return True
        if scope == 1:
            return command["lo"] <= self.geometry.line_of(entry.tag, set_index) <= command["hi"]
        if scope == 2:
            return entry.owner == command["partid"]
        return way == command["way"]

    def fill_in_scope(self, line, partid, way):
        command = self.command
        if not command:
            return False
        scope = command["scope"]
        if scope == 0:
            return True
        if scope == 1:
            return command["lo"] <= line <= command["hi"]
        if scope == 2:
            return partid == command["partid"]
        return way == command["way"]

    # Refusal lists
    def refuse(self, key, seq, retry=False):
        waiting = self.refusals.refuse(key, seq, retry)
        self.list_peak[key[0]] = max(self.list_peak[key[0]], len(waiting))

    def nack(self, decision, request, code):
        self.refuse((request.write, request.slot), request.seq)
        decision.rsp = (request.write, request.handle, RSP[code])
        decision.events[CNT["NACK"]] = request.partid
        self.count(code)

    def accept(self, decision, request, code):
        self.refusals.accept((request.write, request.slot), request.seq)
        decision.rsp = (request.write, request.handle, RSP[code])

    # Ingress requests
    def request(self, request, cam, levels):
        """cam: dict from the CAM answer, levels: dict of MSHR levels in the T4 cycle."""
        decision = Decision()
        geometry = self.geometry
        set_index = geometry.set_of(request.line)
        self.check_row(set_index, decision, request.line, request.partid)
        key = (request.write, request.slot)
        head = self.refusals.head(key)
        if head is not None and head != request.seq:
            self.nack(decision, request, "NACK_ORDER")
            return decision
        entries, rrpv = self.row(set_index)
        way = self.lookup(request.line)
        if way is not None:
            entry = entries[way]
            rrpv[way] = 0
            dop = {"op": DOP["READ"], "set": set_index, "way": way, "line": request.line,
                   "handle": request.handle, "partid": entry.owner}
            if not request.write:
                decision.dop = dop
                if entry.stashed:
                    # the read leaves the mark, a stash-clear operation takes it later
                    self.stash_clears.append((request.line, way))
                    self.count("stash_clear_asked")
                decision.events[CNT["READ_HIT"]] = request.partid
                self.accept(decision, request, "ACCEPT")
                self.count("read_hit")
                return decision
            dop.update({"op": DOP["WRITE"], "mask": request.mask, "wdata": request.wdata,
                        "clean": 0 if entry.dirty else 1})
            decision.dop = dop
            decision.events[CNT["WRITE_HIT"]] = request.partid
            if not partly_written(request.mask):
                entry.dirty = 1
                self.accept(decision, request, "ACCEPT")
                self.count("write_hit_full_words")
            else:
                self.accept(decision, request, "ACCEPT_LATE")
                decision.lock = not entry.dirty
                self.count("write_hit_partial_clean" if decision.lock else "write_hit_partial_dirty")
            return decision
        if cam["lb_hit"] and cam["lb_closed"]:
            self.nack(decision, request, "NACK_LINE")
            return decision
        mop = {"line": request.line, "partid": request.partid, "handle": request.handle, "rows": request.rows}
        if not request.write:
            if cam["lb_hit"]:
                if cam["tgt_full"]:
                    self.nack(decision, request, "NACK_TGT")
                    return decision
                mop.update({"op": MOP["ADD_READ"], "lb": cam["lb_idx"]})
            elif levels["alloc_ok"] >> request.partid & 1:
                copy = 1 if (cam["wrec_hit"] and cam["wrec_full"]) else 0
                mop.update({"op": MOP["ALLOC_READ"], "copy": copy})
                if copy:
                    mop["copy_wbb"] = cam["wrec_wbb"]
            else:
                self.nack(decision, request, "NACK_MSHR")
                return decision
            decision.mop = mop
            decision.events[CNT["READ_MISS"]] = request.partid
            self.accept(decision, request, "ACCEPT")
            self.count(MOP_NAME[mop["op"]])
            return decision
        mop.update({"mask": request.mask, "wdata": request.wdata})
        stash = getattr(request, "stash", 0)
        room = self.stash_occ[request.partid] < self.stash_quota[request.partid]
        full = request.mask == FULL_MASK
        if cam["lb_hit"]:
            mop.update({"op": MOP["MERGE_WRITE"], "lb": cam["lb_idx"]})
        elif full and (room or not stash):
            # a whole-line miss is installed, so it waits for a fill-queue entry
            if not levels["fq_ok"]:
                self.nack(decision, request, "NACK_MSHR")
                return decision
            mop.update({"op": MOP["ALLOC_LINE"], "stash": 1 if stash else 0})
            if stash:
                decision.stash_inc = request.partid
                self.stash_occ[request.partid] += 1
                self.count("stash_alloc")
        elif levels["wbb_ok"]:
            mop["op"] = MOP["WRITE_THRU"]
            if stash:
                decision.events[CNT["STASH_FALLBACK"]] = request.partid
                self.count("stash_fallback")
        else:
            self.nack(decision, request, "NACK_WBB")
            return decision
        decision.mop = mop
        decision.events[CNT["WRITE_MISS"]] = request.partid
        self.accept(decision, request, "ACCEPT")
        self.count(MOP_NAME[mop["op"]])
        return decision

    # Victim selection
    def choose_victim(self, set_index, partid, quota):
        """quota: per-PARTID flag lists as the T3 stage saw them.

        Returns (way or None, class name, aged RRPV list or None).
        """
        entries, rrpv = self.row(set_index)
        own = [way for way in range(WAYS) if entries[way].valid and entries[way].owner == partid]
        if quota["at_ceiling"][partid] or quota["alloc_blocked"][partid]:
            candidates, name = own, "own_at_ceiling"
        else:
            invalid = [way for way in range(WAYS) if not entries[way].valid]
            if invalid:
                return invalid[0], "invalid", None

            def evictable(flag, way):
                owner = entries[way].owner
                return quota[flag][owner] and not quota["evict_blocked"][owner]

            over_ceiling = [way for way in range(WAYS) if evictable("over_ceiling", way)]
            over_guarantee = [way for way in range(WAYS) if evictable("over_guarantee", way)]
            if over_ceiling:
                candidates, name = over_ceiling, "over_ceiling"
            elif over_guarantee:
                candidates, name = over_guarantee, "over_guarantee"
            else:
                candidates, name = own, "own_recycle"
        if not candidates:
            return None, name + "_bypass", None
        highest = max(rrpv[way] for way in candidates)
        victim = min(way for way in candidates if rrpv[way] == highest)
        aged = [min(3, value + 3 - highest) for value in rrpv]
        return victim, name, aged

    def fill(self, fill, quota):
        decision = Decision()
        geometry = self.geometry
        set_index = geometry.set_of(fill.line)
        self.check_row(set_index, decision, fill.line, fill.partid)
        entries, rrpv = self.row(set_index)
        assert self.lookup(fill.line) is None, "fill pass for a line already held"
        mop = {"op": MOP["FILL_DONE"], "lb": fill.lb, "wbb": fill.wbb, "installed": 0, "victim_dirty": 0,
               "rows": 0}
        decision.mop = mop
        dirty = fill.dirty or fill.merged
        full = fill.full or fill.merged_full
        if fill.err and not full:
            self.count("fill_error")
            decision.note = "error"
            return decision
        way, name, aged = self.choose_victim(set_index, fill.partid, quota)
        stash = getattr(fill, "stash", 0)
        if way is not None and self.fill_in_scope(fill.line, fill.partid, way):
            way, name = None, "maintenance"
        decision.note = name
        self.count("victim_" + name)
        if way is None:
            decision.events[CNT["BYPASS"]] = fill.partid
            if stash:
                decision.stash_dec = fill.partid
                self.stash_occ[fill.partid] -= 1
            return decision
        old = entries[way]
        self.unmark(decision, old, "STASH_UNREAD")
        if aged is not None:
            rrpv[:] = aged
        rrpv[way] = 2
        entries[way] = Entry(1, 1 if (dirty or (fill.err and full)) else 0, stash, fill.partid,
                             geometry.tag_of(fill.line))
        victim = {"victim_dirty": 1 if (old.valid and old.dirty) else 0}
        if victim["victim_dirty"]:
            victim["victim_line"] = geometry.line_of(old.tag, set_index)
            victim["victim_partid"] = old.owner
        mop.update({"installed": 1, "way": way})
        mop.update(victim)
        decision.dop = {"op": DOP["FILL"], "set": set_index, "way": way, "line": fill.line,
                        "partid": fill.partid, "lb": fill.lb, "wbb": fill.wbb}
        decision.dop.update(victim)
        decision.events[CNT["FILL"]] = fill.partid
        decision.occ_inc = fill.partid
        if old.valid:
            decision.events[CNT["EVICTED"]] = old.owner
            decision.occ_dec = old.owner
        return decision

    # Internal operations
    def stash_clear(self, line, way):
        """A stash-clear operation clears the mark only if the way still holds the line marked."""
        decision = Decision()
        set_index = self.geometry.set_of(line)
        self.check_row(set_index, decision, line, 0)
        entries, _ = self.row(set_index)
        entry = entries[way]
        if entry.valid and entry.tag == self.geometry.tag_of(line) and entry.stashed:
            self.unmark(decision, entry, "STASH_HIT")
            self.count("stash_clear_done")
        else:
            self.count("stash_clear_skipped")
        return decision

    def ecc_inval(self, operation):
        decision = Decision()
        set_index = self.geometry.set_of(operation.line)
        self.check_row(set_index, decision, operation.line, 0)
        entries, _ = self.row(set_index)
        entry = entries[operation.way]
        if entry.valid and not entry.dirty and entry.tag == self.geometry.tag_of(operation.line):
            decision.occ_dec = entry.owner
            self.unmark(decision, entry, "STASH_UNREAD")
            entries[operation.way] = Entry()
            self.count("ecc_inval_done")
        else:
            self.count("ecc_inval_skipped")
        if operation.respond:
            decision.rsp = (operation.write, operation.handle, RSP["RETRY"])
        return decision

    def maintenance(self, operation, levels, evict_blocked):
        """One maintenance operation on its set, as the unit interface lists them.

        levels: MSHR levels of the T4 cycle with wbb_ok and wbb_free.
        evict_blocked: downward slack flags per PARTID as T3 saw them.
        """
        decision = Decision()
        geometry = self.geometry
        set_index = geometry.set_of(operation.line)
        self.check_row(set_index, decision, operation.line, 0, internal=True)
        entries, rrpv = self.row(set_index)
        op = operation.op
        ways = []
        for way in range(WAYS):
            entry = entries[way]
            if op == IOP["RECLAIM"]:
                wanted = entry.valid and entry.owner == operation.partid
            elif way < operation.way:
                wanted = False
            elif op == IOP["CLEAN"]:
                wanted = self.way_in_scope(set_index, way, entry) and entry.dirty
            elif op in (IOP["INVAL"], IOP["CLEAN_INVAL"]):
                wanted = self.way_in_scope(set_index, way, entry)
            elif op == IOP["SCRUB"]:
                wanted = entry.valid
            else:
                wanted = False
            if wanted:
                ways.append(way)
        if not ways:
            decision.mt_rsp = (0, 0, None, 0)
            self.count("mt_nothing")
            return decision
        if op == IOP["RECLAIM"]:
            highest = max(rrpv[way] for way in ways)
            way = min(way for way in ways if rrpv[way] == highest)
        else:
            way = ways[0]
        entry = entries[way]
        line = geometry.line_of(entry.tag, set_index)
        reclaim = op == IOP["RECLAIM"]
        invalidate = op in (IOP["INVAL"], IOP["CLEAN_INVAL"]) or reclaim
        write_back = entry.dirty and op in (IOP["CLEAN"], IOP["CLEAN_INVAL"], IOP["RECLAIM"])
        if (write_back and not levels["wbb_ok"]) or (invalidate and evict_blocked[entry.owner]):
            decision.mt_rsp = (0, 0, None, 1)
            self.count("mt_retry")
            return decision
        more = 1 if (len(ways) > 1 and not reclaim) else 0
        decision.mt_rsp = (1, more, None if not more else (way + 1) % WAYS, 0)
        if op == IOP["SCRUB"]:
            decision.dop = {"op": DOP["SCRUB"], "set": set_index, "way": way, "line": line,
                            "partid": entry.owner, "clean": 0 if entry.dirty else 1}
            self.count("mt_scrub")
            return decision
        if write_back:
            decision.mop = {"op": MOP["EVICT"], "wbb": levels["wbb_free"], "victim_line": line,
                            "victim_partid": entry.owner}
            decision.dop = {"op": DOP["EVICT"], "set": set_index, "way": way, "wbb": levels["wbb_free"],
                            "victim_line": line, "victim_partid": entry.owner}
            self.count("mt_evict")
        if invalidate:
            decision.occ_dec = entry.owner
            self.unmark(decision, entry, "STASH_UNREAD")
            entries[way] = Entry()
            self.count("mt_inval")
        else:
            entry.dirty = 0
        return decision

    def scrub_inval(self, operation):
        """The data unit's invalidation after a scrub: like ECC_INVAL without a response."""
        operation.respond = False
        return self.ecc_inval(operation)

    def rmw_good(self, set_index, way):
        entries, _ = self.row(set_index)
        if entries[way].valid:
            entries[way].dirty = 1

    def rmw_bad(self, request, set_index, way):
        decision = Decision()
        self.check_row(set_index, decision, request.line, request.partid)
        entries, _ = self.row(set_index)
        if entries[way].valid:
            decision.occ_dec = entries[way].owner
            self.unmark(decision, entries[way], "STASH_UNREAD")
            entries[way] = Entry()
        self.refuse((1, request.slot), request.seq, retry=True)
        decision.rsp = (1, request.handle, RSP["RETRY"])
        self.count("rmw_bad")
        return decision

    # Memory image
    def image(self, set_index):
        """Expected tag codewords and RRPV row of a set."""
        entries, rrpv = self.row(set_index)
        tags = [codeword(entry.pack(self.geometry)) for entry in entries]
        return tags, list(rrpv)
