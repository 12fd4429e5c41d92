"""Hit latency, R channel use on hits and line bandwidth, measured against the targets."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import run  # noqa: E402
from dv.model.variant import LINE_BYTES, WAYS  # noqa: E402

HIT_LATENCY_TARGET = 14
R_BUSY_TARGET = 0.90

# Edge is held to 0.24, because its 128-bit memory port carries at most 0.25
# lines a cycle.
MISS_BANDWIDTH_TARGET = {"srv": 0.32, "edge": 0.24}
WRITEBACK_BANDWIDTH_TARGET = {"srv": 0.32, "edge": 0.24}

# Set-up of the bandwidth targets
READ_LATENCY = 197
WRITE_LATENCY = 195
STREAM_PARTID = 1
STREAM_SETS = range(256, 320)
STREAM_OPEN = 120
STREAM_IDS = 32
RAMP = 700
WINDOW = 1800
PROBE_SET = 200


def report(bench, text):
    bench.log.info(text)
    print(text)


async def hit_latency(bench):
    port = bench.ports[0]
    lines = [bench.address(0, 500 + k, 0) for k in range(8)]
    for addr in lines:
        await port.read(addr, 64, arid=1, partid=1)
    await bench.wait_quiet()

    # one read at a time, so every hit is unloaded
    latencies = []
    for k, addr in enumerate(lines):
        await port.read(addr, 64, arid=k, partid=1)
        txn = bench.read_log[-1]
        latencies.append(txn.beats[0][0] - txn.ar_cycle)
    worst = max(latencies)
    report(bench, f"hit latency {worst} cycles worst, {sum(latencies) / len(latencies):.1f} mean "
                  f"(target at most {HIT_LATENCY_TARGET})")
    bench.expect(worst <= HIT_LATENCY_TARGET, f"hit latency {worst} cycles, target {HIT_LATENCY_TARGET}")


@cocotb.test()
async def test_hit_latency(dut):
    await run(dut, hit_latency, budget=20000)


async def r_busy_all_hits(bench):
    port = bench.ports[0]
    v = bench.variant
    lines = [bench.address(0, 600 + k % 64, k // 64) for k in range(64)]
    for k in range(0, len(lines), 16):
        events = [port.start_read(addr, 64, arid=j, partid=1) for j, addr in enumerate(lines[k:k + 16])]
        for event in events:
            await event.wait()
    await bench.wait_quiet()

    # full-line hits over 16 IDs, many outstanding
    first = len(bench.read_log)
    events = [port.start_read(lines[(k * 7) % 64], 64, arid=k % 16, partid=1) for k in range(384)]
    for event in events:
        await event.wait()
    beats = sorted(cycle for txn in bench.read_log[first:] for cycle, _, _, _ in txn.beats)
    start, end = beats[0] + 40, beats[-1] - 40
    busy = sum(1 for cycle in beats if start <= cycle < end) / max(1, end - start)
    report(bench, f"R channel busy {100 * busy:.1f}% on all-hit reads over 16 IDs "
                  f"({v.name}, target at least {100 * R_BUSY_TARGET:.0f}% per srv slice)")
    if v.name == "srv":
        bench.expect(busy >= R_BUSY_TARGET, f"R busy {100 * busy:.1f}% below {100 * R_BUSY_TARGET:.0f}%")


@cocotb.test()
async def test_r_busy_all_hits(dut):
    await run(dut, r_busy_all_hits, budget=30000)


async def memory_at_target_latency(bench):
    """Set the target's memory latencies and measure both at the port, on one
    unloaded fill whose victim is dirty."""
    port = bench.ports[0]
    v = bench.variant
    # The model's write latency stops a cycle short of the B, so one less is set
    bench.memory[0].set_latency(read=(READ_LATENCY, READ_LATENCY), write=(WRITE_LATENCY - 1, WRITE_LATENCY - 1))
    for way in range(WAYS):
        await port.write(bench.address(0, PROBE_SET, way), bench.random_bytes(LINE_BYTES), awid=1,
                         partid=STREAM_PARTID)
    await bench.wait_quiet()

    first_read, first_write = len(bench.memory_read_log), len(bench.memory_write_log)
    await port.read(bench.address(0, PROBE_SET, WAYS), LINE_BYTES, arid=1, partid=STREAM_PARTID)
    await writebacks_answered(bench, first_write, 1)
    reads = bench.memory_read_log[first_read:]
    writes = bench.memory_write_log[first_write:]
    assert len(reads) == 1 and len(writes) == 1, \
        f"probe fill gave {len(reads)} memory reads and {len(writes)} writes, expected one of each"
    read, write = reads[0], writes[0]
    first_beat = read["first_r_cycle"] - read["cycle"]
    last_beat = read["last_r_cycle"] - read["cycle"]
    response = write["b_cycle"] - write["last_w_cycle"]
    report(bench, f"memory at the port: first R beat {first_beat} cycles after AR, last {last_beat}, "
                  f"B {response} cycles after the last W beat")
    assert first_beat == READ_LATENCY and last_beat == READ_LATENCY + v.beats - 1, \
        f"memory answers a read in {first_beat} to {last_beat} cycles, the set-up needs {READ_LATENCY} " \
        f"and {v.beats} beats back to back"
    assert response == WRITE_LATENCY, \
        f"memory answers a write in {response} cycles, the set-up needs {WRITE_LATENCY}"


async def writebacks_answered(bench, first, count):
    """Wait for count memory writes from log entry first on to get their B. The
    slice may place a victim's write after the read that evicted it has returned."""
    def answered():
        writes = bench.memory_write_log[first:]
        return len(writes) >= count and all("b_cycle" in w for w in writes)
    await bench.until(answered, limit=4 * WRITE_LATENCY, what=f"B of {count} memory writes")
    await bench.wait_quiet()


