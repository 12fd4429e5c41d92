"""Reference model of the cache as software and the interconnect see it.

The model keeps the byte image through the ordering scoreboard, who may own
each line, the expected responses and the register state. It cannot predict
replacement, so ownership is checked as a set of possible owners per line.
"""

from dataclasses import dataclass, field

from . import axi
from .scoreboard import OrderingScoreboard
from .umon_model import MonitorModel
from .variant import LINE_BYTES, WAYS


@dataclass
class LineHistory:
    allocators: set = field(default_factory=set)
    accessors: set = field(default_factory=set)
    written: bool = False


@dataclass
class TagEntry:
    slice_index: int
    set_index: int
    way: int
    valid: bool
    dirty: bool
    stashed: bool
    owner: int
    tag: int


class OwnershipModel:
    """Possible owners per line and the occupancy bounds that follow."""

    def __init__(self, variant):
        self.variant = variant
        self.lines = [dict() for _ in range(variant.num_slices)]
        self.disturbed = [False] * variant.num_slices

    def reset(self):
        self.lines = [dict() for _ in range(self.variant.num_slices)]
        self.disturbed = [False] * self.variant.num_slices

    def _line(self, addr):
        slice_index = self.variant.slice_of(addr)
        return self.lines[slice_index].setdefault(addr // LINE_BYTES, LineHistory())

    def access(self, addr, partid, allocating, writes):
        history = self._line(addr)
        history.accessors.add(partid)
        if allocating:
            history.allocators.add(partid)
        if writes:
            history.written = True

    def disturb(self, slice_index):
        """Something the model cannot follow exactly happened (errors, bypass)."""
        self.disturbed[slice_index] = True

    def exact_occupancy(self, slice_index, config=None):
        """Per-PARTID line counts when no eviction can have happened, else None.
        A ceiling below the whole cache makes a PARTID replace its own lines early,
        so the counts are only exact with every ceiling at its reset value."""
        if self.disturbed[slice_index]:
            return None
        if config is not None and any(p["CEILING"] < config.total_lines for p in config.active):
            return None
        per_set = {}
        counts = {}
        for line, history in self.lines[slice_index].items():
            if not history.allocators:
                continue
            if len(history.allocators) != 1:
                return None
            set_index = line % self.variant.sets
            per_set[set_index] = per_set.get(set_index, 0) + 1
            if per_set[set_index] > WAYS:
                return None
            (owner,) = history.allocators
            counts[owner] = counts.get(owner, 0) + 1
        return counts

    def owner(self, slice_index, entry):
        """(line address, owning PARTID, problem or None) of a valid tag entry.

        The owner is the only PARTID that allocated the line. Where several did,
        the owner field decides, and it must be one of them."""
        line_addr = self.variant.line_address(slice_index, entry.set_index, entry.tag)
        history = self.lines[slice_index].get(line_addr // LINE_BYTES)
        where = f"slice {slice_index} set {entry.set_index} way {entry.way} line {line_addr:#x}"
        if history is None or not history.allocators:
            return line_addr, entry.owner, f"{where}: valid but never allocated"
        if len(history.allocators) == 1:
            (owner,) = history.allocators
            if entry.owner != owner:
                return line_addr, owner, f"{where}: owner field {entry.owner}, only PARTID {owner} " \
                                         f"allocated it"
            return line_addr, owner, None
        if entry.owner not in history.allocators:
            return line_addr, entry.owner, f"{where}: owner field {entry.owner} not among " \
                                           f"allocating PARTIDs {sorted(history.allocators)}"
        return line_addr, entry.owner, None

    def model_counts(self, slice_index, entries):
        """Valid lines per owning PARTID, the owner taken as the model gives it."""
        counts = {}
        for entry in entries:
            if entry.valid:
                _, owner, _ = self.owner(slice_index, entry)
                counts[owner] = counts.get(owner, 0) + 1
        return counts

    def check_tags(self, slice_index, entries):
        """Problems found in one slice's decoded tag entries, and owner counts."""
        problems = []
        counts = {}
        seen = {}
        for entry in entries:
            if not entry.valid:
                continue
            line_addr = self.variant.line_address(slice_index, entry.set_index, entry.tag)
            line = line_addr // LINE_BYTES
            where = f"slice {slice_index} set {entry.set_index} way {entry.way} line 0x{line_addr:x}"
            counts[entry.owner] = counts.get(entry.owner, 0) + 1
            key = (entry.set_index, entry.tag)
            if key in seen:
                problems.append(f"{where}: same tag also valid in way {seen[key]}")
            seen[key] = entry.way
            if self.variant.slice_of(line_addr) != slice_index:
                problems.append(f"{where}: valid line does not belong to this slice")
                continue
            history = self.lines[slice_index].get(line)
            if history is None or not history.allocators:
                problems.append(f"{where}: valid line was never allocated by any request")
                continue
            if entry.owner not in history.allocators:
                problems.append(f"{where}: owner {entry.owner} not among allocating PARTIDs "
                                f"{sorted(history.allocators)}")
            if entry.dirty and not history.written:
                problems.append(f"{where}: dirty line that no write reached")
        possible = {}
        for history in self.lines[slice_index].values():
            for partid in history.allocators:
                possible[partid] = possible.get(partid, 0) + 1
        for partid, count in counts.items():
            if count > possible.get(partid, 0):
                problems.append(f"slice {slice_index}: PARTID {partid} owns {count} lines "
                                f"but allocated at most {possible.get(partid, 0)}")
        return problems, counts


# With the occupancy ring a view is the slice's own count plus the others' last
# published counts. Without it, the own count scaled to the whole cache.
RING_BUILT = True


def view_settle_cycles(variant):
    """Quiet cycles after which every VIEW is exact."""
    return (variant.num_partids + 2) * variant.num_slices if RING_BUILT else 0


def expected_view(variant, occupancy, slice_index, partid):
    """VIEW of one slice at a quiet point, from every slice's OCCUPANCY."""
    if RING_BUILT:
        return sum(counts.get(partid, 0) for counts in occupancy)
    return occupancy[slice_index].get(partid, 0) * variant.num_slices


COUNTERS = ("OCCUPANCY", "READ_HIT", "READ_MISS", "WRITE_HIT", "WRITE_MISS", "FILL", "BYPASS",
            "WRITEBACK", "NACK", "EVICTED", "STASH_HIT", "STASH_UNREAD", "STASH_FALLBACK")


@dataclass
class Way:
    valid: bool = False
    dirty: bool = False
    owner: int = 0
    tag: int = 0
    rrpv: int = 0
    stashed: bool = False


# MAINT_CMD encodings
OP_CLEAN = 1
OP_INVAL = 2
OP_CLEAN_INVAL = 3
SCOPE_ALL = 0
SCOPE_RANGE = 1
SCOPE_PARTID = 2
SCOPE_WAY = 3


@dataclass(frozen=True)
class MaintCommand:
    """One maintenance command as latched at its GO. lo and hi are byte addresses."""
    op: int
    scope: int
    partid: int = 0
    way: int = 0
    lo: int = 0
    hi: int = 0

    @property
    def cleans(self):
        return self.op in (OP_CLEAN, OP_CLEAN_INVAL)

    @property
    def invalidates(self):
        return self.op in (OP_INVAL, OP_CLEAN_INVAL)

    def cmd_word(self, regs):
        return ((self.op << regs.MAINT_OP_LSB) | (self.scope << regs.MAINT_SCOPE_LSB)
                | (self.partid << regs.MAINT_PARTID_LSB) | (self.way << regs.MAINT_WAY_LSB))

    def covers_line(self, variant, line_addr, way=None, owner=None):
        """Whether a valid line is in scope. way and owner matter only for their scopes."""
        if self.scope == SCOPE_ALL:
            return True
        if self.scope == SCOPE_RANGE:
            return self.lo >> 6 <= line_addr >> 6 <= self.hi >> 6
        if self.scope == SCOPE_PARTID:
            return self.partid < variant.num_partids and owner == self.partid
        return way == self.way

    def walk_bound(self, variant, acted):
        """Cycles from GO to MAINT_DONE without other traffic, acted being the lines
        written back or invalidated in the slice that acts on most lines."""
        return 16 * variant.sets + 16 * acted


def reclaim_bound(variant, lines):
    """Cycles from the apply to the end of a forced reclaim of lines, without traffic."""
    return 16 * variant.sets + 16 * lines


def scrub_pass_bound(variant, interval):
    return variant.sets * max(interval, 128)


class ExactSlice:
    """Replacement and counters of one slice, exact while it sees one request at a time.

    Decisions follow the victim rules of the specification with the quota view of
    this release (local count times NUM_SLICES). Any concurrency, error injection or
    other event it does not model turns it off for the rest of the test.
    """

    def __init__(self, variant, config, index, peers=None):
        self.variant = variant
        self.config = config
        self.index = index
        self.peers = peers if peers is not None else [self]
        self.sets = {}
        self.local = {}
        self.counters = {}
        self.writebacks = []
        self.enabled = True
        self.touched = False
        self.reason = ""

    def disable(self, reason):
        if self.enabled:
            self.enabled = False
            self.reason = reason

    def ways(self, set_index):
        return self.sets.setdefault(set_index, [Way() for _ in range(WAYS)])

    def count(self, partid, name, amount=1):
        key = (partid, name)
        self.counters[key] = self.counters.get(key, 0) + amount

    def counter(self, partid, name):
        if name == "OCCUPANCY":
            return self.local.get(partid, 0)
        return self.counters.get((partid, name), 0)

    def _others(self, partid):
        """The other slices' counts of a PARTID, as the ring has published them.
        One request at a time leaves the ring time to publish every change, and
        never uses the slack. None when a slice the model no longer follows may
        hold lines of the PARTID."""
        total = 0
        for peer in self.peers:
            if peer is self:
                continue
            if not peer.enabled and peer.touched:
                return None
            total += peer.local.get(partid, 0)
        return total

    def _flags(self, partid):
        """(at ceiling, over ceiling, over guarantee), each with the two-line margin
        that covers the flags trailing the decisions."""
        cfg = self.config.active[partid]
        local = self.local.get(partid, 0)
        slices = self.variant.num_slices
        margin = 8 * (slices - 1)
        view = local * slices
        if RING_BUILT:
            others = self._others(partid)
            if others is None:
                self.disable("quota view depends on a slice the model no longer follows")
                others = 0
            view = local + others
        scale = 1 if RING_BUILT else slices
        over_guarantee = view - 2 * scale > cfg["GUARANTEE"] + margin
        over_ceiling = view - 2 * scale > cfg["CEILING"]
        if RING_BUILT:
            over_ceiling = over_ceiling and over_guarantee
        return view + 2 * scale >= cfg["CEILING"], over_ceiling, over_guarantee

    def _victim(self, ways, requester):
        at_ceiling = self._flags(requester)[0]
        own = [k for k, w in enumerate(ways) if w.valid and w.owner == requester]
        if at_ceiling:
            candidates = own
        else:
            candidates = [k for k, w in enumerate(ways) if not w.valid]
            if candidates:
                return candidates[0]
            over_ceiling = [k for k, w in enumerate(ways) if self._flags(w.owner)[1]]
            over_guarantee = [k for k, w in enumerate(ways) if self._flags(w.owner)[2]]
            candidates = over_ceiling or over_guarantee or own
        if not candidates:
            return None
        highest = max(ways[k].rrpv for k in candidates)
        for w in ways:
            w.rrpv = min(3, w.rrpv + 3 - highest)
        return min(k for k in candidates if ways[k].rrpv == 3)

    def _lookup(self, addr):
        v = self.variant
        ways = self.ways(v.set_of(addr))
        tag = v.tag_of(addr)
        for k, w in enumerate(ways):
            if w.valid and w.tag == tag:
                return ways, k
        return ways, None

    def _leave(self, w, set_index):
        """A valid line leaves the cache: counts and the mark go with it."""
        self.local[w.owner] -= 1
        if w.stashed:
            self.count(w.owner, "STASH_UNREAD")
        if w.dirty:
            self.count(w.owner, "WRITEBACK")
            self.writebacks.append(self.variant.line_address(self.index, set_index, w.tag))

    def _fill(self, ways, addr, requester, dirty, stashed=False):
        victim = self._victim(ways, requester)
        if victim is None:
            self.count(requester, "BYPASS")
            if dirty:
                self.count(requester, "WRITEBACK")
            return False
        w = ways[victim]
        if w.valid:
            self.count(w.owner, "EVICTED")
            self._leave(w, self.variant.set_of(addr))
        ways[victim] = Way(True, dirty, requester, self.variant.tag_of(addr), 2, stashed)
        self.local[requester] = self.local.get(requester, 0) + 1
        self.count(requester, "FILL")
        return True

    def stash_occupancy(self, partid):
        return sum(1 for ways in self.sets.values() for w in ways
                   if w.valid and w.stashed and w.owner == partid)

    def read(self, addr, partid):
        self.touched = True
        ways, hit = self._lookup(addr)
        if hit is not None:
            ways[hit].rrpv = 0
            self.count(partid, "READ_HIT")
            if ways[hit].stashed:
                self.count(ways[hit].owner, "STASH_HIT")
                ways[hit].stashed = False
            return True
        self.count(partid, "READ_MISS")
        self._fill(ways, addr, partid, dirty=False)
        return False

    def write(self, addr, partid, full_line, any_strobe=True, stash=False):
        self.touched = True
        ways, hit = self._lookup(addr)
        if hit is not None:
            ways[hit].rrpv = 0
            if any_strobe:
                ways[hit].dirty = True
            self.count(partid, "WRITE_HIT")
            return True
        self.count(partid, "WRITE_MISS")
        if stash and full_line:
            quota = self.config.active[partid]["STASH_QUOTA"]
            if self.stash_occupancy(partid) < quota:
                self._fill(ways, addr, partid, dirty=True, stashed=True)
            else:
                self.count(partid, "STASH_FALLBACK")
                self.count(partid, "WRITEBACK")
        elif full_line:
            self._fill(ways, addr, partid, dirty=True)
        elif any_strobe:
            if stash:
                self.count(partid, "STASH_FALLBACK")
            self.count(partid, "WRITEBACK")
        return False

    def maintain(self, command):
        """A whole maintenance walk with no traffic beside it. Returns the lines
        written to memory."""
        written = []
        for set_index in sorted(self.sets):
            for k, w in enumerate(self.sets[set_index]):
                if not w.valid:
                    continue
                line_addr = self.variant.line_address(self.index, set_index, w.tag)
                if not command.covers_line(self.variant, line_addr, k, w.owner):
                    continue
                if w.dirty and command.cleans:
                    self.count(w.owner, "WRITEBACK")
                    self.count(w.owner, "UNREGULATED")
                    written.append(line_addr)
                    w.dirty = False
                if command.invalidates:
                    self.local[w.owner] -= 1
                    if w.stashed:
                        self.count(w.owner, "STASH_UNREAD")
                    self.sets[set_index][k] = Way()
        return written

    def reclaim(self, partid, lines):
        """Forced reclaim of lines of one PARTID in this slice alone: one line a set
        per visit, in set order, the highest RRPV and then the lowest way. Returns
        the lines written to memory and the lines evicted."""
        written = []
        evicted = []
        while len(evicted) < lines:
            progress = False
            for set_index in sorted(self.sets):
                if len(evicted) >= lines:
                    break
                ways = self.sets[set_index]
                own = [k for k, w in enumerate(ways) if w.valid and w.owner == partid]
                if not own:
                    continue
                highest = max(ways[k].rrpv for k in own)
                victim = min(k for k in own if ways[k].rrpv == highest)
                w = ways[victim]
                line_addr = self.variant.line_address(self.index, set_index, w.tag)
                self.local[partid] -= 1
                if w.stashed:
                    self.count(partid, "STASH_UNREAD")
                if w.dirty:
                    self.count(partid, "WRITEBACK")
                    self.count(partid, "UNREGULATED")
                    written.append(line_addr)
                evicted.append(line_addr)
                ways[victim] = Way()
                progress = True
            if not progress:
                break
        return written, evicted

    def entries(self):
        """Expected valid tag entries as (set, way) -> (dirty, owner, tag)."""
        result = {}
        for set_index, ways in self.sets.items():
            for k, w in enumerate(ways):
                if w.valid:
                    result[(set_index, k)] = (w.dirty, w.owner, w.tag)
        return result

    def marks(self):
        """(set, way) of every valid line marked stashed."""
        return {(set_index, k) for set_index, ways in self.sets.items()
                for k, w in enumerate(ways) if w.valid and w.stashed}


class ConfigModel:
    """Shadow and active PART_CFG with the COMMIT checks."""

    FIELDS = ("GUARANTEE", "CEILING", "MSHR", "FILL_BW", "WB_BW", "STASH_QUOTA", "WEIGHT",
              "OUTSTANDING")
    MASKS = {"GUARANTEE": 0x0007FFFF, "CEILING": 0x0007FFFF, "MSHR": 0x00007F7F,
             "FILL_BW": 0x80FFFFFF, "WB_BW": 0x80FFFFFF, "STASH_QUOTA": 0x0000FFFF,
             "WEIGHT": 0x000000FF, "OUTSTANDING": 0x003F00FF}

    def __init__(self, variant, regs):
        self.variant = variant
        self.regs = regs
        self.reset()

    @property
    def total_lines(self):
        return self.variant.total_lines

    def reset_value(self, field_name):
        r = self.regs
        values = {
            "GUARANTEE": 0,
            "CEILING": self.total_lines,
            "MSHR": r.PART_MSHR_RESET,
            "FILL_BW": r.PART_BW_RESET,
            "WB_BW": r.PART_BW_RESET,
            "STASH_QUOTA": 0,
            "WEIGHT": r.PART_WEIGHT_RESET,
            "OUTSTANDING": r.PART_OUTSTANDING_RESET,
        }
        return values[field_name]

    def reset(self):
        self.shadow = [{f: self.reset_value(f) for f in self.FIELDS}
                       for _ in range(self.variant.num_partids)]
        self.active = [dict(p) for p in self.shadow]
        self.pending = False
        self.incoming = None

    def write(self, partid, field_name, value, strobe=0xF):
        """Apply an APB write to a shadow field, honouring PSTRB."""
        lanes = sum(0xFF << (8 * k) for k in range(4) if (strobe >> k) & 1)
        old = self.shadow[partid][field_name]
        merged = (old & ~lanes) | (value & lanes)
        self.shadow[partid][field_name] = merged & self.MASKS[field_name]

    def check(self):
        """(reason bits, first failing PARTID) for a GO now; (0, None) when accepted."""
        r = self.regs
        reasons = 0
        first = None
        reserve_sum = 0
        guarantee_sum = 0
        for partid, cfg in enumerate(self.shadow):
            failed = 0
            reserve = cfg["MSHR"] & 0x7F
            cap = (cfg["MSHR"] >> 8) & 0x7F
            reserve_sum += reserve
            guarantee_sum += cfg["GUARANTEE"]
            if reserve_sum >= 64:
                failed |= r.COMMIT_ERR_RES_SUM
            if reserve > cap:
                failed |= r.COMMIT_ERR_RES_CAP
            if cap == 0 or cap > 64:
                failed |= r.COMMIT_ERR_CAP_RANGE
            if cfg["GUARANTEE"] > cfg["CEILING"]:
                failed |= r.COMMIT_ERR_GUAR_CEIL
            if guarantee_sum > self.total_lines:
                failed |= r.COMMIT_ERR_GUAR_SUM
            if cfg["CEILING"] > self.total_lines:
                failed |= r.COMMIT_ERR_CEIL_RANGE
            reads = cfg["OUTSTANDING"] & 0xFF
            writes = (cfg["OUTSTANDING"] >> 16) & 0x3F
            if reads == 0 or reads > 128 or writes == 0 or writes > 32:
                failed |= r.COMMIT_ERR_OUTSTANDING
            for field_name in ("FILL_BW", "WB_BW"):
                value = cfg[field_name]
                if not value & r.PART_BW_UNLIMITED and (value & 0xFFFF == 0 or (value >> 16) & 0xFF == 0):
                    failed |= r.COMMIT_ERR_BW_RANGE
            if failed and first is None:
                first = partid
            reasons |= failed
        return reasons, first

    def expected_commit_status(self):
        """COMMIT value once PENDING has cleared after a GO, and whether it was accepted."""
        r = self.regs
        reasons, first = self.check()
        if reasons:
            return r.COMMIT_REJECTED | reasons | (first << r.COMMIT_ERR_PARTID_LSB), False
        return r.COMMIT_APPLIED, True

    def go(self):
        """An accepted GO: until the apply is seen, either copy may be in force."""
        self.incoming = [dict(p) for p in self.shadow]

    def apply(self):
        self.active = [dict(p) for p in self.shadow]
        self.pending = False
        self.incoming = None

    def in_force(self, partid, field_name):
        """(lowest, highest) value of a field that may govern decisions now."""
        values = [self.active[partid][field_name]]
        if self.incoming is not None:
            values.append(self.incoming[partid][field_name])
        return min(values), max(values)


class LlcModel:
    """Everything the top-level checks compare against."""

    def __init__(self, variant, regs, initial):
        self.variant = variant
        self.regs = regs
        self.scoreboard = OrderingScoreboard(initial)
        self.ownership = OwnershipModel(variant)
        self.config = ConfigModel(variant, regs)
        self.exact = []
        self.exact.extend(ExactSlice(variant, self.config, i, self.exact) for i in range(variant.num_slices))
        self.monitors = MonitorModel(variant)
        self.read_error_lines = {}
        self.write_error_lines = {}
        self.partid_errors = 0
        self.tracker = OccupancyTracker(variant, self.ownership, self.config)

    # Request decoding
    def partid_of(self, user):
        partid = user & 0x1F
        if partid >= self.variant.num_partids:
            return 0, True
        return partid, False

    @staticmethod
    def stash_of(user):
        return bool((user >> 5) & 1)

    def protocol_error(self, txn):
        return axi.error_burst(txn.addr, txn.length, txn.size, txn.burst,
                               self.variant.beat_bytes, LINE_BYTES)

    # Expectations
    def expected_read_resps(self, txn):
        if self.protocol_error(txn):
            return {axi.SLVERR}
        line = txn.addr // LINE_BYTES
        if line in self.read_error_lines:
            return set(self.read_error_lines[line])
        return {axi.OKAY}

    def expected_write_resps(self, txn):
        if self.protocol_error(txn):
            return {axi.SLVERR}
        line = txn.addr // LINE_BYTES
        if line in self.write_error_lines:
            return set(self.write_error_lines[line])
        return {axi.OKAY}

    def expect_read_error(self, addr, resps=(axi.SLVERR,)):
        self.read_error_lines[addr // LINE_BYTES] = set(resps)

    def expect_write_error(self, addr, resps=(axi.SLVERR,)):
        self.write_error_lines[addr // LINE_BYTES] = set(resps)

    def clear_expectation(self, addr):
        self.read_error_lines.pop(addr // LINE_BYTES, None)
        self.write_error_lines.pop(addr // LINE_BYTES, None)

    # Observations
    def on_read_request(self, txn, concurrent=False):
        partid, error = self.partid_of(txn.user)
        self.partid_errors += error
        if self.protocol_error(txn):
            return
        self.ownership.access(txn.addr, partid, allocating=True, writes=False)
        self.monitors.access(txn.port, txn.addr, partid)
        exact = self.exact[txn.port]
        exact.touched = True
        if concurrent:
            exact.disable("concurrent requests")
        if exact.enabled:
            exact.read(txn.addr, partid)

    def on_write_request(self, txn, concurrent=False):
        partid, error = self.partid_of(txn.user)
        self.partid_errors += error
        if self.protocol_error(txn):
            return
        self.ownership.access(txn.addr, partid, allocating=txn.full_line(), writes=bool(txn.data))
        if txn.full_line() and self.stash_of(txn.user):
            # installed or sent to memory, as the stash occupancy stands
            self.ownership.disturb(txn.port)
        self.monitors.access(txn.port, txn.addr, partid)
        exact = self.exact[txn.port]
        exact.touched = True
        if concurrent:
            exact.disable("concurrent requests")
        if exact.enabled:
            exact.write(txn.addr, partid, txn.full_line(), bool(txn.data), self.stash_of(txn.user))

    def disturb(self, slice_index, reason):
        """An event the exact model does not follow (error injection, reset in traffic)."""
        self.ownership.disturb(slice_index)
        self.exact[slice_index].disable(reason)

    def on_reset(self, snapshot):
        self.scoreboard.rebase(snapshot)
        self.ownership.reset()
        self.config.reset()
        self.exact = []
        self.exact.extend(ExactSlice(self.variant, self.config, i, self.exact)
                          for i in range(self.variant.num_slices))
        self.tracker = OccupancyTracker(self.variant, self.ownership, self.config)
        self.monitors = MonitorModel(self.variant)
        self.read_error_lines = {}
        self.write_error_lines = {}


class OccupancyTracker:
    """Whole-cache occupancy per PARTID from the lines present in the tag rows.

    The bench hands it tag rows it has just read. Which PARTID a valid line
    belongs to is the model's answer: the only PARTID that allocated the line,
    or, where several did, the owner field once it is checked to be one of
    them. Every sample is checked against the ceiling and guarantee in force.
    """

    def __init__(self, variant, ownership, config):
        self.variant = variant
        self.ownership = ownership
        self.config = config
        self.limit = 8 * variant.num_slices
        self.rows = {}
        self.raw = {}
        self.totals = {}
        self.slice_totals = [dict() for _ in range(variant.num_slices)]
        self.worst = {}
        self.worst_cycle = {}
        self.peak = {}
        self.cut_level = {}
        self.evictions = 0
        self.guarded_evictions = 0
        self.samples = 0
        self.problems = []

    def problem(self, text):
        if len(self.problems) < 50:
            self.problems.append(text)

    def owner(self, slice_index, entry):
        line_addr, owner, problem = self.ownership.owner(slice_index, entry)
        if problem:
            self.problem(problem)
        return line_addr, owner

    def _add(self, slice_index, partid, amount):
        self.totals[partid] = self.totals.get(partid, 0) + amount
        counts = self.slice_totals[slice_index]
        counts[partid] = counts.get(partid, 0) + amount

    def update(self, slice_index, set_index, raw, entries, cycle):
        """Take one tag row. Returns the evictions of one PARTID's line by another's."""
        key = (slice_index, set_index)
        if self.raw.get(key) == raw:
            return []
        self.raw[key] = raw
        old = self.rows.get(key, [None] * len(entries))
        new = []
        for entry in entries:
            new.append(self.owner(slice_index, entry) if entry.valid else None)
        evictions = []
        for way, (before, after) in enumerate(zip(old, new)):
            if before == after:
                continue
            if before is not None:
                self._add(slice_index, before[1], -1)
            if after is not None:
                self._add(slice_index, after[1], 1)
            if before is not None and after is not None and before[1] != after[1]:
                evictions.append((before[1], after[1], before[0], way))
        self.rows[key] = new
        return evictions

    def rows_of(self, partids):
        """Every sampled row holding a line of one of partids."""
        if not partids:
            return []
        return [key for key, row in self.rows.items()
                if any(line is not None and line[1] in partids for line in row)]

    def check(self, cycle, evictions, ceilings=True):
        """Ceiling and guarantee checks on the state after one whole sample."""
        self.samples += 1
        if ceilings:
            self.check_ceilings(cycle)

        # Every line taken in the sample counts as taken before the others are
        # judged, as the specification counts other slices' fills of one cycle.
        # No margin is allowed, because the over guarantee flag already takes
        # the ring's lag off the view and the rule holds on the true count.
        for victim, taker, line_addr, way in evictions:
            self.evictions += 1
            guarantee, _ = self.config.in_force(victim, "GUARANTEE")
            if guarantee:
                self.guarded_evictions += 1
            total = self.totals.get(victim, 0)
            if total < guarantee:
                self.problem(f"cycle {cycle}: PARTID {taker} took line {line_addr:#x} (way {way}) "
                             f"of PARTID {victim}, leaving it {total} lines against a guarantee "
                             f"of {guarantee}")

    def check_ceilings(self, cycle):
        for partid, total in self.totals.items():
            low, high = self.config.in_force(partid, "CEILING")
            self.peak[partid] = max(self.peak.get(partid, 0), total)
            over = total - high
            if over > self.worst.get(partid, -(1 << 30)):
                self.worst[partid] = over
                self.worst_cycle[partid] = cycle
            # A forced reclaim window lasts while the PARTID is above its ceiling.
            if partid in self.cut_level and total <= high:
                del self.cut_level[partid]
            allowed = max(high + self.limit, self.cut_level.get(partid, 0))
            if total > allowed:
                self.problem(f"cycle {cycle}: PARTID {partid} holds {total} lines, ceiling {high}, "
                             f"at most {allowed} allowed")

    def ceiling_lowered(self, partid):
        """A ceiling cut below the occupancy starts a forced reclaim. Until the PARTID
        is back at or under its ceiling, it may grow by at most MARGIN lines above
        its occupancy at the apply."""
        margin = 8 * (self.variant.num_slices - 1)
        total = self.totals.get(partid, 0)
        self.cut_level[partid] = max(self.cut_level.get(partid, 0), total + margin)

    def report(self):
        """Worst overshoot per PARTID as text lines."""
        lines = []
        for partid in sorted(self.worst):
            _, ceiling = self.config.in_force(partid, "CEILING")
            if ceiling >= self.variant.total_lines:
                continue
            lines.append(f"PARTID {partid}: ceiling {ceiling}, peak {self.peak[partid]} lines, worst "
                         f"overshoot {self.worst[partid]} at cycle {self.worst_cycle[partid]} "
                         f"(limit {self.limit})")
        return lines
