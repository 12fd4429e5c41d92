"""Checks of the controller model and the reference search that need no simulation."""

import importlib.util
import random
from pathlib import Path

import cocotb

from model import pctl_model as pctl
from model.pctl_search import brute_force, qos_figure, search

ROOT = Path(__file__).resolve().parents[3]
MIX_GENERATOR = ROOT / "dv" / "tests" / "cases" / "pctl_mixes.py"


def worked_example_inputs():
    """The four tenants of the worked example, all counts in slice 0."""
    tables = [
        ({0: 4000, 1: 2000}, 500),
        ({d: 600 for d in range(8)}, 800),
        ({0: 1000, 8: 2500, 9: 2500, 10: 2500, 11: 2500}, 400),
        ({6: 2000, 7: 2000, 8: 2000, 9: 2000}, 600),
    ]
    counters = []
    for hits, misses in tables:
        entries = [hits.get(d, 0) for d in range(16)] + [misses, 0]
        counters.append([entries] + [[0] * pctl.MONITOR_ENTRIES for _ in range(7)])
    counters += [[[0] * pctl.MONITOR_ENTRIES for _ in range(8)] for _ in range(4)]
    bindings = [(1, t) for t in range(4)] + [(0, 0)] * 4
    instructions = [4_000_000, 3_000_000, 2_000_000, 2_500_000] + [0] * 28
    return bindings, counters, instructions, [1] * 32


def check_worked_example():
    decision = pctl.decide(*worked_example_inputs())
    problems = []

    def expect(what, seen, wanted):
        if seen != wanted:
            problems.append("%s: %s, expected %s" % (what, seen, wanted))

    tenant = decision.tenants[2]
    expect("thr of tenant 2", tenant.thr,
           [0x376] + [0x3CA] * 8 + [0x4F7, 0x732, 0xD16] + [0x47E8] * 5)
    expect("step 3", [(t.baseline, t.guarantee, t.expand, t.shrink, t.supplier) for t in decision.tenants],
           [(0x6276, 2, 2, 2, True), (0x1178, 4, 8, 0, False), (0x3CA, 1, 12, 0, False),
            (0x5AF, 0, 10, 0, False)])
    expect("thrashing", (decision.thrashing, decision.passes), ([1, 2, 3], 1))
    expect("partitions", decision.partitions, [[2, 8, 6, 0], [2, 0, 12, 2], [2, 4, 0, 10]])
    expect("expanded", decision.expanded, [1, 2, 3])
    expect("sharing", decision.sharing, [2, 4, 1, 9])
    expect("primary", (decision.primary.m, decision.primary.n), (3, 4))
    scores = {(r.m, r.n): s for r, s in decision.candidates}
    expect("primary score", (scores[(3, 4)].fair_speedup, scores[(3, 4)].qos,
                             scores[(3, 4)].speedups), (0x1E621, 0, [0x10000, 0x17A2C, 0x57901, 0x40D53]))
    expect("sharing alone", scores[(0, 1)].fair_speedup, 0x134A4)
    expect("no sharing epoch", (scores[(3, 3)].fair_speedup, scores[(3, 3)].speedups),
           (0x20407, [0x10000, 0x1A2E6, 0x6F6AC, 0x45A8D]))
    expect("longer rounds", all(s.fair_speedup < 0x20407 for (m, n), s in scores.items() if n > 3), True)
    expect("candidates", [(r.m, r.n, s.fair_speedup) for r, s in decision.candidates],
           [(3, 4, 0x1E621), (0, 1, 0x134A4), (3, 3, 0x20407), (3, 6, 0x1C1D6), (1, 4, 0x15387),
            (1, 4, 0x17E20), (1, 4, 0x13E49), (3, 3, 0x20407), (3, 6, 0x1C1D6)])
    expect("single partition QoS", [s.qos for r, s in decision.candidates[4:7]], [0, -6742, -1419])
    expect("chosen", (decision.chosen.m, decision.chosen.n), (3, 3))
    registers = decision.registers()
    expect("PCTL_FAIR_SPEEDUP", registers[pctl.PCTL_FAIR_SPEEDUP], 0x00020407)
    expect("PCTL_QOS", registers[pctl.PCTL_QOS], 0)
    words = dict(decision.update_words(0))
    expect("tenant 1 at position 0", (words[pctl.part_address(1, pctl.PART_GUARANTEE)],
                                      words[pctl.part_address(1, pctl.PART_CEILING)]), (131072, 131072))
    return problems