async def line_stream(bench, addresses):
    """Whole-line reads, STREAM_OPEN open over STREAM_IDS ARIDs, each presented as
    soon as an older one returns. Returns the cycle each read was presented."""
    port = bench.ports[0]
    pending = iter(enumerate(addresses))
    first = len(bench.read_log)
    presented = []

    async def reader():
        for k, addr in pending:
            presented.append(bench.cycle())
            await port.read(addr, LINE_BYTES, arid=k % STREAM_IDS, partid=STREAM_PARTID)

    readers = [cocotb.start_soon(reader()) for _ in range(STREAM_OPEN)]
    for task in readers:
        await task
    await bench.wait_quiet()

    reads = bench.read_log[first:]
    returned = [t for t in reads if getattr(t, "done_cycle", None) is not None]
    assert len(reads) == len(addresses) and len(returned) == len(addresses), \
        f"{len(returned)} of {len(addresses)} reads returned ({len(reads)} accepted)"
    return presented


def stream_window(presented):
    """The measured window, after the ramp. Every read must still be open or
    replaced through it, so the last read is presented after it ends."""
    start = presented[0] + RAMP
    end = start + WINDOW
    assert presented[-1] >= end, f"the last read was presented in cycle {presented[-1]}, before the " \
                                 f"window ends in cycle {end}, so the stream drained inside it"
    return start, end


def stream_addresses(first_tag):
    return [(set_index, first_tag + k) for k in range(WAYS) for set_index in STREAM_SETS]


def late_answers(reads, writes):
    """Memory never answers early. Under load a first R beat can come later,
    because the beats of an earlier line are still on R."""
    early = [q for q in reads if q["first_r_cycle"] - q["cycle"] < READ_LATENCY]
    early += [w for w in writes if w["b_cycle"] - w["last_w_cycle"] < WRITE_LATENCY]
    assert not early, f"{len(early)} memory answers came earlier than the set-up allows, first {early[0]}"
    read_delays = [q["first_r_cycle"] - q["cycle"] - READ_LATENCY for q in reads]
    write_delays = [w["b_cycle"] - w["last_w_cycle"] - WRITE_LATENCY for w in writes]
    text = f"{sum(1 for d in read_delays if d)} of {len(reads)} first R beats late, by up to {max(read_delays)}"
    if writes:
        text += f", {sum(1 for d in write_delays if d)} of {len(writes)} B late"
    return text


def reuse_gaps(reads, start, end):
    """Cycles from the last R handshake of a memory read to the next AR
    handshake of its ID, for the ARs in the window, as gap:count pairs."""
    last = {}
    gaps = {}
    for q in sorted(reads, key=lambda q: q["cycle"]):
        before = last.get(q["id"])
        if before is not None and before.get("last_r_cycle") is not None and start <= q["cycle"] < end:
            gap = q["cycle"] - before["last_r_cycle"]
            gaps[gap] = gaps.get(gap, 0) + 1
        last[q["id"]] = q
    return " ".join(f"{gap}:{count}" for gap, count in sorted(gaps.items()))


