"""bll_ingress against the tagpipe and data-side model in ingress_model.py."""

import cocotb

from ingress_model import (
    ACCEPT,
    HOLD_WINDOW,
    ACCEPT_LATE,
    ADDRESS_QUEUE,
    FIXED,
    INCR,
    LINE_BYTES,
    NACK_LINE,
    NACK_MSHR,
    NACK_TGT,
    NACK_WBB,
    WRAP,
    Bench,
    error_burst,
)


def legal_burst(rng, bus_bytes, full_line=False):
    """A burst that stays in its line: (offset, length, size, burst)."""
    max_size = bus_bytes.bit_length() - 1
    if full_line:
        return 0, LINE_BYTES // bus_bytes, max_size, INCR
    size = rng.randint(0, max_size)
    step = 1 << size
    kind = rng.choice((INCR, INCR, WRAP, FIXED))
    if kind == FIXED:
        return rng.randrange(0, LINE_BYTES, step), 1, size, FIXED
    if kind == WRAP:
        lengths = [n for n in (2, 4, 8, 16) if n * step <= LINE_BYTES]
        if lengths:
            return rng.randrange(0, LINE_BYTES, step), rng.choice(lengths), size, WRAP
    offset = rng.randrange(0, LINE_BYTES)
    room = (LINE_BYTES - (offset - offset % step)) // step
    return offset, rng.randint(1, room), size, INCR


def error_kind(rng, bus_bytes):
    """A burst that must get SLVERR: (offset, length, size, burst)."""
    max_size = bus_bytes.bit_length() - 1
    choice = rng.randrange(5)
    if choice == 0:
        return 0x30, 4, 4 if bus_bytes >= 16 else 3, INCR
    if choice == 1:
        return 0, rng.randint(2, 4), 0, FIXED
    if choice == 2:
        return 8, 3, 3, WRAP
    if choice == 3:
        return 0, 1, max_size + 1, INCR
    return 0, rng.randint(1, 3), 0, 3


def spread_line(index, stride=0x1000):
    return (0x40000 + index * stride) // LINE_BYTES * LINE_BYTES


async def finish(bench, limit=30000):
    await bench.run_until_idle(limit)
    bench.report()


def mixed_policy(miss_rate=0.3, error_lines=(), late_rate=0.0):
    def policy(bench, req):
        rng = bench.rng
        if req["write"]:
            if rng.random() < late_rate:
                return ACCEPT_LATE, "error" if req["line"] in bench.late_error_lines else "ok"
            return ACCEPT, "hit"
        if req["line"] in error_lines:
            return ACCEPT, "error"
        return ACCEPT, "miss" if rng.random() < miss_rate else "hit"

    return policy


