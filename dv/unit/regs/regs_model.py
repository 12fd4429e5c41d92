"""Register block model for the register unit tests."""

from model.regmap import RegisterMap

ID_VALUE = 0x424C4C01
NUM_MONITORS = 8
NUM_COUNTERS = 16
VIEW_COUNTER = 13
MSHRS = 64
READ_LIMIT = 128
WRITE_LIMIT = 32
ERRLOG_DEPTH = 16

ACT_WIDTHS = {
    "act_guarantee": 19,
    "act_ceiling": 19,
    "act_mshr_reserve": 7,
    "act_mshr_cap": 7,
    "act_fill_bw": 32,
    "act_wb_bw": 32,
    "act_stash_quota": 16,
    "act_weight": 8,
    "act_read_cap": 8,
    "act_write_cap": 6,
}

PART_REGS = ("GUARANTEE", "CEILING", "MSHR", "FILL_BW", "WB_BW", "STASH_QUOTA", "WEIGHT", "OUTSTANDING")


def mask(width, lsb=0):
    return ((1 << width) - 1) << lsb


def lane_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


# MAINT_CMD fields: OP [1:0], SCOPE [3:2], PARTID [12:8], WAY [19:16]
MAINT_CMD_MASK = mask(2) | mask(2, 2) | mask(5, 8) | mask(4, 16)


class Variant:
    """Build parameters and the values derived from them."""

    def __init__(self, num_slices, set_w, data_w, partid_w, has_pctl):
        self.num_slices = num_slices
        self.set_w = set_w
        self.data_w = data_w
        self.partid_w = partid_w
        self.has_pctl = has_pctl
        self.num_partids = 1 << partid_w
        self.total_lines = num_slices * (1 << set_w) * 16
        self.words_beat = data_w // 64
        self.name = "srv" if num_slices == 8 else "edge"


