"""bll_ingress ROB side: the rows a read sends to the tagpipe, and fill rows under data-unit beats."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

FIXED, INCR, WRAP = 0, 1, 2
ACCEPT = 0
LINE_BYTES = 64
STALL_LIMIT = 15


def legal_bursts(bus_bytes):
    """Every burst that the interface document lets the cache serve: (offset, len, size, burst)."""
    max_size = bus_bytes.bit_length() - 1
    for size in range(max_size + 1):
        step = 1 << size
        for offset in range(LINE_BYTES):
            aligned = offset - offset % step
            yield offset, 0, size, FIXED
            for beats in range(1, (LINE_BYTES - aligned) // step + 1):
                yield offset, beats - 1, size, INCR
            if offset == aligned:
                for beats in (2, 4, 8, 16):
                    if beats * step <= LINE_BYTES:
                        yield offset, beats - 1, size, WRAP


def beat_addresses(offset, length, size, burst):
    """Byte ranges (first, last) of each beat, offsets within the line."""
    step = 1 << size
    aligned = offset - offset % step
    span = (length + 1) * step
    result = []
    for beat in range(length + 1):
        if burst == FIXED:
            start = aligned
        elif burst == INCR:
            start = aligned + beat * step
        else:
            base = aligned - aligned % span
            start = base + (aligned - base + beat * step) % span
        first = offset if (beat == 0 and burst != WRAP) else start
        result.append((first, start + step - 1))
    return result


def rows_of(offset, length, size, burst, row_bytes):
    rows = 0
    for first, last in beat_addresses(offset, length, size, burst):
        for row in range(first // row_bytes, last // row_bytes + 1):
            rows |= 1 << row
    return rows


class RobBench:
    """Upstream master, tagpipe and data-side stand-ins around bll_ingress."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.data_w = int(dut.DATA_W.value)
        self.row_bytes = self.data_w // 8
        self.beats = LINE_BYTES // self.row_bytes
        self.num_partids = 1 << int(dut.PARTID_W.value)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []

    async def start(self):
        dut = self.dut
        for name in ("s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "s_axi_bready", "tp_rsp_valid",
                     "dt_rd_valid", "dt_wdone_valid", "fq_rd_valid", "mshr_line_event", "s_axi_awlock",
                     "s_axi_arlock", "s_axi_wlast", "s_axi_awcache", "s_axi_awprot", "s_axi_awqos",
                     "s_axi_arcache", "s_axi_arprot", "s_axi_arqos", "s_axi_aruser", "s_axi_awuser"):
            getattr(dut, name).value = 0
        dut.s_axi_rready.value = 1
        dut.ig_req_ready.value = 1
        dut.cfg_read_cap.value = (1 << (8 * self.num_partids)) - 1
        dut.cfg_write_cap.value = (1 << (6 * self.num_partids)) - 1
        dut.mshr_alloc_ok.value = (1 << self.num_partids) - 1
        dut.mshr_alloc_avail.value = (1 << (3 * self.num_partids)) - 1
        dut.mshr_fq_ok.value = 1
        dut.mshr_wbb_ok.value = 1
        dut.rst_n.value = 0
        dut.init_done.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        dut.init_done.value = 1
        await FallingEdge(dut.clk)

    def fail(self, message):
        if len(self.errors) < 20:
            self.errors.append("cycle %d: %s" % (self.cycle, message))

    def row_data(self, line, row):
        return random.Random(line * 131 + row).getrandbits(self.data_w)