@cocotb.test()
async def test_read_bursts_in_order(dut):
    """Narrow, unaligned, WRAP and FIXED reads from 8 IDs return in AR order with the right lanes."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = bench.rng
    bench.r_ready_rate = 0.7
    bench.req_ready_rate = 0.8
    bench.ar_rate = 0.8
    bench.policy = mixed_policy(miss_rate=0.3)
    for index in range(600):
        arid = rng.randrange(8)
        offset, length, size, burst = legal_burst(rng, bench.bus_bytes)
        line = spread_line(rng.randrange(64))
        bench.read(arid, line + offset, length, size, burst, partid=rng.randrange(bench.num_partids))
    await finish(bench)
    assert bench.reads_done == 600


@cocotb.test()
async def test_error_bursts(dut):
    """Bursts that leave the line get SLVERR on every beat or one B, in order with their ID."""
    bench = Bench(dut, seed=12)
    await bench.start()
    rng = bench.rng
    bench.r_ready_rate = 0.6
    bench.b_ready_rate = 0.6
    bench.policy = mixed_policy(miss_rate=0.5)
    errors = 0
    for index in range(300):
        arid = rng.randrange(4)
        if rng.random() < 0.3:
            offset, length, size, burst = error_kind(rng, bench.bus_bytes)
            assert error_burst(offset, length, size, burst, bench.bus_bytes)
            errors += 1
        else:
            offset, length, size, burst = legal_burst(rng, bench.bus_bytes)
        line = spread_line(index % 16)
        bench.read(arid, line + offset, length, size, burst)
    bench.read(5, spread_line(1) + 0x10, 256, 0, INCR)
    for index in range(120):
        awid = rng.randrange(4)
        if rng.random() < 0.3:
            offset, length, size, burst = error_kind(rng, bench.bus_bytes)
        else:
            offset, length, size, burst = legal_burst(rng, bench.bus_bytes)
        bench.write(awid, spread_line(100 + awid) + offset, length, size, burst)
    await finish(bench)
    assert errors > 50
    assert bench.reads_done == 301
    assert bench.writes_done == 120
    for request in bench.requests:
        if request["write"]:
            assert request["mask"] != 0


@cocotb.test()
async def test_write_merge(dut):
    """W beats and strobes merge into one line request, ACCEPT_LATE waits for dt_wdone."""
    bench = Bench(dut, seed=13)
    await bench.start()
    rng = bench.rng
    bench.w_rate = 0.7
    bench.b_ready_rate = 0.7
    bench.req_ready_rate = 0.7
    bench.late_error_lines = {spread_line(200 + k) // LINE_BYTES for k in range(2)}
    bench.policy = mixed_policy(late_rate=0.4)
    lines = []
    for index in range(300):
        awid = rng.randrange(8)
        line = spread_line(200 + awid * 4 + rng.randrange(4))
        offset, length, size, burst = legal_burst(rng, bench.bus_bytes)
        strobe_rate = rng.choice((1.0, 0.5, 0.0)) if rng.random() < 0.2 else 1.0
        record = bench.write(awid, line + offset, length, size, burst, stash=rng.getrandbits(1), strobe_rate=strobe_rate)
        if line // LINE_BYTES in bench.late_error_lines:
            record["expect_slverr_if_late"] = True
        lines.append(line)
    bench.checks.append(mark_late_errors)
    await finish(bench)
    assert bench.writes_done == 300

    # model memory against bytes expected from the AXI bursts
    for line in sorted(set(lines)):
        address = line // LINE_BYTES
        if address in bench.late_error_lines:
            continue
        assert bench.line_data(bench.mem, address) == bench.line_data(bench.expected_mem, address), hex(line)

    # stash hint follows AWUSER[5]
    stashed = [r for r in bench.requests if r["write"] and r["stash"]]
    assert stashed, "no write carried the stash hint"

    # read every line back through the port
    bench.policy = mixed_policy(miss_rate=0.5)
    for line in sorted(set(lines)):
        if line // LINE_BYTES not in bench.late_error_lines:
            bench.read(1, line, LINE_BYTES // bench.bus_bytes)
    await finish(bench)


def mark_late_errors(bench, out):
    """Writes of lines with a late error get SLVERR when they were answered late with an error."""
    if bench.wdone_now is not None and bench.wdone_now[1]:
        handle = bench.wdone_now[0]
        req = bench.late_writes.pop(handle, None)
        if req is None:
            return
        for queue in bench.writes_pending.values():
            for record in queue:
                if (
                    record.get("expect_slverr_if_late")
                    and record["addr"] // LINE_BYTES == req["line"]
                    and not record.get("expect_slverr")
                    and record_matches(bench, record, req)
                ):
                    record["expect_slverr"] = True
                    return


def record_matches(bench, record, req):
    mask = 0
    for byte_addr in record["effect"]:
        mask |= 1 << (byte_addr % LINE_BYTES)
    return mask == req["mask"]


@cocotb.test()
async def test_nack_retry_order(dut):
    """Parked requests retry in sequence order per slot, with level wake-up, and nothing is lost."""
    bench = Bench(dut, seed=14)
    await bench.start()
    rng = bench.rng
    bench.r_ready_rate = 0.8
    bench.b_ready_rate = 0.8
    bench.req_ready_rate = 0.9
    bench.line_event_rate = 0.01
    bench.miss_delay = (10, 40)

    def levels(bench):
        if bench.cycle % 40 == 0:
            for part in range(bench.num_partids):
                bench.alloc_ok[part] = int(bench.rng.random() < 0.6)
            bench.fq_ok = int(bench.rng.random() < 0.6)
            bench.wbb_ok = int(bench.rng.random() < 0.6)

    bench.level_hook = levels
    full = LINE_BYTES // bench.bus_bytes

    def policy(bench, req):
        rng = bench.rng
        if req["write"]:
            if req["mask"] == (1 << LINE_BYTES) - 1:
                if not bench.fq_ok:
                    return NACK_MSHR, None
            elif not bench.wbb_ok:
                return NACK_WBB, None
            if rng.random() < 0.1:
                return NACK_LINE, None
            if rng.random() < 0.15:
                return ACCEPT_LATE, "retry" if rng.random() < 0.5 else "ok"
            return ACCEPT, "hit"
        missing = (req["line"] >> 6) & 1
        if missing and not bench.alloc_ok[req["partid"]]:
            return NACK_MSHR, None
        if rng.random() < 0.08:
            return rng.choice((NACK_TGT, NACK_LINE)), None
        if rng.random() < 0.05:
            return ACCEPT, "ecc"
        return ACCEPT, "miss" if missing else "hit"

    bench.policy = policy

    # reads of one ID to odd (missing) and even (hit) lines, writes of one ID to one line
    for index in range(500):
        arid = rng.randrange(6)
        line = spread_line(rng.randrange(40))
        offset, length, size, burst = legal_burst(rng, bench.bus_bytes)
        bench.read(arid, line + offset, length, size, burst, partid=arid % 3)
    for index in range(200):
        awid = rng.randrange(4)
        line = spread_line(300 + awid)
        if rng.random() < 0.4:
            bench.write(awid, line, full, partid=awid % 2)
        else:
            offset, length, size, burst = legal_burst(rng, bench.bus_bytes)
            bench.write(awid, line + offset, length, size, burst, partid=awid % 2)
    await finish(bench, limit=60000)
    assert bench.reads_done == 500
    assert bench.writes_done == 200
    assert bench.nack_count > 50, bench.nack_count
    assert bench.order_count > 0, "no NACK_ORDER was exercised"
    for code in (NACK_MSHR, NACK_TGT, NACK_LINE, NACK_WBB):
        assert bench.code_count.get(code, 0) > 5, (code, bench.code_count)
    assert bench.late_retries > 5, bench.late_retries
    for awid in range(4):
        address = spread_line(300 + awid) // LINE_BYTES
        assert bench.line_data(bench.mem, address) == bench.line_data(bench.expected_mem, address)


@cocotb.test()
async def test_partid_caps(dut):
    """A PARTID holds at most its OUTSTANDING limits past the address queues."""
    bench = Bench(dut, seed=15)
    bench.read_cap[3] = 4
    bench.write_cap[3] = 2
    bench.read_cap[1] = 9
    await bench.start()
    rng = bench.rng
    bench.miss_delay = (30, 80)
    bench.policy = mixed_policy(miss_rate=0.9)
    peak = {}

    def watch(bench, out):
        for part in (1, 3):
            peak[part] = max(peak.get(part, 0), bench.read_out[part])
        peak["w3"] = max(peak.get("w3", 0), bench.write_out[3])

    bench.checks.append(watch)
    for index in range(200):
        part = rng.choice((1, 3, 5))
        bench.read(rng.randrange(8), spread_line(index % 50), LINE_BYTES // bench.bus_bytes, partid=part)
    for index in range(40):
        bench.write(rng.randrange(4), spread_line(400 + index), 1, 0, INCR, partid=3)
    await finish(bench, limit=60000)
    assert 4 <= peak[3] <= 4 + ADDRESS_QUEUE, peak
    assert peak[1] <= 9 + ADDRESS_QUEUE, peak
    assert 2 <= peak["w3"] <= 2 + ADDRESS_QUEUE, peak


@cocotb.test()
async def test_hit_latency(dut):
    """AR to tagpipe in 2 cycles, dt_rd to R in 2, AR to first R beat within 14."""
    bench = Bench(dut, seed=16)
    await bench.start()
    await bench.run(5)
    marks = {}

    def watch(bench, out):
        if bench.ar_current is None and "ar" not in marks and bench.reads_pending.get(3):
            marks["ar"] = bench.reads_pending[3][0]["start"]
        if bench.requests and "req" not in marks:
            marks["req"] = bench.requests[0]["cycle"]
        if int(bench.dut.dt_rd_valid.value) and "dt" not in marks:
            marks["dt"] = bench.cycle
        if out["s_axi_rvalid"] and "r" not in marks:
            marks["r"] = bench.cycle

    bench.checks.append(watch)
    bench.read(3, spread_line(7), LINE_BYTES // bench.bus_bytes)
    await finish(bench)
    dut._log.info("latency marks %s", marks)
    assert marks["req"] - marks["ar"] <= 2, marks
    assert marks["r"] - marks["dt"] <= 2, marks
    assert bench.latencies_first_beat[0] <= 14, bench.latencies_first_beat


@cocotb.test()
async def test_hit_throughput(dut):
    """All-hit full-line reads over 16 IDs keep R at least 90% busy."""
    bench = Bench(dut, seed=17)
    await bench.start()
    rng = bench.rng
    count = 1500
    for index in range(count):
        bench.read(index % 16, spread_line(rng.randrange(256)), LINE_BYTES // bench.bus_bytes)
    await finish(bench)
    busy = [k for k, value in enumerate(bench.r_busy_log) if value]
    window = bench.r_busy_log[busy[100] : busy[-100]]
    ratio = sum(window) / len(window)
    dut._log.info("R busy %.3f over %d cycles", ratio, len(window))
    assert ratio >= 0.9, ratio


@cocotb.test()
async def test_partid_range(dut):
    """PARTIDs at or above NUM_PARTIDS are served as 0 and pulse partid_err once per handshake."""
    bench = Bench(dut, seed=18)
    await bench.start()
    rng = bench.rng
    for index in range(60):
        user = rng.randrange(32)
        bench.read(rng.randrange(4), spread_line(index), 1, 0, INCR, user_partid=user)
        bench.write(rng.randrange(4), spread_line(500 + index), 1, 0, INCR, user_partid=rng.randrange(32))
    await finish(bench)
    assert bench.partid_err_seen == bench.partid_err_expected
    if bench.num_partids < 32:
        assert bench.partid_err_expected > 0
    for request in bench.requests:
        assert request["partid"] < bench.num_partids


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic drops everything, and the port works again after init_done."""
    bench = Bench(dut, seed=19)
    await bench.start()
    bench.policy = mixed_policy(miss_rate=0.5)
    for index in range(40):
        bench.read(index % 4, spread_line(index), LINE_BYTES // bench.bus_bytes)
        bench.write(index % 4, spread_line(600 + index), 1, 0, INCR)
    await bench.run(60)

    # everything in flight is dropped with the reset
    fresh = Bench(dut, seed=20)
    await fresh.start(init_delay=10, clock=False)
    for index in range(40):
        fresh.read(index % 4, spread_line(index), LINE_BYTES // fresh.bus_bytes)
        fresh.write(index % 4, spread_line(700 + index), 1, 0, INCR)
    await finish(fresh)
    assert fresh.reads_done == 40 and fresh.writes_done == 40


@cocotb.test()
async def test_new_not_starved(dut):
    """Retries go first, but new requests of another PARTID still get through."""
    bench = Bench(dut, seed=21)
    await bench.start()
    bench.line_event_rate = 1.0
    refuse_until = 3000

    def policy(bench, req):
        if req["partid"] == 1 and bench.cycle < refuse_until:
            return NACK_TGT, None
        return ACCEPT, "hit"

    bench.policy = policy
    for arid in range(16):
        bench.read(arid, spread_line(arid), LINE_BYTES // bench.bus_bytes, partid=1)
    for index in range(200):
        bench.read(20 + index % 4, spread_line(100 + index % 50), LINE_BYTES // bench.bus_bytes, partid=2)
    while bench.cycle < refuse_until - 100:
        await bench.step()
    retries = bench.code_count.get(NACK_TGT, 0)
    served = sum(len(queue) for arid, queue in bench.reads_pending.items() if arid >= 20)
    dut._log.info("retries %d, PARTID 2 reads left %d at cycle %d", retries, served, bench.cycle)
    assert retries > 1000, retries
    assert served == 0 and not bench.ar_queue, served
    await finish(bench)
    assert bench.reads_done == 216


@cocotb.test()
async def test_mshr_hold_window(dut):
    """After a read is answered NACK_MSHR without credit, at most three new requests of its PARTID reach the tagpipe."""
    bench = Bench(dut, seed=22)
    await bench.start()
    rng = bench.rng
    held_part = 2
    state = {"held_from": None, "presented": None, "seen": set(), "after": 0, "worst": 0, "holds": 0}

    def policy(bench, req):
        if req["partid"] == held_part and not bench.alloc_ok[held_part]:
            return NACK_MSHR, None
        return ACCEPT, "hit"

    # Requests picked before the refusal was registered may still come, up
    # to HOLD_WINDOW of them, and nothing new of the PARTID after those.
    def watch(bench, out):
        rsp = bench.rsp_now
        if bench.alloc_ok[held_part]:
            state["held_from"] = None
        elif rsp is not None and rsp[2] == NACK_MSHR and not rsp[0] and state["held_from"] is None:
            state["held_from"] = bench.cycle
            state["holds"] += 1
            state["after"] = 0
        request = out.get("req")
        if out["ig_req_valid"] and state["presented"] is None:
            ident = (request["write"], request["slot"], request["seq"])
            since = state["held_from"]
            new = ident not in state["seen"]
            if new and request["partid"] == held_part and since is not None and since < bench.cycle:
                state["after"] += 1
                state["worst"] = max(state["worst"], state["after"])
            state["seen"].add(ident)
        state["presented"] = request if out["ig_req_valid"] and not bench.req_ready else None

    bench.policy = policy
    bench.checks.append(watch)
    full = LINE_BYTES // bench.bus_bytes
    for round_index in range(12):
        # slots and sequence numbers start again once the port is idle
        state["seen"].clear()
        bench.alloc_ok[held_part] = 0
        for index in range(12):
            bench.read(index, spread_line(round_index * 16 + index), full, partid=held_part)
        await bench.run(rng.randint(60, 90))
        bench.alloc_ok[held_part] = 1
        await bench.run_until_idle(5000)
    bench.report()
    dut._log.info("%d holds, at most %d new requests after a refusal", state["holds"], state["worst"])
    assert state["holds"] == 12, state["holds"]
    assert state["worst"] <= HOLD_WINDOW, "%d new requests of PARTID %d after its NACK_MSHR" % (
        state["worst"], held_part)
    assert bench.reads_done == 144


@cocotb.test()
async def test_partid_round_robin(dut):
    """PARTIDs with retries share the issue evenly, and a read held at the skid head by its limit does not stall it."""
    bench = Bench(dut, seed=23)
    bench.read_cap[3] = 2
    await bench.start()
    bench.line_event_rate = 1.0
    bench.miss_delay = (1500, 1500)
    refuse_until = 2500
    window = (100, 1400)

    def policy(bench, req):
        if req["partid"] == 3:
            return ACCEPT, "miss"
        if bench.cycle < refuse_until:
            return NACK_TGT, None
        return ACCEPT, "hit"

    bench.policy = policy
    full = LINE_BYTES // bench.bus_bytes
    for arid in range(20):
        bench.read(arid, spread_line(arid), full, partid=1)
    for arid in range(20, 26):
        bench.read(arid, spread_line(arid), full, partid=2)
    for arid in range(26, 29):
        bench.read(arid, spread_line(arid), full, partid=3)
    await bench.run(window[1] + 10)

    # PARTID 3 is at its limit with its third read at the skid head
    held = [req for req in bench.requests if req["partid"] == 3]
    assert len(held) == 2, "PARTID 3 issued %d reads before its misses returned" % len(held)

    # PARTID 1 has 20 IDs retrying and PARTID 2 six, and each gets half
    issued = [req["partid"] for req in bench.requests if window[0] <= req["cycle"] < window[1]]
    share = issued.count(2) / max(1, len(issued))
    longest = run = 0
    for previous, current in zip(issued, issued[1:]):
        run = run + 1 if previous == current == 1 else 0
        longest = max(longest, run + 1 if current == 1 else 0)
    dut._log.info("issues %d, PARTID 2 share %.3f, longest PARTID 1 run %d", len(issued), share, longest)
    assert len(issued) > 800, len(issued)
    assert share >= 0.4, "PARTID 2 got %.3f of the issue slots" % share
    assert longest <= 3, "PARTID 1 issued %d times in a row" % longest
    await finish(bench, limit=30000)
    assert bench.reads_done == 29


@cocotb.test()
async def test_refusal_younger_picked(dut):
    """A refused oldest request while younger ones of its ID are already picked or in flight keeps per-ID order."""
    bench = Bench(dut, seed=24)
    await bench.start()
    rng = bench.rng
    bench.ar_rate = 0.7
    bench.aw_rate = 0.7
    bench.req_ready_rate = 0.85
    bench.line_event_rate = 0.05
    full = LINE_BYTES // bench.bus_bytes
    refuse = {}

    # The first request of every group is refused once, with a code that
    # depends on the group. PARTID 3 keeps the table busy with retries, so
    # that the younger requests also go through the pick register.
    def policy(bench, req):
        line = req["line"]
        if line in refuse:
            how = refuse.pop(line)
            if how == "ecc":
                return ACCEPT, "ecc"
            if how == "late":
                return ACCEPT_LATE, "retry"
            return how, None
        if req["partid"] == 3 and bench.rng.random() < 0.5:
            return NACK_TGT, None
        return ACCEPT, "hit"

    bench.policy = policy
    read_codes = (NACK_MSHR, NACK_TGT, NACK_LINE, "ecc")
    write_codes = (NACK_WBB, NACK_LINE, "late")
    written = []
    for group in range(48):
        for arid in range(10, 14):
            bench.read(arid, spread_line(900 + group * 4 + arid), full, partid=3)
        first = spread_line(group * 8)
        refuse[first // LINE_BYTES] = read_codes[group % len(read_codes)]
        for index in range(4):
            bench.read(5, spread_line(group * 8 + index), full, partid=1)
        if group % 2 == 0:
            line = spread_line(700 + group)
            refuse[line // LINE_BYTES] = write_codes[(group // 2) % len(write_codes)]
            for index in range(3):
                offset, length, size, burst = legal_burst(rng, bench.bus_bytes)
                bench.write(2, line + offset, length, size, burst, partid=1)
            written.append(line)
    await finish(bench, limit=60000)
    assert bench.reads_done == 48 * 8
    assert bench.writes_done == 24 * 3
    assert not refuse, "requests never reached T4: %s" % sorted(refuse)[:4]
    assert bench.order_count > 0, "no younger request was refused NACK_ORDER"
    assert bench.after_refusal, "no younger request reached the tagpipe after a refusal"
    for line in written:
        address = line // LINE_BYTES
        assert bench.line_data(bench.mem, address) == bench.line_data(bench.expected_mem, address), hex(line)


@cocotb.test()
async def test_full_rob_parked(dut):
    """A ROB full of reads parked on NACK_MSHR holds no other PARTID's writes, and drains with credit for one MSHR."""
    bench = Bench(dut, seed=25)
    await bench.start()
    held_part = 2
    full = LINE_BYTES // bench.bus_bytes
    bench.alloc_ok[held_part] = 0
    peak = {"reads": 0}

    def policy(bench, req):
        if not req["write"] and req["partid"] == held_part and not bench.alloc_ok[held_part]:
            return NACK_MSHR, None
        return ACCEPT, "miss" if not req["write"] else "hit"

    def watch(bench, out):
        peak["reads"] = max(peak["reads"], bench.read_out[held_part])

    bench.policy = policy
    bench.checks.append(watch)
    for index in range(140):
        bench.read(index % 16, spread_line(index), full, partid=held_part)
    await bench.run(400)
    for index in range(20):
        bench.write(20 + index % 4, spread_line(600 + index), full, partid=3)
    for _ in range(3000):
        await bench.step()
        if bench.writes_done == 20:
            break
    dut._log.info("ROB holds %d reads of PARTID %d, %d writes done", peak["reads"], held_part, bench.writes_done)
    assert peak["reads"] >= 128, peak
    assert bench.reads_done == 0
    assert bench.writes_done == 20, "writes of PARTID 3 waited behind the parked reads"

    # credit comes back for one MSHR at a time
    bench.alloc_avail[held_part] = 1
    bench.alloc_ok[held_part] = 1
    await finish(bench, limit=30000)
    assert bench.reads_done == 140


@cocotb.test()
async def test_wakeup_at_park(dut):
    """A parked request retries on a level that rises as it is parked, or on a line event around its answer."""
    bench = Bench(dut, seed=26)
    await bench.start()
    full = LINE_BYTES // bench.bus_bytes
    cases = [("mshr", None), ("fq", None), ("wbb", None), ("event", -1), ("event", 0), ("event", 1)]
    state = {}

    def policy(bench, req):
        if req["line"] == state["line"] and "answer" not in state:
            state["answer"] = bench.cycle
            kind = state["kind"]
            if kind == "mshr":
                bench.alloc_ok[1] = 1
                return NACK_MSHR, None
            if kind == "fq":
                bench.fq_ok = 1
                return NACK_MSHR, None
            if kind == "wbb":
                bench.wbb_ok = 1
                return NACK_WBB, None
            return NACK_TGT, None
        return ACCEPT, "hit"

    # The line event is placed relative to the answer, which comes t4_delay
    # cycles after the handshake.
    def watch(bench, out):
        if state.get("kind") == "event" and "offset_placed" not in state and bench.pipe:
            due, req = bench.pipe[-1]
            if req["line"] == state["line"]:
                bench.line_event_at.add(due + state["offset"])
                state["offset_placed"] = True
        if "answer" in state and "retry" not in state and out["ig_req_valid"]:
            if out["req"]["line"] == state["line"]:
                state["retry"] = bench.cycle

    bench.policy = policy
    bench.checks.append(watch)
    delays = []
    for index, (kind, offset) in enumerate(cases):
        state.clear()
        state.update(kind=kind, offset=offset, line=spread_line(40 + index) // LINE_BYTES)
        bench.alloc_ok[1] = 0 if kind == "mshr" else 1
        bench.fq_ok = 0 if kind == "fq" else 1
        bench.wbb_ok = 0 if kind == "wbb" else 1
        address = spread_line(40 + index)
        if kind == "mshr" or kind == "event":
            bench.read(3, address, full, partid=1)
        elif kind == "fq":
            bench.write(3, address, full, partid=1)
        else:
            bench.write(3, address + 8, 1, 3, INCR, partid=1)
        await finish(bench)
        bench.line_event_at.clear()
        delays.append((kind, offset, state["retry"] - state["answer"]))
    dut._log.info("answer to retry: %s", delays)
    # the back-off alone takes 17 cycles or more
    for kind, offset, delay in delays:
        assert delay <= 12, (kind, offset, delay)


@cocotb.test()
async def test_fresh_read_behind_pick(dut):
    """A fresh read never passes an older read of its own ID that waits in the pick register."""
    bench = Bench(dut, seed=27)
    await bench.start()
    rng = bench.rng
    bench.line_event_rate = 0.3
    bench.ar_rate = 0.8
    bench.alloc_avail[5] = 1
    full = LINE_BYTES // bench.bus_bytes

    # PARTID 2 keeps the table busy with retries. PARTID 5 is refused now and
    # then, so its reads move between the table and the direct path.
    def policy(bench, req):
        if req["partid"] == 2 and bench.rng.random() < 0.6:
            return NACK_TGT, None
        if req["partid"] == 5 and bench.rng.random() < 0.2:
            return rng.choice((NACK_TGT, NACK_MSHR)), None
        return ACCEPT, "hit"

    bench.policy = policy
    for index in range(300):
        bench.read(40 + index % 12, spread_line(500 + index % 60), full, partid=2)
        arid = (index // 2) % 8
        bench.read(arid, spread_line(index % 40), full, partid=5)
    await finish(bench, limit=60000)
    assert bench.reads_done == 600


@cocotb.test()
async def test_late_retries_one_id(dut):
    """Late RETRYs of accepted reads and writes of one ID, at every distance from the pointer, are all retried."""
    bench = Bench(dut, seed=28)
    await bench.start()
    rng = bench.rng
    bench.line_event_rate = 0.1
    bench.req_ready_rate = 0.9
    full = LINE_BYTES // bench.bus_bytes

    def policy(bench, req):
        if req["write"]:
            if bench.rng.random() < 0.3:
                return ACCEPT_LATE, "retry"
            return ACCEPT, "hit"
        roll = bench.rng.random()
        if roll < 0.3:
            return ACCEPT, "ecc"
        if roll < 0.4:
            return NACK_TGT, None
        return ACCEPT, "hit"

    bench.policy = policy
    lines = [spread_line(800 + k) for k in range(2)]
    for index in range(300):
        bench.read(index % 2, spread_line(index % 30), full)
        if index % 3 == 0:
            offset, length, size, burst = legal_burst(rng, bench.bus_bytes)
            bench.write(6, lines[index % 2] + offset, length, size, burst)
    await finish(bench, limit=60000)
    assert bench.reads_done == 300
    assert bench.writes_done == 100
    assert bench.late_retries > 50, bench.late_retries
    for line in lines:
        address = line // LINE_BYTES
        assert bench.line_data(bench.mem, address) == bench.line_data(bench.expected_mem, address), hex(line)


@cocotb.test()
async def test_dormant_partids(dut):
    """PARTIDs whose waiting requests cannot go do not take issue cycles from a PARTID whose requests can."""
    bench = Bench(dut, seed=29)
    await bench.start()
    bench.line_event_rate = 1.0
    full = LINE_BYTES // bench.bus_bytes
    held = range(1, 9)
    refuse_until = 1600
    window = (400, 1400)
    for part in held:
        bench.alloc_ok[part] = 0

    # PARTIDs 1 to 8 each park a read for want of an MSHR, and a younger read
    # of the same ID is refused behind it. PARTID 9 retries as fast as it can.
    def policy(bench, req):
        if req["partid"] in held and not bench.alloc_ok[req["partid"]]:
            return NACK_MSHR, None
        if req["partid"] == 9 and bench.cycle < refuse_until:
            return NACK_TGT, None
        return ACCEPT, "hit"

    bench.policy = policy
    for part in held:
        for index in range(2):
            bench.read(part, spread_line(part * 4 + index), full, partid=part)
    for arid in range(20, 28):
        bench.read(arid, spread_line(arid), full, partid=9)
    await bench.run(window[1] + 10)
    issued = [req for req in bench.requests if req["partid"] == 9 and window[0] <= req["cycle"] < window[1]]
    rate = len(issued) / (window[1] - window[0])
    dut._log.info("PARTID 9 issues %.3f requests a cycle beside %d held PARTIDs", rate, len(held))
    assert bench.order_count >= len(held), bench.order_count
    assert rate >= 0.5, rate
    for part in held:
        bench.alloc_ok[part] = 1
    await finish(bench, limit=30000)
    assert bench.reads_done == 2 * len(held) + 8


@cocotb.test()
async def test_quiet_reads_beside_table(dut):
    """A quiet PARTID's reads reach the tagpipe within one cycle of the direct path while the table is busy."""
    bench = Bench(dut, seed=30)
    await bench.start()
    bench.line_event_rate = 1.0
    bench.ar_rate = 0.4
    full = LINE_BYTES // bench.bus_bytes
    refuse_until = 2500
    handshake = {}
    presented = {}

    def policy(bench, req):
        if req["partid"] == 2 and bench.cycle < refuse_until:
            return NACK_TGT, None
        return ACCEPT, "hit"

    def watch(bench, out):
        for queue in bench.reads_pending.values():
            if queue and queue[-1]["start"] == bench.cycle and queue[-1]["partid"] == 5:
                handshake[queue[-1]["addr"] // LINE_BYTES] = bench.cycle
        request = out.get("req")
        if out["ig_req_valid"] and request["partid"] == 5:
            presented.setdefault(request["line"], bench.cycle)

    bench.policy = policy
    bench.checks.append(watch)
    for arid in range(16):
        bench.read(40 + arid, spread_line(600 + arid), full, partid=2)
    await bench.run(100)
    for index in range(300):
        bench.read(index % 8, spread_line(1000 + index), full, partid=5)
    await bench.run(2000)
    busy = [req for req in bench.requests if req["partid"] == 2 and 200 <= req["cycle"] < 2000]
    await finish(bench, limit=30000)

    # AR handshake to ig_req for every read of PARTID 5 that found the skid
    # head free, because the read before it had left by then
    starts = sorted((cycle, line) for line, cycle in handshake.items())
    late = []
    for (_, previous), (start, line) in zip(starts, starts[1:]):
        if presented[previous] <= start + 1 and presented[line] - start > 3:
            late.append((start, presented[line]))
    dut._log.info("PARTID 2 issues %.3f a cycle, %d reads of PARTID 5, %d late %s",
                  len(busy) / 1800, len(starts), len(late), late[:5])
    assert len(busy) / 1800 >= 0.3, len(busy)
    assert len(starts) == 300
    assert not late, late[:5]
