#!/usr/bin/env python3
"""Writes pctl_mixes.json, the tenant mixes of the controller quality target."""

import argparse
import json
import random
from pathlib import Path

OUTPUT = Path(__file__).resolve().parent / "pctl_mixes.json"
MIXES = 40
SEED = 40
SLICES = 8
MONITORS = 8
PARTIDS = 32
POSITIONS = 16
COUNTER_MAX = 0xFFFFFFFF
SAMPLING = 64

DEFAULT_SETTINGS = {"margin": 0x0CCD, "cpi": 0x0100, "penalty": 200, "qos_limit": 0x0CCC}
OTHER_SETTINGS = [
    {"cpi": 0x0080},
    {"cpi": 0x0200},
    {"penalty": 100},
    {"penalty": 400},
    {"margin": 0x0000},
    {"margin": 0x1999},
    {"cpi": 0x0180, "penalty": 300},
]


def stack_profile(kind, rng):
    """Share of the tenant's samples at each stack position, and the miss share."""
    shares = [0.0] * POSITIONS
    if kind == "supplier":
        # small working set, or a stream that no capacity helps
        if rng.random() < 0.3:
            shares[0] = rng.uniform(0.0, 0.1)
            return shares, 1.0 - shares[0]
        width = rng.randint(1, 3)
        for d in range(width):
            shares[d] = rng.uniform(0.5, 1.0)
        miss = rng.uniform(0.05, 0.5)
    elif kind == "sensitive":
        # reuse spread over many positions, falling with depth
        width = rng.randint(5, 16)
        decay = rng.uniform(0.75, 1.0)
        for d in range(width):
            shares[d] = decay ** d * rng.uniform(0.6, 1.0)
        miss = rng.uniform(0.03, 0.25)
    else:
        # reuse beyond the equal share: a cliff that only a big partition reaches
        low = rng.randint(4, 11)
        high = rng.randint(low + 1, min(POSITIONS, low + 6))
        for d in range(low, high):
            shares[d] = rng.uniform(0.7, 1.0)
        shares[0] = rng.uniform(0.0, 0.1) * sum(shares)
        miss = rng.uniform(0.02, 0.2)
    total = sum(shares)
    return [(1.0 - miss) * share / total for share in shares], miss


def slice_counters(samples, shares, miss, rng):
    """Per-slice entries 0 to 17 (hits by position, misses, dropped)."""
    spread = [rng.uniform(0.8, 1.2) for _ in range(SLICES)]
    total = sum(spread)
    result = []
    for weight in spread:
        part = samples * weight / total
        entries = [min(COUNTER_MAX, int(round(part * share * rng.uniform(0.9, 1.1)))) for share in shares]
        entries.append(min(COUNTER_MAX, int(round(part * miss))))
        entries.append(rng.randint(0, 50))
        result.append(entries)
    return result


def make_mix(index, count, rng):
    settings = dict(DEFAULT_SETTINGS)
    if index % 5 == 4:
        settings.update(OTHER_SETTINGS[(index // 5) % len(OTHER_SETTINGS)])

    # tenant kinds, at least one thrashing candidate in most mixes
    kinds = [rng.choice(("supplier", "sensitive", "thrashing")) for _ in range(count)]
    if index % 8 != 7 and "thrashing" not in kinds:
        kinds[rng.randrange(count)] = "thrashing"

    # monitors and PARTIDs
    tenant_monitors = sorted(rng.sample(range(MONITORS), count))
    partids = rng.sample(range(PARTIDS), count)
    bindings = [[0, rng.randrange(PARTIDS)] for _ in range(MONITORS)]
    for monitor, partid in zip(tenant_monitors, partids):
        bindings[monitor] = [1, partid]
    for monitor in range(MONITORS):
        if monitor in tenant_monitors:
            continue
        earlier = [m for m in tenant_monitors if m < monitor]
        if earlier and rng.random() < 0.5:
            # a second monitor on a tenant's PARTID, which the controller ignores
            bindings[monitor] = [1, bindings[rng.choice(earlier)][1]]

    instructions = [rng.randrange(1 << 32) for _ in range(PARTIDS)]
    weights = [rng.randrange(256) for _ in range(PARTIDS)]
    weighted = index % 4 == 3
    counters = [[[0] * 18 for _ in range(SLICES)] for _ in range(MONITORS)]
    tenants = []
    for slot, (monitor, partid) in enumerate(zip(tenant_monitors, partids)):
        kind = kinds[slot]
        instructions[partid] = rng.randint(1_000_000, 8_000_000)
        weights[partid] = rng.choice((0, 1, 2, 3, 4)) if weighted else 1
        accesses_per_kilo = rng.uniform(2.0, 40.0)
        samples = instructions[partid] * accesses_per_kilo / 1000.0 / SAMPLING
        shares, miss = stack_profile(kind, rng)
        counters[monitor] = slice_counters(samples, shares, miss, rng)
        tenants.append({"monitor": monitor, "partid": partid, "kind": kind})

    # corner tenants in a few mixes
    if index == 9:
        idle = tenants[0]
        instructions[idle["partid"]] = 0
        counters[idle["monitor"]] = [[0] * 18 for _ in range(SLICES)]
        idle["kind"] = "idle"
    if index == 19:
        heavy = tenants[-1]
        counters[heavy["monitor"]] = [[COUNTER_MAX] * 16 + [COUNTER_MAX, 0] for _ in range(SLICES)]
        heavy["kind"] = "saturated"
    if index == 29:
        silent = tenants[1]
        instructions[silent["partid"]] = 0
        silent["kind"] = "no instructions"

    # duplicate and disabled monitors carry data the controller must ignore
    for monitor in range(MONITORS):
        if monitor not in tenant_monitors:
            counters[monitor] = [[rng.randrange(1000) for _ in range(18)] for _ in range(SLICES)]

    return {
        "name": "mix%02d" % index,
        "settings": settings,
        "bindings": bindings,
        "instructions": instructions,
        "weights": weights,
        "tenants": tenants,
        "counters": counters,
    }


def generate():
    rng = random.Random(SEED)
    mixes = [make_mix(index, 4 + index % 5, rng) for index in range(MIXES)]
    return {"generator": "dv/tests/cases/pctl_mixes.py", "mixes": mixes}


def dump(data):
    lines = ["{", '  "generator": %s,' % json.dumps(data["generator"]),
             '  "mixes": [']
    for number, mix in enumerate(data["mixes"]):
        lines.append("    " + json.dumps(mix, separators=(",", ":")) + ("," if number < len(data["mixes"]) - 1 else ""))
    lines += ["  ]", "}"]
    return "\n".join(lines) + "\n"


def load(path=OUTPUT):
    return json.loads(Path(path).read_text())["mixes"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="compare with the committed file instead of writing it")
    args = parser.parse_args()
    text = dump(generate())
    if args.check:
        if OUTPUT.read_text() != text:
            raise SystemExit("%s differs from the generator's output" % OUTPUT.name)
        return
    OUTPUT.write_text(text)


if __name__ == "__main__":
    main()
