"""Stand-in for the MSHR unit, the writeback buffer and memory around bll_egress."""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

BURST_INCR = 1
CACHE_ATTR = 0b0011
RESET_BW = 0x80100000
NUM_MSHR = 64
NUM_WREC = 96
NUM_WBB = 32
NUM_IDS = 64


class Bench:
    """Plays the MSHR unit and the memory, and checks every channel."""

    def __init__(self, dut):
        self.dut = dut
        self.data_w = int(dut.DATA_W.value)
        self.partid_w = int(dut.PARTID_W.value)
        self.partids = 1 << self.partid_w
        self.beats = 512 // self.data_w
        self.words_beat = self.data_w // 64
        self.strb_w = self.data_w // 8
        self.cycle = 0

        # MSHR side: per-PARTID queues of reads and writes waiting for memory
        self.reads = [deque() for _ in range(self.partids)]
        self.writes = [deque() for _ in range(self.partids)]
        self.urgent = set()
        self.wbb = {}
        self.records_due = 0

        # Expectations and observations
        self.read_takes = []
        self.write_takes = []
        self.ar_seen = []
        self.aw_seen = []
        self.aw_records = []
        self.w_seen = []
        self.releases = []
        self.writeback_events = []
        self.mem_r = []
        self.mem_b = []
        self.expect_r = []
        self.expect_b = []

        # Memory side
        self.ready_rate = {"ar": 1.0, "aw": 1.0, "w": 1.0}
        self.r_rate = 0.7
        self.b_rate = 0.5
        self.r_error_rate = 0.0
        self.b_error_rate = 0.0
        self.active_reads = []
        self.finished_writes = []
        self.b_script = deque()
        self.b_ident = None
        self.b_log = []
        self.w_count = 0
        self.answerable = 0
        self.wbb_request = None
        self.r_driven = None
        self.b_driven = None
        self.used_rids = set()
        self.r_script = deque()
        self.free_mshr = list(range(NUM_MSHR))
        self.free_wrec = list(range(NUM_WREC))
        self.free_wbb = list(range(NUM_WBB))

        # Write IDs as memory sees them: outstanding from the AW handshake to
        # the B handshake, and the record each one carries
        self.ids_out = set()
        self.id_record = {}
        self.aw_continues = False
        self.aw_placed = []
        self.id_waits = 0

        # Regulator settings as the active PART_CFG gives them. With
        # urgent_when_full every waiting write is urgent while all writeback
        # entries are held and a write ID is free, as the MSHR unit marks them.
        self.fill_bw = [RESET_BW] * self.partids
        self.wb_bw = [RESET_BW] * self.partids
        self.urgent_when_full = False
        self.unregulated_events = []
        self.cycle_hooks = []
        self.producers = []
        self.inputs = {}
        self.record = None
        self.before = None
        self.before_inputs = {}

        # Staged reads. At the beat before a line's last the stand-in stages a
        # read on that ID with chance stage_rate, when mr_stage_ok allows. The
        # AR register must load it in the cycle of the ID's last beat, or in
        # the first cycle after in which it is free, ahead of any take.
        self.stage_rate = 0.0
        self.stage = None
        self.stage_log = []
        self.ar_expected = []
        self.stage_ok_seen = []

    # MSHR-side requests. IDs and buffer entries come from free pools and
    # return when memory is done with them, as in the MSHR unit.
    def add_read(self, partid):
        if not self.free_mshr:
            return False
        mshr = self.free_mshr.pop(random.randrange(len(self.free_mshr)))
        self.reads[partid].append((mshr, random.getrandbits(34)))
        return True

    def add_write(self, partid, mask, urgent=False, wrec=None):
        if not self.free_wrec or not self.free_wbb:
            return False
        if wrec is None:
            wrec = self.free_wrec.pop(random.randrange(len(self.free_wrec)))
        else:
            self.free_wrec.remove(wrec)
        wbb = self.free_wbb.pop(random.randrange(len(self.free_wbb)))
        rows = [(random.getrandbits(self.data_w), random.getrandbits(self.words_beat))
                for _ in range(self.beats)]
        self.wbb[wbb] = rows
        self.writes[partid].append((wrec, wbb, random.getrandbits(34), mask, urgent, rows))
        return True

    async def start(self):
        dut = self.dut
        # Reset is applied before the first clock edge, so the checkers never
        # see random state out of reset
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        self.drive_config()
        for name in ("m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_bid", "m_axi_bresp",
                     "m_axi_arready", "m_axi_rvalid", "m_axi_rid", "m_axi_rdata", "m_axi_rresp",
                     "m_axi_ruser", "m_axi_rlast", "mr_pending", "mr_mshr", "mr_line", "mw_pending",
                     "mw_urgent", "mw_wrec", "mw_wbb", "mw_line", "mw_mask", "wbb_rd_data",
                     "wbb_rd_poison", "mr_stage", "mr_stage_line", "mr_stage_partid"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.registered_outputs()
            for producer in self.producers:
                producer(self)

            # Inputs for this cycle
            pending = 0
            urgent = 0
            for partid in range(self.partids):
                if self.reads[partid]:
                    pending |= 1 << partid
            dut.mr_pending.value = pending
            read_pending = pending
            pending = 0
            for partid in range(self.partids):
                if self.writes[partid]:
                    pending |= 1 << partid
                    if self.writes[partid][0][4]:
                        urgent |= 1 << partid
            if self.urgent_when_full and not self.free_wbb and int(dut.mw_id_free.value):
                urgent = pending
            dut.mw_pending.value = pending
            dut.mw_urgent.value = urgent
            self.drive_config()
            self.inputs = {"mr_pending": read_pending, "mw_pending": pending,
                           "mw_urgent": urgent, "fill_bw": list(self.fill_bw),
                           "wb_bw": list(self.wb_bw)}
            ready = {name: random.random() < rate for name, rate in self.ready_rate.items()}
            dut.m_axi_arready.value = int(ready["ar"])
            dut.m_axi_awready.value = int(ready["aw"])
            dut.m_axi_wready.value = int(ready["w"])
            if self.wbb_request is not None:
                data, poison = self.wbb[self.wbb_request[0]][self.wbb_request[1]]
                dut.wbb_rd_data.value = data
                dut.wbb_rd_poison.value = poison
            self.drive_r()
            self.drive_b()

            # The record of last cycle's write take comes from registers
            if self.record is not None:
                wrec, wbb, line, mask = self.record
                self.records_due += 1
                dut.mw_wrec.value = wrec
                dut.mw_wbb.value = wbb
                dut.mw_line.value = line
                dut.mw_mask.value = mask
                self.record = None
            await Timer(1, unit="ns")

            # The MSHR unit answers a read take in the same cycle
            if int(dut.mr_take.value):
                partid = int(dut.mr_take_partid.value)
                assert self.reads[partid], "read take of PARTID %d with nothing pending" % partid
                mshr, line = self.reads[partid][0]
                dut.mr_mshr.value = mshr
                dut.mr_line.value = line
            self.drive_stage()
            await Timer(1, unit="ns")
            self.sample(ready)

    def drive_stage(self):
        """The stage signal at the beat before a line's last, and the stage
        the MSHR unit may make there."""
        dut = self.dut
        dut.mr_stage.value = 0
        expected = self.r_driven is not None and self.r_driven[1] == self.beats - 2 and not self.r_driven[5]
        assert int(dut.port_r_stage.value) == int(expected), "cycle %d: port_r_stage %d, R beat %s" % (
            self.cycle, int(dut.port_r_stage.value), self.r_driven and self.r_driven[:2])
        if expected:
            assert int(dut.port_r_mshr.value) == self.r_driven[0]
        ok = int(dut.mr_stage_ok.value)
        self.stage_ok_seen.append(ok)
        if self.stage is not None:
            assert ok == 0, "cycle %d: mr_stage_ok 0x%x while a staged read is held" % (self.cycle, ok)
        if not expected or not self.stage_rate or random.random() >= self.stage_rate:
            return
        choices = [p for p in range(self.partids) if (ok >> p) & 1]
        if not choices:
            return
        partid = random.choice(choices)
        line = random.getrandbits(34)
        dut.mr_stage.value = 1
        dut.mr_stage_line.value = line
        dut.mr_stage_partid.value = partid
        self.stage = {"id": self.r_driven[0], "line": line, "partid": partid, "cycle": self.cycle,
                      "last": None, "fired": None}
        self.stage_log.append(self.stage)

    def drive_config(self):
        fill = 0
        wb = 0
        for partid in range(self.partids):
            fill |= self.fill_bw[partid] << (32 * partid)
            wb |= self.wb_bw[partid] << (32 * partid)
        self.dut.act_fill_bw.value = fill
        self.dut.act_wb_bw.value = wb

    def drive_r(self):
        dut = self.dut
        dut.m_axi_rvalid.value = 0
        self.r_driven = None
        entry = None
        if self.r_script:
            chosen = [e for e in self.active_reads if e["id"] == self.r_script[0]]
            if chosen:
                entry = chosen[0]
                self.r_script.popleft()
        elif self.active_reads and random.random() < self.r_rate:
            entry = random.choice(self.active_reads)
        if entry is not None:
            beat = entry["next"]
            data = random.getrandbits(self.data_w)
            poison = random.getrandbits(self.words_beat) if random.random() < 0.2 else 0
            resp = random.choice([2, 3]) if random.random() < self.r_error_rate else 0
            last = beat == self.beats - 1
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = entry["id"]
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = resp
            dut.m_axi_ruser.value = poison
            dut.m_axi_rlast.value = int(last)
            self.r_driven = (entry["id"], beat, data, poison, resp != 0, last)
            entry["next"] += 1
            if last:
                self.active_reads.remove(entry)
                self.used_rids.discard(entry["id"])
                if self.stage is not None and self.stage["id"] == entry["id"] and self.stage["last"] is None:
                    self.stage["last"] = self.cycle
                else:
                    self.free_mshr.append(entry["id"])

    def drive_b(self):
        dut = self.dut
        dut.m_axi_bvalid.value = 0
        self.b_driven = None
        ident = None
        if self.b_script:
            if self.b_script[0] in self.finished_writes:
                ident = self.b_script.popleft()
                self.finished_writes.remove(ident)
        elif self.finished_writes and random.random() < self.b_rate:
            ident = self.finished_writes.pop(random.randrange(len(self.finished_writes)))
        if ident is not None:
            error = random.random() < self.b_error_rate
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = ident
            dut.m_axi_bresp.value = 2 if error else 0
            wrec = self.id_record.pop(ident)
            self.b_driven = (wrec, error)
            self.b_ident = ident
            self.b_log.append((self.cycle, ident))
            self.free_wrec.append(wrec)

    def registered_outputs(self):
        dut = self.dut
        if int(dut.mem_r_valid.value):
            self.mem_r.append((int(dut.mem_r_mshr.value), int(dut.mem_r_beat.value),
                               int(dut.mem_r_data.value), int(dut.mem_r_poison.value),
                               bool(int(dut.mem_r_err.value)), bool(int(dut.mem_r_last.value))))
        if int(dut.mem_b_valid.value):
            self.mem_b.append((int(dut.mem_b_wrec.value), bool(int(dut.mem_b_err.value))))
        if int(dut.wbb_release_valid.value):
            self.releases.append((self.cycle, int(dut.wbb_release_idx.value)))
            self.free_wbb.append(int(dut.wbb_release_idx.value))
        if int(dut.ev_writeback_valid.value):
            self.writeback_events.append(int(dut.ev_writeback_partid.value))
        if int(dut.ev_unregulated_valid.value):
            self.unregulated_events.append(int(dut.ev_unregulated_partid.value))

    def sample(self, ready):
        dut = self.dut
        cycle = self.cycle
        assert int(dut.m_axi_rready.value) == 1 and int(dut.m_axi_bready.value) == 1
        if self.r_driven is not None:
            self.expect_r.append(self.r_driven)
        if self.b_driven is not None:
            self.expect_b.append(self.b_driven)

        # Channel state in this cycle, for the regulator model. A write take
        # is the grant of the cycle before, so the hooks run a cycle late.
        ar_free = not int(dut.m_axi_arvalid.value) or ready["ar"]
        aw_free = not int(dut.m_axi_awvalid.value) or ready["aw"]
        read_take = int(dut.mr_take_partid.value) if int(dut.mr_take.value) else None
        write_take = int(dut.mw_take_partid.value) if int(dut.mw_take.value) else None
        if self.before is not None:
            for hook in self.cycle_hooks:
                hook(*self.before, write_take)
        self.before = (cycle, self.inputs, ar_free, aw_free, read_take)

        # A staged read whose last beat has passed loads the AR register
        # once it is free, and no take does in that cycle
        stage = self.stage
        if stage is not None and stage["last"] is not None and ar_free:
            assert not int(dut.mr_take.value), "cycle %d: read take while a staged read is due" % cycle
            stage["fired"] = cycle
            self.ar_expected.append((stage["partid"], stage["id"], stage["line"]))
            self.stage = None

        # Takes pop the MSHR queues
        if int(dut.mr_take.value):
            partid = int(dut.mr_take_partid.value)
            mshr, line = self.reads[partid].popleft()
            self.read_takes.append((partid, mshr, line))
            self.ar_expected.append((partid, mshr, line))
        if int(dut.mw_take.value):
            partid = int(dut.mw_take_partid.value)
            assert self.writes[partid], "write take of PARTID %d with nothing pending" % partid
            wrec, wbb, line, mask, _, rows = self.writes[partid].popleft()
            self.record = (wrec, wbb, line, mask)
            granted_from = self.before_inputs
            urgent = bool((granted_from["mw_urgent"] >> partid) & 1)
            self.write_takes.append((partid, wrec, wbb, line, mask, urgent, rows))
        self.before_inputs = self.inputs

        # Handshakes at the coming edge
        fired = [s for s in self.stage_log if s["fired"] == cycle - 1]
        if fired:
            assert int(dut.m_axi_arvalid.value) and int(dut.m_axi_arid.value) == fired[0]["id"], (
                "cycle %d: staged read of ID %d not on AR" % (cycle, fired[0]["id"]))
        if int(dut.m_axi_arvalid.value) and ready["ar"]:
            ar = self.channel("ar")
            self.ar_seen.append((cycle, ar))
            self.active_reads.append({"id": ar["id"], "next": 0})
            assert ar["id"] not in self.used_rids, "ARID %d reused while outstanding" % ar["id"]
            self.used_rids.add(ar["id"])
        self.check_write_id(cycle)
        if int(dut.m_axi_awvalid.value) and ready["aw"]:
            fields = self.channel("aw")
            wrec = self.write_takes[len(self.aw_seen)][1]
            self.aw_seen.append((cycle, fields))
            self.aw_records.append(wrec)
            self.ids_out.add(fields["id"])
            self.id_record[fields["id"]] = wrec
            self.records_due -= 1
        self.aw_continues = bool(int(dut.m_axi_awvalid.value)) and not ready["aw"]
        if self.b_driven is not None:
            self.ids_out.discard(self.b_ident)
        if int(dut.m_axi_wvalid.value) and ready["w"]:
            beat = (cycle, int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value),
                    int(dut.m_axi_wuser.value), bool(int(dut.m_axi_wlast.value)))
            self.w_seen.append(beat)
            if beat[4]:
                self.w_count += 1
        # Memory answers a write once it has both its AW and its last W beat
        while self.answerable < min(len(self.aw_seen), self.w_count):
            self.finished_writes.append(self.aw_seen[self.answerable][1]["id"])
            self.answerable += 1
        self.wbb_request = None
        if int(dut.wbb_rd_valid.value):
            self.wbb_request = (int(dut.wbb_rd_idx.value), int(dut.wbb_rd_beat.value))

    def check_write_id(self, cycle):
        """A write placed on AW takes the lowest ID that is not outstanding
        and waits while there is none. Handshakes of this cycle count from the
        next."""
        dut = self.dut
        valid = bool(int(dut.m_axi_awvalid.value))
        ident = int(dut.m_axi_awid.value) if valid else None
        free = [i for i in range(NUM_IDS) if i not in self.ids_out]
        if self.aw_continues:
            assert valid and ident == self.aw_placed[-1][1], (
                "cycle %d: AW write changed or dropped its ID %d before the handshake" % (cycle, self.aw_placed[-1][1]))
            return
        expected = bool(self.records_due) and bool(free)
        assert valid == expected, "cycle %d: AWVALID %d with %d records due and %d IDs free" % (
            cycle, valid, self.records_due, len(free))
        if self.records_due and not free:
            self.id_waits += 1
        if valid:
            assert ident == free[0], "cycle %d: AWID %d, lowest free is %d" % (cycle, ident, free[0])
            self.aw_placed.append((cycle, ident))

    def channel(self, prefix):
        dut = self.dut
        fields = {}
        for name in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "user"):
            fields[name] = int(getattr(dut, "m_axi_%s%s" % (prefix, name)).value)
        return fields

    async def drain(self, limit=20000):
        start = self.cycle
        while True:
            busy = (any(self.reads) or any(self.writes) or self.active_reads
                    or self.finished_writes or self.b_script or len(self.w_seen) < self.beats * len(self.write_takes)
                    or len(self.releases) < len(self.write_takes)
                    or len(self.mem_b) < len(self.expect_b) or len(self.mem_r) < len(self.expect_r)
                    or self.stage is not None or len(self.ar_seen) < len(self.ar_expected)
                    or len(self.aw_seen) < len(self.write_takes))
            if not busy:
                break
            await FallingEdge(self.dut.clk)
            assert self.cycle - start < limit, "egress did not go idle"
        for _ in range(5):
            await FallingEdge(self.dut.clk)

    def check(self):
        size = (self.data_w // 8).bit_length() - 1

        def request(fields, ident, line, partid):
            assert fields["id"] == ident
            assert fields["addr"] == line << 6
            assert fields["len"] == self.beats - 1
            assert fields["size"] == size
            assert fields["burst"] == BURST_INCR
            assert fields["lock"] == 0 and fields["prot"] == 0 and fields["qos"] == 0
            assert fields["cache"] == CACHE_ATTR
            assert fields["user"] == partid

        # One AR per read take or staged read, in the order they were loaded
        assert len(self.ar_seen) == len(self.ar_expected)
        for (_, fields), (partid, mshr, line) in zip(self.ar_seen, self.ar_expected):
            request(fields, mshr, line, partid)

        # One AW per write take, W beats in AW order after their AW
        assert len(self.aw_seen) == len(self.write_takes)
        assert len(self.w_seen) == self.beats * len(self.write_takes)
        assert Counter(self.writeback_events) == Counter(t[0] for t in self.write_takes)
        assert Counter(self.unregulated_events) == Counter(t[0] for t in self.write_takes if t[5])
        release_order = []
        for index, ((aw_cycle, fields), take) in enumerate(zip(self.aw_seen, self.write_takes)):
            partid, wrec, wbb, line, mask, _, rows = take
            request(fields, fields["id"], line, partid)
            beats = self.w_seen[index * self.beats:(index + 1) * self.beats]
            placed = self.aw_placed[index][0]
            for beat_index, (w_cycle, data, strb, user, last) in enumerate(beats):
                assert w_cycle >= placed, "W beat of write %d in cycle %d, before its AWVALID in cycle %d" % (
                    index, w_cycle, placed)
                row_data, poison = rows[beat_index]
                assert data == row_data, "W data of write %d beat %d" % (index, beat_index)
                assert strb == (mask >> (beat_index * self.strb_w)) & ((1 << self.strb_w) - 1)
                assert user == poison
                assert last == (beat_index == self.beats - 1)
            release_order.append((beats[-1][0], wbb))
        assert [idx for _, idx in self.releases] == [idx for _, idx in release_order]
        for (release_cycle, _), (last_cycle, _) in zip(self.releases, release_order):
            assert release_cycle > last_cycle, "buffer released before its last W beat"

        # R and B pass through with beats counted per ID
        assert self.mem_r == self.expect_r
        assert self.mem_b == self.expect_b
        assert not self.id_record and not self.ids_out, "writes without B: %s" % sorted(self.ids_out)


async def setup(dut):
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk)
    return bench