def check_divider(rng):
    problems = []
    cases = [(0, 0), (5, 0), (1 << 32, 1), ((1 << 32) - 1, 1), ((1 << 64) - 1, (1 << 32) - 1),
             (((1 << 32) - 2) << 32, (1 << 32) - 1), (1 << 32, 0x10000), (1 << 32, 0xFFFFFF)]
    for _ in range(3000):
        width = rng.randint(1, 64)
        cases.append((rng.getrandbits(width), rng.getrandbits(rng.randint(1, 32))))
    for dividend, divisor in cases:
        fast = pctl.divide(dividend, divisor)
        slow = pctl.restoring_divide(dividend, divisor)
        if fast != slow:
            problems.append("DIV(0x%x, 0x%x): %x against %x bit by bit" % (dividend, divisor, fast, slow))
        if divisor and dividend // divisor < 1 << 32 and fast != dividend // divisor:
            problems.append("DIV(0x%x, 0x%x) does not truncate" % (dividend, divisor))
    return problems


def random_case(rng, count):
    """A small random mix, every tenant's counts in one slice."""
    counters = []
    for _ in range(count):
        entries = [rng.choice((0, 0, rng.randrange(3000))) for _ in range(16)]
        counters.append([entries + [rng.randrange(2000), 0]] + [[0] * pctl.MONITOR_ENTRIES for _ in range(7)])
    counters += [[[0] * pctl.MONITOR_ENTRIES for _ in range(8)] for _ in range(8 - count)]
    bindings = [(1, t) for t in range(count)] + [(0, 0)] * (8 - count)
    instructions = [rng.randint(200_000, 4_000_000) for _ in range(count)] + [0] * (32 - count)
    weights = [rng.randint(1, 3) for _ in range(32)]
    return pctl.decide(bindings, counters, instructions, weights)


def check_search(rng, cases):
    """The search against literal enumeration, and the controller's round inside the space."""
    problems = []
    decisions = [pctl.decide(*worked_example_inputs())] + [random_case(rng, rng.choice((4, 4, 5)))
                                                         for _ in range(cases)]
    for number, decision in enumerate(decisions):
        tenants, sharing = decision.tenants, decision.sharing
        held, held_free = search(tenants, sharing, pctl.Settings().qos_limit, thrashing_sets=[])
        literal, literal_free = brute_force(tenants, sharing)
        if (held.fair_speedup, held_free.fair_speedup) != (literal, literal_free):
            problems.append("case %d: held allocations give 0x%x/0x%x, enumeration 0x%x/0x%x" % (
                number, held.fair_speedup, held_free.fair_speedup, literal, literal_free))
        best, best_free = search(tenants, sharing, pctl.Settings().qos_limit)
        if best_free.fair_speedup < best.fair_speedup or best.fair_speedup < literal:
            problems.append("case %d: full search below its parts" % number)
        if qos_figure(decision.score.qos) and decision.score.fair_speedup > best.fair_speedup:
            problems.append("case %d: controller 0x%x beats the search 0x%x" % (
                number, decision.score.fair_speedup, best.fair_speedup))
        if decision.score.fair_speedup > best_free.fair_speedup:
            problems.append("case %d: controller beats the unconstrained search" % number)
    return problems