@cocotb.test()
async def test_read_rows_decode(dut):
    """Every legal burst of the variant: the rows sent with the read, and R data from fill rows alone."""
    bench = RobBench(dut, 5 + cocotb.RANDOM_SEED)
    await bench.start()
    bursts = list(legal_bursts(bench.row_bytes))
    bench.rng.shuffle(bursts)
    checked = 0
    for number, (offset, length, size, burst) in enumerate(bursts):
        line = 0x1000 + number
        expected = rows_of(offset, length, size, burst, bench.row_bytes)
        dut.s_axi_arid.value = number & 0xff
        dut.s_axi_araddr.value = line * LINE_BYTES + offset
        dut.s_axi_arlen.value = length
        dut.s_axi_arsize.value = size
        dut.s_axi_arburst.value = burst
        dut.s_axi_arvalid.value = 1
        ar_valid = True

        # AR, then the tagpipe request with its rows
        handle = None
        beats_out = []
        sent = deque()
        answer_at = None
        ar_taken = bool(int(dut.s_axi_arready.value))
        fill_taken = False
        for _ in range(200):
            await FallingEdge(dut.clk)
            bench.cycle += 1
            if ar_taken:
                dut.s_axi_arvalid.value = 0
                ar_valid = False
            dut.tp_rsp_valid.value = 0
            if handle is None and int(dut.ig_req_valid.value) and not int(dut.ig_req_write.value):
                handle = int(dut.ig_req_handle.value)
                rows = int(dut.ig_req_rows.value)
                if int(dut.ig_req_line.value) != line:
                    bench.fail("request line 0x%x, burst line 0x%x" % (int(dut.ig_req_line.value), line))
                if rows != expected:
                    bench.fail("burst offset 0x%x len %d size %d type %d: rows 0x%x, expected 0x%x" % (
                        offset, length, size, burst, rows, expected))
                answer_at = bench.cycle + 2
                sent.extend(row for row in range(bench.beats) if (expected >> row) & 1)
            if answer_at is not None and bench.cycle == answer_at:
                dut.tp_rsp_valid.value = 1
                dut.tp_rsp_write.value = 0
                dut.tp_rsp_handle.value = handle
                dut.tp_rsp_code.value = ACCEPT

            # fill rows, only those the burst reads
            if fill_taken:
                sent.popleft()
            fill_valid = answer_at is not None and bench.cycle > answer_at and bool(sent)
            if fill_valid:
                dut.fq_rd_valid.value = 1
                dut.fq_rd_handle.value = handle
                dut.fq_rd_beat.value = sent[0]
                dut.fq_rd_data.value = bench.row_data(line, sent[0])
                dut.fq_rd_err.value = 0
            else:
                dut.fq_rd_valid.value = 0

            if int(dut.s_axi_rvalid.value):
                beats_out.append((int(dut.s_axi_rdata.value), int(dut.s_axi_rresp.value),
                                  int(dut.s_axi_rlast.value)))
                if beats_out[-1][2]:
                    break

            # AR and the fill channel are taken at the next edge if ready now, which
            # depends on registered state only
            ar_taken = ar_valid and bool(int(dut.s_axi_arready.value))
            fill_taken = fill_valid and bool(int(dut.fq_rd_ready.value))
        dut.fq_rd_valid.value = 0

        # R beats carry the bytes of their rows
        if len(beats_out) != length + 1:
            bench.fail("burst offset 0x%x len %d size %d type %d: %d R beats" % (
                offset, length, size, burst, len(beats_out)))
        else:
            for beat, (first, last) in enumerate(beat_addresses(offset, length, size, burst)):
                data, resp, rlast = beats_out[beat]
                row = first // bench.row_bytes
                lanes = range(first % bench.row_bytes, last % bench.row_bytes + 1)
                want = bench.row_data(line, row)
                for lane in lanes:
                    if (data >> (8 * lane)) & 0xff != (want >> (8 * lane)) & 0xff:
                        bench.fail("burst offset 0x%x len %d size %d type %d: beat %d byte %d" % (
                            offset, length, size, burst, beat, lane))
                        break
                if resp != 0 or rlast != (beat == length):
                    bench.fail("beat %d resp %d last %d" % (beat, resp, rlast))
        checked += 1
        if bench.errors:
            break
    assert not bench.errors, "\n".join(bench.errors)
    dut._log.info("bursts checked %d", checked)
    assert checked == len(bursts)


