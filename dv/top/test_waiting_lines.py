"""Random requests of every kind on a few lines whose read misses wait for MSHRs."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env import maintenance as mt  # noqa: E402
from dv.env.bench import run  # noqa: E402
from dv.model import axi  # noqa: E402
from test_mshr_progress import report, steady_misses  # noqa: E402
from test_reservations import CapWatch, mshr_field, set_config  # noqa: E402

TENANTS = (1, 2, 3, 4, 5)
AGGRESSOR = 6
AGGRESSOR_IDS = range(16)
AGGRESSOR_LATENCY = (450, 650)
LINE_LATENCY = (150, 400)
WRITE_LATENCY = (20, 80)
# Lines of the pool in each of its sets. The first holds more lines than
# ways, so it keeps missing.
POOL_SHAPE = (24, 8)
COLD_TAG = 200
REGULATED_BURST = 2
STASH_QUOTAS = (0, 1, 3)

KINDS = ("read", "partial read", "write", "partial write", "stash write", "partial stash write", "cold read")
WEIGHTS = (30, 12, 12, 24, 5, 5, 12)
READS = ("read", "partial read", "cold read")


def draw_tenants(rng):
    """Cap, reservation, workers and stash quota of each tenant, and the one
    tenant whose line reads are regulated."""
    tenants = {}
    reserved = rng.sample(TENANTS, 2)
    for partid in TENANTS:
        cap = rng.choice((1, 1, 2))
        tenants[partid] = dict(cap=cap, reserve=rng.randint(1, cap) if partid in reserved else 0,
                               workers=3, stash=rng.choice(STASH_QUOTAS))
    regulated = rng.choice([p for p in TENANTS if p not in reserved])
    return tenants, regulated


def draw_request(rng, pool, cold):
    kind = rng.choices(KINDS, WEIGHTS)[0]
    if kind == "cold read":
        return kind, cold(), 0, 64
    line = rng.choice(pool)
    if kind in ("read", "write", "stash write"):
        return kind, line, 0, 64
    if kind == "partial read":
        offset = rng.randrange(1, 64)
        return kind, line, offset, rng.randint(1, 64 - offset)

    # Two bytes at least, so that a write-through is traced to its write by its bytes
    offset = rng.randrange(63)
    length = rng.randint(2, min(40, 64 - offset))
    if offset == 0 and length == 64:
        length = 63
    return kind, line, offset, length


def traced_write_throughs(bench, lines):
    """(upstream write, memory write) pairs of the partial memory writes of lines,
    each traced to the one upstream write whose bytes it carries."""
    v = bench.variant
    sources = {}
    for txn in bench.monitor.aw_log:
        if txn.port == 0 and txn.data and txn.addr // 64 * 64 in lines:
            sources.setdefault(frozenset(txn.data.items()), []).append(txn)
    pairs, untraced = [], 0
    for request in bench.memory_writes:
        if request["slice"] != 0 or request["full"] or request["addr"] not in lines:
            continue
        data = {}
        for beat, (word, strobe) in enumerate(zip(request["data"], request["strobes"])):
            base = request["addr"] + beat * v.beat_bytes
            for lane in range(v.beat_bytes):
                if (strobe >> lane) & 1:
                    data[base + lane] = (word >> (8 * lane)) & 0xFF
        matches = sources.get(frozenset(data.items()), [])
        if len(matches) == 1:
            pairs.append((matches[0], request))
        else:
            untraced += 1
    return pairs, untraced


def overlapping_reads(bench):
    """Memory reads of one line of slice 0 whose AR-to-last-R spans overlap."""
    by_line = {}
    for request in bench.memory_read_log:
        if bench.variant.slice_of(request["addr"]) == 0:
            by_line.setdefault(request["addr"], []).append(request)
    problems = []
    for addr, reads in by_line.items():
        reads.sort(key=lambda q: q["cycle"])
        for first, second in zip(reads, reads[1:]):
            if first.get("last_r_cycle") is None or second["cycle"] <= first["last_r_cycle"]:
                problems.append(f"line {addr:#x}: memory read at {second['cycle']} while the one from "
                                f"{first['cycle']} was outstanding (last R {first.get('last_r_cycle')})")
    return problems


def most_in_window(cycles, rate, burst):
    """The window of memory reads that most exceeds rate x W + burst + 1, as
    (excess, count, first cycle, last cycle)."""
    cycles = sorted(cycles)
    worst = None
    for start in range(len(cycles)):
        for end in range(start, len(cycles)):
            count = end - start + 1
            window = cycles[end] - cycles[start] + 1
            excess = count - (rate * window + burst + 1)
            if worst is None or excess > worst[0]:
                worst = (excess, count, cycles[start], cycles[end])
    return worst


async def waiting_lines(bench, requests_per_worker=40, flush_chance=0.5):
    v = bench.variant
    rng = bench.rng
    port = bench.ports[0]
    memory = bench.memory[0]
    tenants, regulated = draw_tenants(rng)
    rate = rng.choice((0x0100, 0x0200, 0x0400))
    aggressor_cap = rng.choice((56, 58, 60))
    bench.stash_used = True

    # configuration
    fields = {f"p{p}": dict(mshr=mshr_field(t["reserve"], t["cap"]), stash_quota=t["stash"])
              for p, t in tenants.items()}
    fields[f"p{regulated}"]["fill_bw"] = (REGULATED_BURST << 16) | rate
    fields[f"p{AGGRESSOR}"] = dict(mshr=mshr_field(0, aggressor_cap))
    await set_config(bench, **fields)
    watch = CapWatch(bench, 0)

    # pool lines in the last 64 sets, which the aggressor leaves alone
    first_set = v.sets - 64 + rng.randrange(64 - len(POOL_SHAPE) + 1)
    pool_sets = [first_set + k for k in range(len(POOL_SHAPE))]
    pool = [bench.address(0, set_index, tag) for set_index, count in zip(pool_sets, POOL_SHAPE)
            for tag in range(count)]
    memory.set_latency(read=AGGRESSOR_LATENCY, write=WRITE_LATENCY)
    for addr in pool:
        memory.line_latency[addr // 64] = rng.randint(*LINE_LATENCY)
    cold_lines = []

    def cold():
        addr = bench.address(0, rng.choice(pool_sets), COLD_TAG + len(cold_lines))
        memory.line_latency[addr // 64] = rng.randint(*LINE_LATENCY)
        cold_lines.append(addr)
        return addr

    # the aggressor keeps more misses open than its cap
    stop = []
    aggressors, aggressor_served = await steady_misses(bench, AGGRESSOR, AGGRESSOR_IDS, 4, stop)
    await bench.cycles(AGGRESSOR_LATENCY[1])

    inflight = {p: 0 for p in TENANTS}
    finished = []

    async def worker(partid, ident):
        for _ in range(requests_per_worker):
            await bench.cycles(rng.randrange(40))
            kind, line, offset, length = draw_request(rng, pool, cold)
            inflight[partid] += 1
            ahead = inflight[partid]
            start = bench.cycle()
            if kind in READS:
                result = await port.read(line + offset, length, arid=ident, partid=partid)
            else:
                result = await port.write(line + offset, bench.random_bytes(length), awid=ident,
                                          partid=partid, stash=kind.startswith("stash"))
            inflight[partid] -= 1
            finished.append(dict(partid=partid, kind=kind, addr=line + offset, start=start, end=bench.cycle(),
                                 ahead=ahead))
            bench.expect(result.resp == axi.OKAY, f"{kind} of {line + offset:#x} by PARTID {partid} got "
                                                  f"{axi.RESP_NAMES[result.resp]}")

    ident = 16
    workers = []
    for partid, tenant in tenants.items():
        for _ in range(tenant["workers"]):
            workers.append(cocotb.start_soon(worker(partid, ident)))
            ident += 1

    # a flush of one tenant in mid-traffic
    flush = None
    if rng.random() < flush_chance:
        await bench.cycles(rng.randint(2000, 6000))
        command = mt.flush_partid(rng.choice(TENANTS))
        flush = await mt.start(bench, command, exact=False)
        await mt.wait_done(bench, flush, 8 * command.walk_bound(v, 64) + 20000)
        mt.check_done(bench, flush, quiet=False)

    for task in workers:
        await task
    stop.append(True)
    for task in aggressors:
        await task
    await bench.wait_quiet()

    # each request within its bound
    lifetime = max(LINE_LATENCY[1], AGGRESSOR_LATENCY[1]) + v.beats + 3
    write_wait = WRITE_LATENCY[1] + v.beats + 3
    step = lifetime + write_wait
    token = -(-(1 << 16) // rate)
    own = {p: -(-(t["workers"]) // t["cap"]) + 1 for p, t in tenants.items()}
    shared = max(own.values()) + 2
    tokens = (tenants[regulated]["workers"] + REGULATED_BURST + 1) * token
    late = []
    worst = {}
    for request in finished:
        tenant = tenants[request["partid"]]
        bound = (-(-request["ahead"] // tenant["cap"]) + 1 + shared) * step + tokens
        took = request["end"] - request["start"]
        ratio = took / bound
        if ratio > worst.get(request["partid"], (0,))[0]:
            worst[request["partid"]] = (ratio, took, bound)
        if took > bound:
            late.append(f"{request['kind']} of {request['addr']:#x} by PARTID {request['partid']} at "
                        f"{request['start']} took {took} cycles, bound {bound}")
    bench.expect(not late, f"{len(late)} requests over their bound: {late[:4]}")

    # one memory read of a line at a time
    overlaps = overlapping_reads(bench)
    bench.expect(not overlaps, f"{len(overlaps)} overlapping memory reads of one line: {overlaps[:4]}")

    # a write-through answered before a line read goes out reaches memory first
    lines = set(pool) | set(cold_lines)
    pairs, untraced = traced_write_throughs(bench, lines)
    reads_by_line = {}
    for request in bench.memory_read_log:
        reads_by_line.setdefault(request["addr"], []).append(request)
    early = []
    followed = 0
    for write, through in pairs:
        line = through["addr"]
        b_cycle = through["port_request"].get("b_cycle")
        later = [q for q in reads_by_line.get(line, ())
                 if write.b_cycle is not None and write.b_cycle < q["cycle"]]
        for request in later:
            if b_cycle is None or b_cycle >= request["cycle"]:
                early.append(f"line {line:#x}: memory read at {request['cycle']} (PARTID "
                             f"{request['user'] & 0x1F}), the write-through of the write with B at "
                             f"{write.b_cycle} (PARTID {write.user & 0x1F}) has its memory AW at "
                             f"{through['cycle']} and B at {b_cycle}")

        # stimulus: a read of the line accepted before the write's B still open
        # when the line read went out
        if later and any(t.port == 0 and t.addr // 64 * 64 == line and t.ar_cycle < write.b_cycle
                         and t.done_cycle is not None and t.done_cycle > later[0]["cycle"]
                         for t in bench.read_log):
            followed += 1
    bench.expect(not early, f"{len(early)} line reads went to memory before the B of a write-through "
                            f"answered earlier: {early[:4]}")

    # stimulus: line reads that served reads of several PARTIDs
    joined = 0
    for request in bench.memory_read_log:
        if request["addr"] not in lines or "last_r_cycle" not in request:
            continue
        readers = {t.user & 0x1F for t in bench.read_log
                   if t.port == 0 and t.addr // 64 * 64 == request["addr"] and t.ar_cycle <= request["cycle"]
                   and t.done_cycle is not None and t.done_cycle >= request["last_r_cycle"]}
        joined += len(readers - {request["user"] & 0x1F}) > 0

    # stimulus: reads that waited across a whole-line write of their line and
    # needed no line read of their own
    whole = [t for t in bench.monitor.aw_log if t.port == 0 and t.full_line() and t.b_cycle is not None]
    covered = 0
    for txn in bench.read_log:
        line = txn.addr // 64 * 64
        if txn.port != 0 or txn.done_cycle is None or line not in lines or txn.done_cycle - txn.ar_cycle < 100:
            continue
        if any(q["cycle"] >= txn.ar_cycle and q["cycle"] <= txn.done_cycle for q in reads_by_line.get(line, ())):
            continue
        covered += any(w.addr == line and txn.ar_cycle < w.aw_cycle and w.b_cycle < txn.done_cycle for w in whole)

    # Reads that saw their line read from memory twice. A refused read is
    # retried at a time the specification leaves open, so this is reported only.
    refetched = 0
    for txn in bench.read_log:
        if txn.port != 0 or txn.done_cycle is None or txn.addr // 64 * 64 not in lines:
            continue
        fetches = [q for q in reads_by_line.get(txn.addr // 64 * 64, ())
                   if txn.ar_cycle <= q["cycle"] and q.get("last_r_cycle", txn.done_cycle) < txn.done_cycle]
        refetched += len(fetches) > 1

    bench.expect(followed and joined, f"the traffic never made a read wait on a write-through ({followed}) or "
                                      f"served reads of several PARTIDs from one line read ({joined})")

    # the regulated tenant's line reads within its bucket
    cycles = [q["cycle"] for q in bench.memory_read_log if q["user"] & 0x1F == regulated]
    if cycles:
        excess, count, first, last = most_in_window(cycles, rate / (1 << 16), REGULATED_BURST)
        bench.expect(excess <= 0, f"PARTID {regulated} issued {count} line reads from cycle {first} to {last}, "
                                  f"more than RATE {rate:#x} and BURST {REGULATED_BURST} allow")

    # The flushed tenant's line reads issued before the GO, and those that its
    # reads accepted before the GO went on to issue, end before MAINT_DONE
    if flush is not None:
        flushed = flush.command.partid
        open_at_done = [q for q in bench.memory_read_log if q["user"] & 0x1F == flushed
                        and q["cycle"] < flush.go_cycle and q.get("last_r_cycle", flush.done_cycle)
                        >= flush.done_cycle]
        for txn in bench.read_log:
            if txn.user & 0x1F != flushed or txn.ar_cycle >= flush.go_cycle or txn.port != 0:
                continue
            line = txn.addr // 64 * 64
            fetch = next((q for q in bench.memory_read_log if q["addr"] == line and q["cycle"] >= txn.ar_cycle),
                         None)
            if fetch is None or fetch["user"] & 0x1F != flushed or fetch["cycle"] > txn.done_cycle:
                continue
            if fetch.get("last_r_cycle", flush.done_cycle) >= flush.done_cycle:
                open_at_done.append(fetch)
        bench.expect(not open_at_done, f"MAINT_DONE of {flush.command} at {flush.done_cycle} (GO at "
                                       f"{flush.go_cycle}) before the last R beat of line reads of PARTID "
                                       f"{flushed} allocated or waiting before the GO: "
                                       + ", ".join(f"{q['addr']:#x} AR {q['cycle']} last R "
                                                   f"{q.get('last_r_cycle')}" for q in open_at_done[:4]))

    # read back the pool
    for addr in pool:
        await port.read(addr, 64, arid=1, partid=0)

    kinds = {kind: sum(1 for r in finished if r["kind"] == kind) for kind in KINDS}
    reads = {p: sum(1 for q in bench.memory_read_log if q["user"] & 0x1F == p) for p in TENANTS}
    fractions = {p: (round(w[0], 2), w[1], w[2]) for p, w in sorted(worst.items())}
    flush_text = f"FLUSH_PARTID of {flush.command.partid} from {flush.go_cycle} to {flush.done_cycle}" if flush \
        else "no flush"
    report(bench, f"waiting lines ({v.name}): tenants {tenants}, PARTID {regulated} at RATE {rate:#x}, "
                  f"aggressor cap {aggressor_cap} with {aggressor_served[0]} reads served, highest outstanding "
                  f"{watch.highest}; requests {kinds}; memory reads per tenant {reads}; {len(pairs)} "
                  f"write-throughs traced ({untraced} not), {followed} line reads that an upstream read waited "
                  f"on went to memory after a write-through's B, {joined} served reads of another PARTID, "
                  f"{covered} reads waited across a whole-line write and needed no line read, {refetched} reads "
                  f"saw two line reads of their line; worst fraction of the bound per PARTID (fraction, cycles, "
                  f"bound) {fractions}; {flush_text}")


@cocotb.test()
async def test_waiting_lines_random(dut):
    await run(dut, waiting_lines, budget=200000)