def check_candidates(rng, cases):
    """Step 7's candidate list and choice on random mixes of 4 to 8 tenants."""
    problems = []
    for number in range(cases):
        decision = random_case(rng, rng.randint(4, 8))
        tenants = decision.tenants
        rounds = [r for r, _ in decision.candidates]
        wide = [t for t, tenant in enumerate(tenants) if not tenant.supplier]
        partitions = decision.partitions
        m = decision.primary.m

        # order and shapes
        first = 2 + (1 if m else 0) + (1 if 0 < m < 8 else 0)
        expected = first + len(wide) + ((1 + (1 if len(wide) < 8 else 0)) if wide else 0)
        if len(rounds) != expected or len(rounds) > 13:
            problems.append("case %d: %d candidates, expected %d" % (number, len(rounds), expected))
            continue
        if (rounds[1].m, rounds[1].n) != (0, 1):
            problems.append("case %d: second candidate is not sharing alone" % number)
        singles = rounds[first:first + len(wide)]
        rotation = rounds[first + len(wide):]
        if any((r.m, r.n) != (1, 4) for r in singles):
            problems.append("case %d: single partitions %s" % (number, singles))
        if wide:
            if (rotation[0].m, rotation[0].n) != (len(wide), len(wide)):
                problems.append("case %d: wide rotation %s" % (number, rotation[0]))
            if [r.partitions[0] for r in singles] != rotation[0].partitions:
                problems.append("case %d: single partitions differ from the wide rotation" % number)
            if any(sum(p) != 16 for p in rotation[0].partitions):
                problems.append("case %d: a wide partition does not sum to 16" % number)

        # with X = Xw the rotation is candidate 3 exactly when each partition holds one position
        if wide and decision.thrashing == wide:
            if rotation[0].partitions != partitions:
                problems.append("case %d: wide partitions differ from the partitions with X = Xw" % number)
            if m:
                once = decision.primary.partitions == partitions
                if once != (rounds[2].partitions == rotation[0].partitions):
                    problems.append("case %d: candidate 3 and the wide rotation" % number)

        # sharing alone qualifies, and the first best is kept
        if decision.candidates[1][1].qos != 0:
            problems.append("case %d: sharing alone has QoS %d" % (number, decision.candidates[1][1].qos))
        qualifying = [s.fair_speedup for _, s in decision.candidates if s.qos >= -pctl.Settings().qos_limit]
        best = next(s for _, s in decision.candidates
                    if s.qos >= -pctl.Settings().qos_limit and s.fair_speedup == max(qualifying))
        if decision.score is not best:
            problems.append("case %d: chosen round is not the first best" % number)
    return problems


def review_case(tables):
    """Tenants given as (I, hits by position, misses), every count in slice 0."""
    counters = []
    instructions = [0] * 32
    for tenant, (count, hits, misses) in enumerate(tables):
        counters.append([[hits.get(d, 0) for d in range(16)] + [misses, 0]]
                        + [[0] * pctl.MONITOR_ENTRIES for _ in range(7)])
        instructions[tenant] = count
    counters += [[[0] * pctl.MONITOR_ENTRIES for _ in range(8)] for _ in range(8 - len(tables))]
    bindings = [(1, t) for t in range(len(tables))] + [(0, 0)] * (8 - len(tables))
    return bindings, counters, instructions, [1] * 32