class RegsModel:
    """Expected register contents, written from the interface specification.

    Addresses and bit positions come from the C header. Field widths, reset
    values and rules come from the specification, so a header that disagrees
    with either makes the tests fail.
    """

    def __init__(self, variant, header=None):
        self.v = variant
        self.h = header or RegisterMap()
        h = self.h
        self.part_masks = {
            "GUARANTEE": mask(19),
            "CEILING": mask(19),
            "MSHR": mask(7, h.PART_MSHR_RESERVE_LSB) | mask(7, h.PART_MSHR_CAP_LSB),
            "FILL_BW": mask(16, h.PART_BW_RATE_LSB) | mask(8, h.PART_BW_BURST_LSB) | h.PART_BW_UNLIMITED,
            "WB_BW": mask(16, h.PART_BW_RATE_LSB) | mask(8, h.PART_BW_BURST_LSB) | h.PART_BW_UNLIMITED,
            "STASH_QUOTA": mask(16),
            "WEIGHT": mask(8),
            "OUTSTANDING": mask(8, h.PART_OUT_READ_LSB) | mask(6, h.PART_OUT_WRITE_LSB),
        }
        bw_reset = 16 << h.PART_BW_BURST_LSB | h.PART_BW_UNLIMITED
        self.part_reset = {
            "GUARANTEE": 0,
            "CEILING": variant.total_lines,
            "MSHR": 64 << h.PART_MSHR_CAP_LSB,
            "FILL_BW": bw_reset,
            "WB_BW": bw_reset,
            "STASH_QUOTA": 0,
            "WEIGHT": 1,
            "OUTSTANDING": READ_LIMIT << h.PART_OUT_READ_LSB | WRITE_LIMIT << h.PART_OUT_WRITE_LSB,
        }
        self.umon_mask = mask(5, h.UMON_BIND_PARTID_LSB) | h.UMON_BIND_ENABLE
        self.irq_mask = (
            h.IRQ_ERRLOG | h.IRQ_MAINT_DONE | h.IRQ_COMMIT_REJ | h.IRQ_PARTID_ERR | h.IRQ_LOG_OVF
        )
        if variant.has_pctl:
            self.irq_mask |= h.IRQ_PCTL_DONE
        self.reset()

    # Expected constants
    def config_value(self):
        h, v = self.h, self.v
        return (
            v.num_slices << h.CONFIG_SLICES_LSB
            | v.num_partids << h.CONFIG_PARTIDS_LSB
            | v.set_w << h.CONFIG_SET_BITS_LSB
            | v.words_beat << h.CONFIG_WORDS_LSB
            | v.has_pctl << h.CONFIG_PCTL_BIT
        )

    def header_constants(self):
        """Constants the header states, against the values the specification gives."""
        h, v = self.h, self.v
        config = h.CONFIG_SRV_VALUE if v.name == "srv" else h.CONFIG_EDGE_VALUE
        lines = h.SRV_TOTAL_LINES if v.name == "srv" else h.EDGE_TOTAL_LINES
        return [
            ("ID_VALUE", h.ID_VALUE, ID_VALUE),
            ("CONFIG value", config, self.config_value()),
            ("total lines", lines, v.total_lines),
            ("EPOCH_LEN reset", h.EPOCH_LEN_RESET, 1 << 20),
            ("PART_MSHR_RESET", h.PART_MSHR_RESET, self.part_reset["MSHR"]),
            ("PART_BW_RESET", h.PART_BW_RESET, self.part_reset["FILL_BW"]),
            ("PART_WEIGHT_RESET", h.PART_WEIGHT_RESET, self.part_reset["WEIGHT"]),
            ("PART_OUTSTANDING_RESET", h.PART_OUTSTANDING_RESET, self.part_reset["OUTSTANDING"]),
        ]

    # State
    def reset(self):
        np = self.v.num_partids
        self.epoch_len = 1 << 20
        self.shadow = [dict(self.part_reset) for _ in range(np)]
        self.active = [dict(self.part_reset) for _ in range(np)]
        self.umon = [0] * NUM_MONITORS
        self.umon_active = [0] * NUM_MONITORS
        self.irq_enable = 0
        self.irq_status = 0
        self.commit = 0
        self.errlog = []
        self.overflow = False
        self.partid_err_count = 0
        self.inst_count = [0] * np
        self.counters = [[[0] * NUM_COUNTERS for _ in range(np)] for _ in range(self.v.num_slices)]
        self.slice_status = [0] * self.v.num_slices
        self.maint = {"cmd": 0, "lo": 0, "lo_hi": 0, "end": 0, "end_hi": 0}
        self.maint_busy = False
        self.maint_done = False
        self.maint_run = None
        self.maint_slices_done = set()
        self.maint_reclaim = [0] * self.v.num_slices
        self.scrub_interval = 0

    def maint_slice_done(self, slice_index):
        """A slice's done pulse. The last one of a command raises MAINT_DONE."""
        if not self.maint_busy:
            return False
        self.maint_slices_done.add(slice_index)
        if len(self.maint_slices_done) == self.v.num_slices:
            self.maint_busy = False
            self.maint_done = True
            self.irq_status |= self.h.IRQ_MAINT_DONE
            return True
        return False

    @property
    def pending(self):
        return bool(self.commit & self.h.COMMIT_PENDING)

    # Addresses
    def part_addr(self, partid, name, active=False):
        h = self.h
        base = h.PART_ACTIVE_BASE if active else h.PART_CFG_BASE
        return base + partid * h.PART_STRIDE + getattr(h, "PART_" + name)

    def umon_addr(self, monitor, active=False):
        h = self.h
        base = h.UMON_BIND_ACTIVE_BASE if active else h.UMON_BIND_BASE
        return base + monitor * h.UMON_STRIDE

    def counter_addr(self, slice_index, partid, counter):
        h = self.h
        return h.SLICE_BASE + slice_index * h.SLICE_STRIDE + partid * h.SLICE_CNT_PART_STRIDE + counter * h.SLICE_CNT_STRIDE

    def slice_status_addr(self, slice_index):
        return self.h.SLICE_BASE + slice_index * self.h.SLICE_STRIDE + self.h.SLICE_STATUS

    def snapshot_addr(self, slice_index, monitor, offset):
        h = self.h
        return h.SLICE_BASE + slice_index * h.SLICE_STRIDE + h.SLICE_UMON_BASE + monitor * h.SLICE_UMON_STRIDE + offset

    def inst_addr(self, partid):
        return self.h.INST_COUNT_BASE + partid * self.h.INST_COUNT_STRIDE

    def decode(self, addr):
        """Register at a byte address as a tuple, or None when not in the map."""
        h, v = self.h, self.v
        if addr & 3:
            return None
        globals_ = {
            h.ID: ("ID",),
            h.CONFIG: ("CONFIG",),
            h.STATUS: ("STATUS",),
            h.EPOCH_LEN: ("EPOCH_LEN",),
            h.EPOCH_COUNT: ("EPOCH_COUNT",),
            h.COMMIT: ("COMMIT",),
            h.MAINT_CMD: ("MAINT_CMD",),
            h.MAINT_ADDR_LO: ("MAINT_ADDR", "lo"),
            h.MAINT_ADDR_HI: ("MAINT_ADDR", "lo_hi"),
            h.MAINT_END_LO: ("MAINT_ADDR", "end"),
            h.MAINT_END_HI: ("MAINT_ADDR", "end_hi"),
            h.MAINT_STATUS: ("MAINT_STATUS",),
            h.IRQ_STATUS: ("IRQ_STATUS",),
            h.IRQ_ENABLE: ("IRQ_ENABLE",),
            h.ERRLOG_STATUS: ("ERRLOG_STATUS",),
            h.ERRLOG_INFO: ("ERRLOG_INFO",),
            h.ERRLOG_ADDR_LO: ("ERRLOG_ADDR_LO",),
            h.ERRLOG_ADDR_HI: ("ERRLOG_ADDR_HI",),
            h.ERRLOG_POP: ("ERRLOG_POP",),
            h.PARTID_ERR_COUNT: ("PARTID_ERR_COUNT",),
            h.SCRUB_INTERVAL: ("SCRUB_INTERVAL",),
        }
        if addr in globals_:
            return globals_[addr]
        if v.has_pctl and h.PCTL_CTRL <= addr < h.PCTL_CTRL + 0x200 and addr % 4 == 0:
            # Forwarded to the controller port, which the harness answers with 0 and no error
            return ("PCTL_RW",)
        for base, name in ((h.UMON_BIND_BASE, "UMON_BIND"), (h.UMON_BIND_ACTIVE_BASE, "UMON_BIND_ACTIVE")):
            index, rest = divmod(addr - base, h.UMON_STRIDE)
            if addr >= base and rest == 0 and index < NUM_MONITORS:
                return (name, index)
        index, rest = divmod(addr - h.INST_COUNT_BASE, h.INST_COUNT_STRIDE)
        if addr >= h.INST_COUNT_BASE and rest == 0 and index < v.num_partids:
            return ("INST_COUNT", index)
        offsets = {getattr(h, "PART_" + name): name for name in PART_REGS}
        for base, name in ((h.PART_CFG_BASE, "PART_CFG"), (h.PART_ACTIVE_BASE, "PART_ACTIVE")):
            partid, offset = divmod(addr - base, h.PART_STRIDE)
            if addr >= base and partid < v.num_partids and offset in offsets:
                return (name, partid, offsets[offset])
        slice_index, offset = divmod(addr - h.SLICE_BASE, h.SLICE_STRIDE)
        if addr >= h.SLICE_BASE and slice_index < v.num_slices:
            partid, rest = divmod(offset, h.SLICE_CNT_PART_STRIDE)
            counter, word = divmod(rest, h.SLICE_CNT_STRIDE)
            if partid < v.num_partids and word == 0 and counter < NUM_COUNTERS:
                return ("COUNTER", slice_index, partid, counter)
            if offset == h.SLICE_STATUS:
                return ("SLICE_STATUS", slice_index)
            monitor, rest = divmod(offset - h.SLICE_UMON_BASE, h.SLICE_UMON_STRIDE)
            snapshot = {d * h.UMON_SNAP_HIT_STRIDE for d in range(16)} | {h.UMON_SNAP_MISS, h.UMON_SNAP_DROPPED}
            if offset >= h.SLICE_UMON_BASE and monitor < NUM_MONITORS and rest in snapshot:
                return ("SNAPSHOT", slice_index, monitor, rest)
        return None

    # Access rules
    def write_error(self, addr, data, strobe):
        """Expected PSLVERR of a write: True, False, or None where the specification leaves it open."""
        reg = self.decode(addr)
        if reg is None:
            return True
        kind = reg[0]
        if kind == "PCTL_RO":
            # Read-only and reserved at once, the specification gives no error rule
            return None
        if kind in ("MAINT_STATUS", "ID", "CONFIG", "STATUS", "EPOCH_COUNT", "ERRLOG_STATUS", "ERRLOG_INFO", "ERRLOG_ADDR_LO",
                    "ERRLOG_ADDR_HI", "PARTID_ERR_COUNT", "UMON_BIND_ACTIVE", "INST_COUNT", "PART_ACTIVE",
                    "COUNTER", "SLICE_STATUS", "SNAPSHOT"):
            return True
        if kind in ("PART_CFG", "UMON_BIND") and self.pending:
            return True
        if kind == "MAINT_CMD" and data & lane_mask(strobe) & self.h.MAINT_GO:
            # GO while BUSY, or with OP 0 after the strobed merge, is refused
            merged = (self.maint["cmd"] & ~lane_mask(strobe)) | (data & lane_mask(strobe))
            return self.maint_busy or merged & 3 == 0
        return False

    def read_error(self, addr):
        return self.decode(addr) is None

    def write(self, addr, data, strobe=0xF):
        """Applies a write that has no timing effect. Returns the register tuple."""
        reg = self.decode(addr)
        if reg is None or self.write_error(addr, data, strobe):
            return reg
        lanes = lane_mask(strobe)
        kind = reg[0]

        def merge(old, field_mask):
            return ((old & ~lanes) | (data & lanes)) & field_mask

        if kind == "EPOCH_LEN":
            self.epoch_len = merge(self.epoch_len, mask(32))
        elif kind == "IRQ_ENABLE":
            self.irq_enable = merge(self.irq_enable, self.irq_mask)
        elif kind == "IRQ_STATUS":
            self.irq_status &= ~(data & lanes)
        elif kind == "UMON_BIND":
            self.umon[reg[1]] = merge(self.umon[reg[1]], self.umon_mask)
        elif kind == "PART_CFG":
            _, partid, name = reg
            self.shadow[partid][name] = merge(self.shadow[partid][name], self.part_masks[name])
        elif kind == "MAINT_CMD":
            self.maint["cmd"] = merge(self.maint["cmd"], MAINT_CMD_MASK)
            if data & lanes & self.h.MAINT_GO:
                self.maint_busy = True
                self.maint_done = False
                self.maint_slices_done = set()
                m = self.maint
                self.maint_run = {
                    "op": m["cmd"] & 3, "scope": m["cmd"] >> 2 & 3, "partid": m["cmd"] >> 8 & 0x1F,
                    "way": m["cmd"] >> 16 & 0xF, "lo_line": (m["lo_hi"] << 32 | m["lo"]) >> 6,
                    "hi_line": (m["end_hi"] << 32 | m["end"]) >> 6,
                }
        elif kind == "MAINT_ADDR":
            field_mask = mask(26, 6) if reg[1] in ("lo", "end") else mask(8)
            self.maint[reg[1]] = merge(self.maint[reg[1]], field_mask)
        elif kind == "SCRUB_INTERVAL":
            self.scrub_interval = merge(self.scrub_interval, mask(24))
        elif kind == "ERRLOG_POP":
            written = data & lanes
            if written & self.h.ERRLOG_POP_HEAD and self.errlog:
                self.errlog.pop(0)
            if written & self.h.ERRLOG_CLEAR_OVF:
                self.overflow = False
        return reg

    def read(self, addr):
        """Expected read data, or None where it depends on time (EPOCH_COUNT, STATUS)."""
        reg = self.decode(addr)
        if reg is None:
            return 0
        h = self.h
        kind = reg[0]
        head = self.errlog[0] if self.errlog else None
        if kind == "ID":
            return ID_VALUE
        if kind == "CONFIG":
            return self.config_value()
        if kind in ("STATUS", "EPOCH_COUNT"):
            return None
        if kind == "EPOCH_LEN":
            return self.epoch_len
        if kind == "COMMIT":
            return self.commit
        if kind == "MAINT_CMD":
            return self.maint["cmd"]
        if kind == "MAINT_ADDR":
            return self.maint[reg[1]]
        if kind == "MAINT_STATUS":
            return (int(self.maint_busy) | int(self.maint_done) << 1
                    | (4 if any(self.maint_reclaim) else 0))
        if kind == "SCRUB_INTERVAL":
            return self.scrub_interval
        if kind in ("PCTL_RW", "PCTL_RO", "ERRLOG_POP", "SNAPSHOT"):
            return 0
        if kind == "IRQ_STATUS":
            return self.irq_status
        if kind == "IRQ_ENABLE":
            return self.irq_enable
        if kind == "ERRLOG_STATUS":
            return len(self.errlog) | (h.ERRLOG_OVERFLOW if self.overflow else 0)
        if kind == "ERRLOG_INFO":
            return self.info_value(head) if head else 0
        if kind == "ERRLOG_ADDR_LO":
            return (head["line"] << 6) & mask(32) if head else 0
        if kind == "ERRLOG_ADDR_HI":
            return (head["line"] << 6) >> 32 & mask(8) if head else 0
        if kind == "PARTID_ERR_COUNT":
            return self.partid_err_count
        if kind == "UMON_BIND":
            return self.umon[reg[1]]
        if kind == "UMON_BIND_ACTIVE":
            return self.umon_active[reg[1]]
        if kind == "INST_COUNT":
            return self.inst_count[reg[1]]
        if kind == "PART_CFG":
            return self.shadow[reg[1]][reg[2]]
        if kind == "PART_ACTIVE":
            return self.active[reg[1]][reg[2]]
        if kind == "COUNTER" and reg[3] == VIEW_COUNTER:
            # the whole-cache view, once the ring has settled
            return sum(counters[reg[2]][0] for counters in self.counters) & mask(19)
        if kind == "COUNTER":
            return self.counters[reg[1]][reg[2]][reg[3]]
        if kind == "SLICE_STATUS":
            return self.slice_status[reg[1]]
        raise KeyError(kind)

    def info_value(self, entry):
        h = self.h
        return (
            entry["type"] << h.ERRLOG_TYPE_LSB
            | entry["slice"] << h.ERRLOG_SLICE_LSB
            | entry["partid"] << h.ERRLOG_PARTID_LSB
            | entry["way"] << h.ERRLOG_WAY_LSB
            | entry["syndrome"] << h.ERRLOG_SYNDROME_LSB
        )

    # COMMIT
    def fields(self, partid):
        h = self.h
        cfg = self.shadow[partid]
        mshr = cfg["MSHR"]
        out = cfg["OUTSTANDING"]
        return {
            "guarantee": cfg["GUARANTEE"],
            "ceiling": cfg["CEILING"],
            "reserve": mshr >> h.PART_MSHR_RESERVE_LSB & mask(7),
            "cap": mshr >> h.PART_MSHR_CAP_LSB & mask(7),
            "read": out >> h.PART_OUT_READ_LSB & mask(8),
            "write": out >> h.PART_OUT_WRITE_LSB & mask(6),
            "bw": [cfg["FILL_BW"], cfg["WB_BW"]],
        }

    def commit_check(self):
        """Reason bits and first failing PARTID of the shadow, (0, None) when accepted."""
        h = self.h
        reasons = 0
        first = None
        reserve_sum = 0
        guarantee_sum = 0
        for partid in range(self.v.num_partids):
            f = self.fields(partid)
            failed = 0
            reserve_sum += f["reserve"]
            guarantee_sum += f["guarantee"]
            if reserve_sum >= MSHRS:
                failed |= h.COMMIT_ERR_RES_SUM
            if f["reserve"] > f["cap"]:
                failed |= h.COMMIT_ERR_RES_CAP
            if f["cap"] == 0 or f["cap"] > MSHRS:
                failed |= h.COMMIT_ERR_CAP_RANGE
            if f["guarantee"] > f["ceiling"]:
                failed |= h.COMMIT_ERR_GUAR_CEIL
            if guarantee_sum > self.v.total_lines:
                failed |= h.COMMIT_ERR_GUAR_SUM
            if f["ceiling"] > self.v.total_lines:
                failed |= h.COMMIT_ERR_CEIL_RANGE
            if not 0 < f["read"] <= READ_LIMIT or not 0 < f["write"] <= WRITE_LIMIT:
                failed |= h.COMMIT_ERR_OUTSTANDING
            for bw in f["bw"]:
                rate = bw >> h.PART_BW_RATE_LSB & mask(16)
                burst = bw >> h.PART_BW_BURST_LSB & mask(8)
                if not bw & h.PART_BW_UNLIMITED and (rate == 0 or burst == 0):
                    failed |= h.COMMIT_ERR_BW_RANGE
            if failed and first is None:
                first = partid
            reasons |= failed
        return reasons, first

    def go(self):
        """GO write. Returns True when the model expects the COMMIT to be accepted."""
        h = self.h
        if self.pending:
            return None
        reasons, first = self.commit_check()
        if reasons:
            self.commit = h.COMMIT_REJECTED | reasons | first << h.COMMIT_ERR_PARTID_LSB
            self.irq_status |= h.IRQ_COMMIT_REJ
            return False
        self.commit = h.COMMIT_PENDING
        return True

    def apply(self):
        self.active = [dict(cfg) for cfg in self.shadow]
        self.umon_active = list(self.umon)
        self.commit = self.h.COMMIT_APPLIED

    # Active configuration as the stops present it
    def act_fields(self, cfg):
        h = self.h
        return {
            "act_guarantee": cfg["GUARANTEE"],
            "act_ceiling": cfg["CEILING"],
            "act_mshr_reserve": cfg["MSHR"] >> h.PART_MSHR_RESERVE_LSB & mask(7),
            "act_mshr_cap": cfg["MSHR"] >> h.PART_MSHR_CAP_LSB & mask(7),
            "act_fill_bw": cfg["FILL_BW"],
            "act_wb_bw": cfg["WB_BW"],
            "act_stash_quota": cfg["STASH_QUOTA"],
            "act_weight": cfg["WEIGHT"],
            "act_read_cap": cfg["OUTSTANDING"] >> h.PART_OUT_READ_LSB & mask(8),
            "act_write_cap": cfg["OUTSTANDING"] >> h.PART_OUT_WRITE_LSB & mask(6),
        }

    # Error log
    def push_error(self, entry):
        if len(self.errlog) < ERRLOG_DEPTH:
            self.errlog.append(entry)
            self.irq_status |= self.h.IRQ_ERRLOG
        else:
            self.overflow = True
            self.irq_status |= self.h.IRQ_LOG_OVF
