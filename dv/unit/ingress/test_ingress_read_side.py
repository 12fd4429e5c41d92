"""bll_ingress_read on its own, with the testbench taking the issue side."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from ingress_model import INCR, LINE_BYTES, OKAY, SLVERR, burst_beats, error_burst
from test_ingress import error_kind, legal_burst


async def reset(dut):
    dut.init_done.value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk, 10, unit="ns").start()
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    dut.init_done.value = 1


def line_bytes(memory, line):
    if line not in memory:
        seed = random.Random(line)
        memory[line] = bytes(seed.getrandbits(8) for _ in range(LINE_BYTES))
    return memory[line]


async def read_traffic(dut, count, ready_rate, ids, full_line=False, miss_rate=0.3, error_rate=0.1, seed=1):
    """AR bursts in, line beats from the 'tagpipe' on every allocation, R checked per ID."""
    rng = random.Random(seed * 1000003 + cocotb.RANDOM_SEED)
    bus_bytes = int(dut.DATA_W.value) // 8
    beats = 64 // bus_bytes
    partids = 1 << int(dut.PARTID_W.value)
    for name in ("s_axi_arvalid", "s_axi_rready", "dt_rd_valid", "fq_rd_valid", "fetch_valid", "fetch_new", "fresh_hold"):
        getattr(dut, name).value = 0
    dut.ar_user_partid.value = 0
    dut.cfg_read_cap.value = sum(128 << (8 * part) for part in range(partids))
    await reset(dut)

    bursts = deque()
    for _ in range(count):
        if full_line:
            shape = (0, beats, bus_bytes.bit_length() - 1, INCR)
        elif rng.random() < error_rate:
            shape = error_kind(rng, bus_bytes)
        else:
            shape = legal_burst(rng, bus_bytes)
        offset, length, size, burst = shape
        addr = 0x1000 * rng.randrange(64) + offset
        bursts.append(dict(id=rng.randrange(ids), addr=addr, len=length - 1, size=size, burst=burst))

    memory = {}
    pending = {}
    taken = deque()
    current = None
    hit_beats = deque()
    fill_beats = deque()
    fill_current = None
    busy = []
    errors = []
    done = 0
    open_burst = None
    cycle = 0
    quiet = 0
    while quiet < 50 and cycle < 200000 and len(errors) < 10:
        await FallingEdge(dut.clk)
        cycle += 1
        arready = int(dut.s_axi_arready.value)
        rvalid = int(dut.s_axi_rvalid.value)
        fill_ready = int(dut.fq_rd_ready.value)
        alloc = int(dut.alloc_valid.value)

        # drive
        if current is None and bursts:
            current = bursts.popleft()
        dut.s_axi_arvalid.value = int(current is not None)
        if current is not None:
            dut.s_axi_arid.value = current["id"]
            dut.s_axi_araddr.value = current["addr"]
            dut.s_axi_arlen.value = current["len"]
            dut.s_axi_arsize.value = current["size"]
            dut.s_axi_arburst.value = current["burst"]
        ready = int(rng.random() < ready_rate)
        dut.s_axi_rready.value = ready
        if hit_beats and hit_beats[0][0] <= cycle:
            _, handle, beat, data = hit_beats.popleft()
            dut.dt_rd_valid.value = 1
            dut.dt_rd_handle.value = handle
            dut.dt_rd_beat.value = beat
            dut.dt_rd_data.value = data
            dut.dt_rd_err.value = 0
        else:
            dut.dt_rd_valid.value = 0
        if fill_current is None and fill_beats and fill_beats[0][0] <= cycle:
            fill_current = fill_beats.popleft()
        dut.fq_rd_valid.value = int(fill_current is not None)
        if fill_current is not None:
            _, handle, beat, data = fill_current
            dut.fq_rd_handle.value = handle
            dut.fq_rd_beat.value = beat
            dut.fq_rd_data.value = data
            dut.fq_rd_err.value = 0

        # handshakes
        if current is not None and arready:
            record = dict(current)
            record["error"] = error_burst(
                record["addr"], record["len"] + 1, record["size"], record["burst"], bus_bytes
            )
            pending.setdefault(record["id"], deque()).append(record)
            taken.append(record)
            current = None
        if alloc:
            record = taken.popleft()
            if int(dut.alloc_issue.value) != int(not record["error"]):
                errors.append("%d: alloc_issue wrong for %x" % (cycle, record["addr"]))
            if not record["error"]:
                handle = int(dut.alloc_index.value)
                data = line_bytes(memory, record["addr"] // LINE_BYTES)
                if rng.random() < miss_rate:
                    start = cycle + rng.randint(10, 40)
                    queue = fill_beats
                else:
                    start = max(cycle + 8, hit_beats[-1][0] + 1 if hit_beats else 0)
                    queue = hit_beats
                for beat in range(beats):
                    value = int.from_bytes(data[beat * bus_bytes : (beat + 1) * bus_bytes], "little")
                    queue.append((start + beat, handle, beat, value))
        if fill_current is not None and fill_ready:
            fill_current = None

        busy.append(int(rvalid and ready))
        if rvalid and ready:
            arid = int(dut.s_axi_rid.value)
            queue = pending.get(arid)
            if not queue:
                errors.append("%d: R for ID %d with nothing outstanding" % (cycle, arid))
                continue
            record = queue[0]
            if open_burst is not None and open_burst is not record:
                errors.append("%d: R bursts interleaved" % cycle)
            open_burst = record
            index = record.setdefault("sent", 0)
            length = record["len"] + 1
            if int(dut.s_axi_rlast.value) != int(index == length - 1):
                errors.append("%d: RLAST wrong on beat %d of %d" % (cycle, index, length))
            resp = int(dut.s_axi_rresp.value)
            if resp != (SLVERR if record["error"] else OKAY):
                errors.append("%d: RRESP %d" % (cycle, resp))
            if not record["error"]:
                data = int(dut.s_axi_rdata.value)
                line = line_bytes(memory, record["addr"] // LINE_BYTES)
                lanes = burst_beats(record["addr"], length, record["size"], record["burst"], bus_bytes)[index]
                for byte_addr, lane in lanes:
                    if (data >> (8 * lane)) & 0xFF != line[byte_addr % LINE_BYTES]:
                        errors.append("%d: ID %d beat %d lane %d wrong" % (cycle, arid, index, lane))
                        break
            record["sent"] = index + 1
            if index == length - 1:
                queue.popleft()
                open_burst = None
                done += 1
        idle = not bursts and current is None and not any(pending.values())
        quiet = quiet + 1 if idle else 0

    assert not errors, "\n".join(errors)
    assert done == count, (done, count)
    return busy


@cocotb.test()
async def test_read_side_random(dut):
    """Every burst shape, hits and fills, random R back-pressure."""
    await read_traffic(dut, 800, 0.7, ids=6)


@cocotb.test()
async def test_read_side_rate(dut):
    """Back-to-back line beats keep R busy with full-line bursts over 16 IDs."""
    busy = await read_traffic(dut, 1000, 1.0, ids=16, full_line=True, miss_rate=0.0, error_rate=0.0)
    moving = [cycle for cycle, value in enumerate(busy) if value]
    window = busy[moving[50] : moving[-50]]
    ratio = sum(window) / len(window)
    dut._log.info("R busy %.3f", ratio)
    assert ratio >= 0.9, ratio


@cocotb.test()
async def test_read_side_partid_turns(dut):
    """R serves PARTIDs in turn: with two PARTIDs holding ready heads, one with
    twelve and one with four, their bursts alternate until the second is done."""
    bus_bytes = int(dut.DATA_W.value) // 8
    beats = 64 // bus_bytes
    partids = 1 << int(dut.PARTID_W.value)
    for name in ("s_axi_arvalid", "s_axi_rready", "dt_rd_valid", "fq_rd_valid", "fetch_valid", "fetch_new",
                 "fresh_hold"):
        getattr(dut, name).value = 0
    dut.ar_user_partid.value = 0
    dut.cfg_read_cap.value = sum(128 << (8 * part) for part in range(partids))
    await reset(dut)

    # one single-beat read per ID, so that every read is the head of its ID
    reads = [(arid, 1) for arid in range(12)] + [(12 + arid, 2) for arid in range(4)]
    partid_of = dict(reads)
    handles = []
    for arid, partid in reads:
        dut.s_axi_arvalid.value = 1
        dut.s_axi_arid.value = arid
        dut.s_axi_araddr.value = 0x1000 * arid
        dut.s_axi_arlen.value = 0
        dut.s_axi_arsize.value = bus_bytes.bit_length() - 1
        dut.s_axi_arburst.value = INCR
        dut.ar_user_partid.value = partid
        for _ in range(100):
            await FallingEdge(dut.clk)
            if int(dut.alloc_valid.value):
                handles.append(int(dut.alloc_index.value))
            if int(dut.s_axi_arready.value):
                break
        else:
            assert False, f"AR of ID {arid} not accepted within 100 cycles"
        dut.s_axi_arvalid.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        if int(dut.alloc_valid.value):
            handles.append(int(dut.alloc_index.value))
    assert len(handles) == len(reads), handles

    # all rows arrive while R is held, then R is released
    for handle in handles:
        for beat in range(beats):
            dut.dt_rd_valid.value = 1
            dut.dt_rd_handle.value = handle
            dut.dt_rd_beat.value = beat
            dut.dt_rd_data.value = handle
            dut.dt_rd_err.value = 0
            await FallingEdge(dut.clk)
    dut.dt_rd_valid.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk)
    # RREADY stays high, so a beat valid at a falling edge is taken at the next rising one
    dut.s_axi_rready.value = 1
    order = []
    for _ in range(200):
        if int(dut.s_axi_rvalid.value):
            order.append(partid_of[int(dut.s_axi_rid.value)])
        if len(order) == len(reads):
            break
        await FallingEdge(dut.clk)
    assert len(order) == len(reads), order

    # The R queue and the picked burst were filled before R was released, in
    # the order the rows arrived, so the turns are checked after them.
    settled = order[6:]
    last_quiet = max(k for k, partid in enumerate(settled) if partid == 2)
    for k in range(1, last_quiet + 1):
        assert not (settled[k] == 1 and settled[k - 1] == 1), \
            "PARTID 1 sent two bursts in a row while PARTID 2 had one ready: %s" % order
    dut._log.info("R order by PARTID %s", order)


# PARTID turns on R under RREADY patterns. A quiet PARTID's read is the head
# of its ID when its first row arrives, and from that cycle it may see at most
# one further burst of another PARTID presented on R before its own. A burst
# already presented in the arrival cycle is not counted.

STREAM_PARTID = 3
QUIET_PARTID = 1
STREAM_IDS = 16
STREAM_DEPTH = 2
QUIET_ID = 20
WARMUP = 12


async def send_read(dut, arid, addr, partid, bus_bytes, handles):
    dut.s_axi_arvalid.value = 1
    dut.s_axi_arid.value = arid
    dut.s_axi_araddr.value = addr
    dut.s_axi_arlen.value = 64 // bus_bytes - 1
    dut.s_axi_arsize.value = bus_bytes.bit_length() - 1
    dut.s_axi_arburst.value = INCR
    dut.ar_user_partid.value = partid
    for _ in range(100):
        await FallingEdge(dut.clk)
        if int(dut.alloc_valid.value):
            handles.append(int(dut.alloc_index.value))
        if int(dut.s_axi_arready.value):
            break
    else:
        assert False, f"AR of ID {arid} not accepted within 100 cycles"
    dut.s_axi_arvalid.value = 0


def drive_row(dut, handle, beat):
    dut.dt_rd_valid.value = 1
    dut.dt_rd_handle.value = handle
    dut.dt_rd_beat.value = beat
    dut.dt_rd_data.value = (handle << 8) | beat
    dut.dt_rd_err.value = 0


class ReadyPattern:
    """RREADY for one trial. A drop is placed at the first beat of the chosen
    kind presented at or after the trigger cycle, and lasts `length` cycles."""

    def __init__(self, kind, trigger=0, length=1, period=None):
        self.kind = kind
        self.trigger = trigger
        self.length = length
        self.period = period
        self.drop_start = None

    def ready(self, cycle, first, last):
        if self.period is not None:
            return self.period[cycle % len(self.period)]
        if self.kind == "high":
            return 1
        if self.drop_start is None and cycle >= self.trigger:
            if (self.kind == "last" and last) or (self.kind == "first" and first):
                self.drop_start = cycle
        if self.drop_start is not None and cycle < self.drop_start + self.length:
            return 0
        return 1


async def turn_trial(dut, pattern, arrival):
    """Stream heads ready with R held, then the pattern, and the quiet head's
    first row at `arrival`. Returns the stream bursts first presented after
    the arrival and before the quiet burst, the quiet burst's first cycle,
    and the cycles with RREADY high and with no beat among them while stream
    bursts wait."""
    bus_bytes = int(dut.DATA_W.value) // 8
    beats = 64 // bus_bytes
    partids = 1 << int(dut.PARTID_W.value)
    for name in ("s_axi_arvalid", "s_axi_rready", "dt_rd_valid", "fq_rd_valid", "fetch_valid", "fetch_new",
                 "fresh_hold"):
        getattr(dut, name).value = 0
    dut.ar_user_partid.value = 0
    dut.cfg_read_cap.value = sum(128 << (8 * part) for part in range(partids))
    await reset(dut)

    stream_handles = []
    for depth in range(STREAM_DEPTH):
        for arid in range(STREAM_IDS):
            await send_read(dut, arid, 0x1000 * (STREAM_IDS * depth + arid), STREAM_PARTID, bus_bytes,
                            stream_handles)
    quiet_handles = []
    await send_read(dut, QUIET_ID, 0x80000, QUIET_PARTID, bus_bytes, quiet_handles)
    for _ in range(4):
        await FallingEdge(dut.clk)
        if int(dut.alloc_valid.value):
            quiet_handles.append(int(dut.alloc_index.value))
    stream_handles += quiet_handles[:-1]
    quiet_handle = quiet_handles[-1]
    assert len(stream_handles) == STREAM_IDS * STREAM_DEPTH, stream_handles

    for handle in stream_handles:
        for beat in range(beats):
            drive_row(dut, handle, beat)
            await FallingEdge(dut.clk)
    dut.dt_rd_valid.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk)

    # Cycle n is the rising edge after the n-th falling edge, so what is seen
    # at a falling edge is what that edge presents
    presented = []
    ready_cycles = 0
    empty_cycles = 0
    sent = 0
    shown = False
    quiet_first = None
    quiet_done = False
    cycle = 0
    while not quiet_done:
        assert cycle < 2000, "quiet burst not sent within 2000 cycles"
        rvalid = int(dut.s_axi_rvalid.value)
        first = rvalid and sent == 0
        last = rvalid and int(dut.s_axi_rlast.value)
        ready = pattern.ready(cycle, first, last)
        dut.s_axi_rready.value = ready
        if ready and cycle >= WARMUP and quiet_first is None:
            ready_cycles += 1
            empty_cycles += int(not rvalid)
        if arrival <= cycle < arrival + beats:
            drive_row(dut, quiet_handle, cycle - arrival)
        else:
            dut.dt_rd_valid.value = 0
        if first and not shown:
            arid = int(dut.s_axi_rid.value)
            presented.append((cycle, arid))
            shown = True
            if arid == QUIET_ID:
                quiet_first = cycle
        if rvalid and ready:
            sent = 0 if last else sent + 1
            shown = not last
            if last and int(dut.s_axi_rid.value) == QUIET_ID:
                quiet_done = True
        await FallingEdge(dut.clk)
        cycle += 1
    dut.s_axi_rready.value = 0
    dut.dt_rd_valid.value = 0

    further = [(c, arid) for c, arid in presented if arid != QUIET_ID and arrival < c < quiet_first]
    return further, quiet_first, (empty_cycles, ready_cycles)


async def turn_sweep(dut, name, trials):
    """Runs (pattern, arrival) trials and checks the bound on each."""
    worst = 0
    failures = []
    counts = []
    empty = 0
    ready = 0
    for pattern, arrival in trials:
        further, quiet_first, (empty_cycles, ready_cycles) = await turn_trial(dut, pattern, arrival)
        empty += empty_cycles
        ready += ready_cycles
        counts.append(len(further))
        worst = max(worst, len(further))
        if len(further) > 1:
            failures.append("arrival %d, drop at %s: stream bursts %s before the quiet burst at %d"
                            % (arrival, pattern.drop_start, further, quiet_first))
    dut._log.info("%s: further stream bursts per trial %s, worst %d", name, counts, worst)
    dut._log.info("%s: no beat in %d of %d cycles with RREADY high (%.1f%%)", name, empty, ready,
                  100.0 * empty / max(1, ready))
    assert not failures, "%s: a quiet head waited for more than one further burst\n%s" % (
        name, "\n".join(failures))


def burst_beats_of(dut):
    return 64 // (int(dut.DATA_W.value) // 8)


@cocotb.test()
async def test_r_turn_last_beat_drop(dut):
    """RREADY low for one cycle on the last beat of a stream burst, with the
    quiet head arriving from a few cycles before the drop to after it."""
    beats = burst_beats_of(dut)
    trials = [(ReadyPattern("last", trigger=WARMUP + phase + lead), WARMUP + phase)
              for phase in range(beats) for lead in range(-4, 3)]
    await turn_sweep(dut, "last beat drop", trials)


@cocotb.test()
async def test_r_turn_first_beat_drop(dut):
    """RREADY low for one cycle on the first beat of a stream burst."""
    beats = burst_beats_of(dut)
    trials = [(ReadyPattern("first", trigger=WARMUP + phase + lead), WARMUP + phase)
              for phase in range(beats) for lead in range(-4, 3)]
    await turn_sweep(dut, "first beat drop", trials)


@cocotb.test()
async def test_r_turn_long_stall(dut):
    """RREADY low for 24 cycles from a last beat, the quiet head arriving
    before, early in, late in and at the end of the stall."""
    beats = burst_beats_of(dut)
    trials = []
    for phase in range(beats):
        for lead in (-3, -1, -12, -23, -24):
            trials.append((ReadyPattern("last", trigger=WARMUP + phase + lead, length=24), WARMUP + phase))
        trials.append((ReadyPattern("first", trigger=WARMUP + phase - 10, length=24), WARMUP + phase))
    await turn_sweep(dut, "long stall", trials)


@cocotb.test()
async def test_r_turn_alternating(dut):
    """RREADY high and low in turn, the quiet head arriving in every phase of
    a burst and of the pattern."""
    beats = burst_beats_of(dut)
    trials = [(ReadyPattern("periodic", period=(1, 0)), WARMUP + phase) for phase in range(4 * beats)]
    await turn_sweep(dut, "alternating", trials)


@cocotb.test()
async def test_r_turn_high_high_low(dut):
    """RREADY high, high, low repeating."""
    beats = burst_beats_of(dut)
    trials = [(ReadyPattern("periodic", period=(1, 1, 0)), WARMUP + phase) for phase in range(3 * beats)]
    await turn_sweep(dut, "high, high, low", trials)


@cocotb.test()
async def test_r_turn_ready_high(dut):
    """RREADY high throughout, the quiet head arriving in every phase of a
    stream burst."""
    beats = burst_beats_of(dut)
    trials = [(ReadyPattern("high"), WARMUP + phase) for phase in range(2 * beats)]
    await turn_sweep(dut, "RREADY high", trials)