# Cases of the design review of the candidate rounds, with the expected thrashing set, chosen
# (M, N), first chosen allocation, FS and QoS. The FS figures are the review's own, worked from the
# specification, the rest come from the model.
REVIEW_CASES = {
    "Q1 no thrashing tenant left": (
        [(2428882, {0: 1405, 12: 4384}, 2492), (3525833, {0: 2342, 1: 545}, 1404),
         (658047, {1: 5697, 2: 2287}, 203), (1088138, {0: 6, 10: 3004, 11: 2080}, 1971),
         (4475012, {0: 1077, 10: 3700}, 370)],
        ([], (1, 4), [0, 2, 3, 0, 11], 0x11DA3, -2741)),
    "Q1 no supplier": (
        [(2383329, dict(enumerate([241, 825, 1460, 651])), 373),
         (2604044, dict(enumerate([751, 1431, 1261, 976, 247, 449, 875, 910, 485])), 432),
         (1149069, dict(enumerate([0, 0, 6702, 168])), 810), (2588362, dict(enumerate([0, 0, 2845, 1228])), 749),
         (3199686, dict(enumerate([301, 940, 263, 360, 484, 1017, 961, 695, 392, 873, 760, 216])), 1255)],
        ([1, 2, 4], (1, 4), [4, 9, 3, 0, 0], 0x15489, -2812)),
    "Q2 floors in the way": (
        [(2669369, {1: 3061, 2: 1729}, 1839), (982567, dict(enumerate([1298, 1254, 1368, 1212, 869, 383])), 771),
         (1242944, {0: 34, 7: 4667, 8: 1296, 9: 2101, 10: 4843}, 2698),
         (596857, dict(enumerate([1445, 655, 336, 741, 449])), 1129)],
        ([1, 2], (0, 1), None, 0x1477A, 0)),
}


def check_review_cases():
    """The review's cases give the specified rounds, and the Q1 cases reach 95% of the search.

    Q2 is a known miss of the candidate family (0.903 of the search's best), so only its round
    is checked.
    """
    problems = []
    for name, (tables, wanted) in REVIEW_CASES.items():
        decision = pctl.decide(*review_case(tables))
        seen = (decision.thrashing, (decision.chosen.m, decision.chosen.n),
                decision.chosen.partitions[0] if decision.chosen.m else None,
                decision.score.fair_speedup, decision.score.qos)
        if seen != wanted:
            problems.append("%s: %s, expected %s" % (name, seen, wanted))
        best, _ = search(decision.tenants, decision.sharing, pctl.Settings().qos_limit)
        if name.startswith("Q1") and 100 * decision.score.fair_speedup < 95 * best.fair_speedup:
            problems.append("%s: %.3f of the search's best" % (name, decision.score.fair_speedup / best.fair_speedup))
    return problems


def check_mix_file():
    spec = importlib.util.spec_from_file_location("pctl_mixes", MIX_GENERATOR)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    if module.OUTPUT.read_text() != module.dump(module.generate()):
        return ["pctl_mixes.json is not what pctl_mixes.py generates"]
    mixes = module.load()
    counts = sorted({len(mix["tenants"]) for mix in mixes})
    if len(mixes) != 40 or counts != [4, 5, 6, 7, 8]:
        return ["expected 40 mixes of 4 to 8 tenants, found %d with %s" % (len(mixes), counts)]
    return []


def report(dut, problems):
    for text in problems:
        dut._log.error(text)
    assert not problems, "%d problems, first: %s" % (len(problems), problems[0])


@cocotb.test()
async def test_model_worked_example(dut):
    """The model reproduces every figure of the specification's worked example."""
    report(dut, check_worked_example())


@cocotb.test()
async def test_model_divider(dut):
    """The model's division equals a bit-serial restoring divider with its early exits."""
    report(dut, check_divider(random.Random(5)))


@cocotb.test()
async def test_search_brute_force(dut):
    """The pruned search equals a literal enumeration on small cases."""
    report(dut, check_search(random.Random(7), 6))


@cocotb.test()
async def test_model_candidates(dut):
    """Step 7 scores at most 14 candidates in the specified order and keeps the first best."""
    report(dut, check_candidates(random.Random(11), 300))


@cocotb.test()
async def test_model_review_cases(dut):
    """The design review's cases of the candidate rounds give the specified rounds."""
    report(dut, check_review_cases())


@cocotb.test()
async def test_mix_file(dut):
    """The committed mixes are the generator's output."""
    report(dut, check_mix_file())


if __name__ == "__main__":
    for name, problems in (("worked example", check_worked_example()),
                           ("divider", check_divider(random.Random(5))),
                           ("search", check_search(random.Random(7), 6)),
                           ("candidates", check_candidates(random.Random(11), 300)),
                           ("review cases", check_review_cases()),
                           ("mix file", check_mix_file())):
        print(name, "ok" if not problems else problems)