@cocotb.test()
async def test_fill_row_under_data_beats(dut):
    """A fill row waits behind a data-unit beat in every cycle. After 15 waiting cycles no new read
    is issued, and the row is written once the reads already issued have sent their rows."""
    bench = RobBench(dut, 9 + cocotb.RANDOM_SEED)
    await bench.start()
    latency = 6
    hit_ids = list(range(1, 9))
    stream_line = 0x2000
    miss_line = 0x3000
    issued = []          # (cycle, handle) of every read sent to the tagpipe
    data_queue = deque()  # (due cycle, handle, row)
    miss_handle = None
    fill_pushed = None
    fill_written = None
    throttle_seen = None
    ar_queue = deque()
    answers = deque()     # (due cycle, handle)
    ar_taken = fill_taken = False
    number = 0
    miss_row = bench.beats - 1
    backlog = None

    # the miss first: one 16-byte read of its last row, on ID 0
    ar_queue.append((0, miss_line * LINE_BYTES + miss_row * bench.row_bytes, 0, 4, INCR))
    for cycle in range(3000):
        await FallingEdge(dut.clk)
        bench.cycle += 1

        # a steady stream of full-line reads that all hit, one every row count of cycles
        if len(ar_queue) < 4 and cycle % bench.beats == 0:
            number += 1
            ar_queue.append((hit_ids[number % len(hit_ids)], (stream_line + number) * LINE_BYTES,
                             bench.beats - 1, (bench.row_bytes).bit_length() - 1, INCR))
        if ar_taken:
            ar_queue.popleft()
        if ar_queue:
            arid, addr, length, size, burst = ar_queue[0]
            dut.s_axi_arid.value = arid
            dut.s_axi_araddr.value = addr
            dut.s_axi_arlen.value = length
            dut.s_axi_arsize.value = size
            dut.s_axi_arburst.value = burst
            dut.s_axi_arvalid.value = 1
        else:
            dut.s_axi_arvalid.value = 0
        ar_valid = bool(ar_queue)

        # tagpipe and data unit: every read is accepted at T4, hits return all rows after a
        # fixed latency
        dut.tp_rsp_valid.value = 0
        if answers and answers[0][0] <= bench.cycle:
            _, handle = answers.popleft()
            dut.tp_rsp_valid.value = 1
            dut.tp_rsp_write.value = 0
            dut.tp_rsp_handle.value = handle
            dut.tp_rsp_code.value = ACCEPT
        if int(dut.ig_req_valid.value) and not int(dut.ig_req_write.value):
            handle = int(dut.ig_req_handle.value)
            issued.append((bench.cycle, handle))
            answers.append((bench.cycle + 4, handle))
            if int(dut.ig_req_line.value) == miss_line:
                miss_handle = handle
            else:
                for row in range(bench.beats):
                    data_queue.append((bench.cycle + 4 + latency + row, handle, row))
        if data_queue and data_queue[0][0] <= bench.cycle:
            _, handle, row = data_queue.popleft()
            dut.dt_rd_valid.value = 1
            dut.dt_rd_handle.value = handle
            dut.dt_rd_beat.value = row
            dut.dt_rd_data.value = bench.row_data(handle, row)
            dut.dt_rd_err.value = 0
        else:
            dut.dt_rd_valid.value = 0

        # the miss's one row, once the hit stream fills every write cycle
        if fill_taken:
            dut.fq_rd_valid.value = 0
            fill_pushed = bench.cycle
        fill_valid = miss_handle is not None and fill_pushed is None and cycle > 200
        if fill_valid:
            dut.fq_rd_valid.value = 1
            dut.fq_rd_handle.value = miss_handle
            dut.fq_rd_beat.value = miss_row
            dut.fq_rd_data.value = bench.row_data(miss_handle, miss_row)
            dut.fq_rd_err.value = 0

        # the row is written when it leaves the skid buffer in a cycle without a data-unit beat
        if fill_pushed is not None and fill_written is None and int(dut.s_axi_rvalid.value) \
                and int(dut.s_axi_rid.value) == 0:
            fill_written = bench.cycle
        if fill_pushed is not None and throttle_seen is None and int(dut.u_read.fill_throttle.value):
            throttle_seen = bench.cycle
        if fill_pushed is not None and backlog is None and bench.cycle == fill_pushed + 1 + STALL_LIMIT + 3:
            backlog = len(data_queue)
        if fill_written is not None and bench.cycle > fill_written + 20:
            break
        ar_taken = ar_valid and bool(int(dut.s_axi_arready.value))
        fill_taken = fill_valid and bool(int(dut.fq_rd_ready.value))

    assert miss_handle is not None, "the miss was never issued"
    assert fill_pushed is not None, "the fill row was never taken"
    assert fill_written is not None, "the fill row was never written"
    busy = sum(1 for c, _ in issued if 100 < c < 200)
    dut._log.info("reads issued a cycle before the fill %.2f, fill row taken %d, throttle %s, R of the miss %d",
                  busy / 100, fill_pushed, throttle_seen, fill_written)
    assert busy / 100 * bench.beats >= 0.9, "the hit stream does not fill the write port"

    # no new read once the row has waited 15 cycles, allowing for the request register and the pick
    quiet_from = fill_pushed + 1 + STALL_LIMIT + 3
    late = [c for c, _ in issued if quiet_from <= c < fill_written]
    assert not late, "reads issued at cycles %s while the fill row waited" % late[:8]

    # the wait ends once the reads issued before the throttle have sent their rows, and R
    # may still send a few hit beats ahead of the miss
    assert backlog is not None
    bound = quiet_from + backlog + latency + 12
    assert fill_written <= bound, "fill row written in cycle %d, bound %d" % (fill_written, bound)
    assert fill_written - fill_pushed <= 16 + 128 * bench.beats
