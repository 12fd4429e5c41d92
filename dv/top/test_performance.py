"""Hit latency and R channel use on hits, measured against the targets."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import run  # noqa: E402

HIT_LATENCY_TARGET = 14
R_BUSY_TARGET = 0.90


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