def window_steps(cycles, start, step=200):
    counts = [0] * (WINDOW // step)
    for cycle in cycles:
        if start <= cycle < start + WINDOW:
            counts[(cycle - start) // step] += 1
    return " ".join(str(count) for count in counts)


async def line_miss_bandwidth(bench):
    await memory_at_target_latency(bench)
    addresses = [bench.address(0, s, t) for s, t in stream_addresses(0)]
    first_fill = len(bench.memory_read_log)

    presented = await line_stream(bench, addresses)

    # Each line fetched once
    fills = bench.memory_read_log[first_fill:]
    assert sorted(q["addr"] for q in fills) == sorted(addresses), \
        f"{len(fills)} memory reads for {len(addresses)} distinct lines"

    start, end = stream_window(presented)
    handshakes = [q["cycle"] for q in fills]
    count = sum(1 for cycle in handshakes if start <= cycle < end)
    rate = count / WINDOW
    target = MISS_BANDWIDTH_TARGET[bench.variant.name]
    report(bench, f"line miss bandwidth {rate:.3f} lines a cycle, {count} AR handshakes at the memory port "
                  f"in cycles {start} to {end} ({bench.variant.name} needs at least {target})")
    report(bench, f"AR handshakes per 200 cycles of the window {window_steps(handshakes, start)}, "
                  f"{late_answers(fills, [])}")
    report(bench, f"cycles from the last R handshake of an ID to its next AR handshake (gap:count) "
                  f"{reuse_gaps(bench.memory_read_log, start, end)}")
    bench.check_target("miss_bandwidth", rate >= target, f"line miss bandwidth {rate:.3f} below {target}")


@cocotb.test()
async def test_line_miss_bandwidth(dut):
    await run(dut, line_miss_bandwidth, budget=40000)


async def line_writeback_bandwidth(bench):
    port = bench.ports[0]
    v = bench.variant
    await memory_at_target_latency(bench)

    # whole-line write misses make every way of the stream sets dirty
    first_write = len(bench.memory_write_log)
    written = {bench.address(0, s, t): bench.random_bytes(LINE_BYTES) for s, t in stream_addresses(0)}
    lines = list(written)
    for k in range(0, len(lines), len(STREAM_SETS)):
        events = [port.start_write(addr, written[addr], awid=j % 16, partid=STREAM_PARTID)
                  for j, addr in enumerate(lines[k:k + len(STREAM_SETS)])]
        for event in events:
            await event.wait()
    await bench.wait_quiet()
    assert len(bench.memory_write_log) == first_write, "whole-line writes of empty sets reached memory"
    entries = {addr: bench.backdoor.find(addr) for addr in lines}
    clean = [addr for addr, entry in entries.items() if entry is None or not entry.dirty]
    assert not clean, f"{len(clean)} written lines are not held dirty before the stream, first {clean[0]:#x}"

    # Each set then takes as many new lines as it has ways, and each fill evicts
    # one of the written lines.
    addresses = [bench.address(0, s, t) for s, t in stream_addresses(WAYS)]
    first_fill = len(bench.memory_read_log)

    presented = await line_stream(bench, addresses)
    await writebacks_answered(bench, first_write, len(lines))

    fills = bench.memory_read_log[first_fill:]
    assert sorted(q["addr"] for q in fills) == sorted(addresses), \
        f"{len(fills)} memory reads for {len(addresses)} distinct lines"
    writebacks = bench.memory_write_log[first_write:]
    assert sorted(w["addr"] for w in writebacks) == sorted(lines), \
        f"{len(writebacks)} memory writes for {len(lines)} dirty victims"
    for w in writebacks:
        data = b"".join(beat[0].to_bytes(v.beat_bytes, "little") for beat in w["beats"])
        full = all(beat[1] == (1 << v.beat_bytes) - 1 for beat in w["beats"])
        assert full and data == written[w["addr"]], f"writeback of {w['addr']:#x} is not the line written there"

    start, end = stream_window(presented)
    handshakes = [w["cycle"] for w in writebacks]
    count = sum(1 for cycle in handshakes if start <= cycle < end)
    responses = sum(1 for w in writebacks if start <= w["b_cycle"] < end)
    reads = sum(1 for q in fills if start <= q["cycle"] < end)
    rate = count / WINDOW
    target = WRITEBACK_BANDWIDTH_TARGET[v.name]
    report(bench, f"line writeback bandwidth {rate:.3f} lines a cycle, {count} AW handshakes at the memory port "
                  f"in cycles {start} to {end}, with {responses} B and {reads} AR handshakes "
                  f"({v.name} needs at least {target})")
    report(bench, f"AW handshakes per 200 cycles of the window {window_steps(handshakes, start)}, "
                  f"{late_answers(fills, writebacks)}")
    bench.check_target("writeback_bandwidth", rate >= target,
                       f"line writeback bandwidth {rate:.3f} below {target}")


@cocotb.test()
async def test_line_writeback_bandwidth(dut):
    await run(dut, line_writeback_bandwidth, budget=60000)
