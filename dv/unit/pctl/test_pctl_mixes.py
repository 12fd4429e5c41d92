"""bll_pctl on the 40 generated tenant mixes, against the model and the reference search."""

import importlib.util
import statistics
from dataclasses import dataclass, field
from pathlib import Path

import cocotb

from model import pctl_model as pctl
from model.pctl_search import search
from pctl_unit_bench import PctlBench
from test_pctl_model import REVIEW_CASES, review_case

ROOT = Path(__file__).resolve().parents[3]
MIX_GENERATOR = ROOT / "dv" / "tests" / "cases" / "pctl_mixes.py"
DECISION_TARGET = 20000
DONE_LIMIT = 100000
EPOCH_CYCLES = 300
UPDATE_WAIT = 200
SPEEDUP_PERCENT = 95
QOS_PASS_PERCENT = 95


def load_mixes():
    spec = importlib.util.spec_from_file_location("pctl_mixes", MIX_GENERATOR)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.load()


@dataclass
class MixResult:
    name: str
    tenants: int
    mismatches: list = field(default_factory=list)
    cycles: int = None
    fair_speedup: int = None
    qos: int = None
    best: object = None
    best_free: object = None
    model_fair_speedup: int = None

    @property
    def ratio(self):
        return self.fair_speedup / self.best.fair_speedup

    @property
    def meets_speedup(self):
        return 100 * self.fair_speedup >= SPEEDUP_PERCENT * self.best.fair_speedup

    @property
    def meets_qos(self):
        return 20 * self.qos >= -pctl.ONE

    def figures(self):
        return ("%s T=%d FS=0x%05x (%.3f) best=0x%05x (%.3f, %s) ratio=%.3f QoS=%d (%.4f) cycles=%s, "
                "best without the QoS figure %.3f" % (
                    self.name, self.tenants, self.fair_speedup, self.fair_speedup / pctl.ONE,
                    self.best.fair_speedup, self.best.fair_speedup / pctl.ONE, self.best.description, self.ratio,
                    self.qos, self.qos / pctl.ONE, self.cycles, self.best_free.fair_speedup / pctl.ONE))


def mapped(address):
    """Whether a controller address is in the register map."""
    if address <= pctl.PCTL_QOS_LIMIT:
        return True
    if pctl.PCTL_TENANT_BASE <= address < pctl.PCTL_TENANT_BASE + 4 * pctl.NUM_MONITORS:
        return True
    return address >= pctl.PCTL_ALLOC_BASE


async def wait_for(bench, condition, limit):
    for _ in range(limit):
        if condition():
            return True
        await bench.step()
    return condition()


async def run_decision(bench, mix, result):
    """One decision on the mix, then its registers. Returns the model's decision."""
    settings = pctl.Settings(**mix["settings"])
    bindings = [tuple(binding) for binding in mix["bindings"]]
    decision = pctl.decide(bindings, mix["counters"], mix["instructions"], mix["weights"], settings)
    result.tenants = decision.count
    result.model_fair_speedup = decision.score.fair_speedup

    await bench.reset()
    await bench.set_inputs(bindings, mix["instructions"], mix["weights"], mix["counters"])
    await bench.write(pctl.PCTL_MARGIN, settings.margin)
    await bench.write(pctl.PCTL_BASE_CPI, settings.cpi)
    await bench.write(pctl.PCTL_MISS_PENALTY, settings.penalty)
    await bench.write(pctl.PCTL_QOS_LIMIT, settings.qos_limit)
    control = pctl.CTRL_ENABLE | (1 << pctl.CTRL_EPOCHS_LSB)
    await bench.write(pctl.PCTL_CTRL, control)
    await bench.steps(4)

    # decision
    await bench.boundary()
    start = bench.boundary_cycles[-1]
    await bench.steps(EPOCH_CYCLES)
    status = await bench.read(pctl.PCTL_STATUS)
    if not bench.done_cycles and not status & pctl.STATUS_BUSY:
        result.mismatches.append("BUSY clear while the decision runs (PCTL_STATUS 0x%08x)" % status)
    if not await wait_for(bench, lambda: bench.done_cycles, DONE_LIMIT):
        result.mismatches.append("no pctl_done within %d cycles of the boundary" % DONE_LIMIT)
        return decision
    # IRQ_STATUS.PCTL_DONE is set in the cycle after the pctl_done pulse
    result.cycles = bench.done_cycles[0] + 1 - start
    await bench.steps(2)

    # every controller register
    expected = decision.registers()
    expected[pctl.PCTL_CTRL] = control
    expected[pctl.PCTL_MARGIN] = settings.margin
    expected[pctl.PCTL_BASE_CPI] = settings.cpi
    expected[pctl.PCTL_MISS_PENALTY] = settings.penalty
    expected[pctl.PCTL_QOS_LIMIT] = settings.qos_limit
    for address in range(pctl.PCTL_CTRL, 0x400, 4):
        data, error = await bench.access(address)
        if not mapped(address):
            if not error or data:
                result.mismatches.append("0x%05x is not in the map but read 0x%08x with error %d"
                                         % (address, data, error))
            continue
        if error:
            result.mismatches.append("read of 0x%05x got an error" % address)
        if address == pctl.PCTL_CYCLES:
            if data != result.cycles:
                result.mismatches.append("PCTL_CYCLES %d, bench counted %d cycles from the boundary to "
                                         "PCTL_DONE" % (data, result.cycles))
            continue
        if address == pctl.PCTL_FAIR_SPEEDUP:
            result.fair_speedup = data
        if address == pctl.PCTL_QOS:
            result.qos = pctl.signed32(data)
        if data != expected.get(address, 0):
            result.mismatches.append("0x%05x read 0x%08x, model 0x%08x" % (address, data, expected.get(address, 0)))
    if len(bench.done_cycles) != 1:
        result.mismatches.append("pctl_done pulsed %d times" % len(bench.done_cycles))
    if not int(bench.dut.pctl_enable.value):
        result.mismatches.append("pctl_enable low while ENABLE is set")
    return decision


def check_update(result, update, words, label):
    if update.words != words:
        result.mismatches.append("%s: wrote %s, model %s" % (
            label, [(hex(a), d) for a, d in update.words], [(hex(a), d) for a, d in words]))
    expected_cycles = list(range(update.grant_cycle + 1, update.grant_cycle + 1 + len(update.words)))
    if update.word_cycles != expected_cycles or update.go_cycle != update.grant_cycle + 1 + len(update.words):
        result.mismatches.append("%s: words in cycles %s and GO in %s after the grant in %d" % (
            label, update.word_cycles, update.go_cycle, update.grant_cycle))


async def run_schedule(bench, decision, result):
    """The round's updates, applied epoch by epoch for two rounds and a bit."""
    control = pctl.CTRL_ENABLE | (0xFF << pctl.CTRL_EPOCHS_LSB)
    await bench.write(pctl.PCTL_CTRL, control)
    positions = decision.positions()
    length = len(positions)

    # position 0 is issued once the decision is done
    if not await wait_for(bench, lambda: bench.updates, UPDATE_WAIT):
        result.mismatches.append("no update for position 0 within %d cycles" % UPDATE_WAIT)
        return
    check_update(result, bench.updates[0], decision.update_words(0), "position 0")
    last_words = decision.update_words(0)
    issued = 1

    for epoch in range(2 * length + 1):
        await bench.steps(EPOCH_CYCLES - UPDATE_WAIT - 8)
        await bench.boundary()
        position = epoch % length
        schedule = await bench.read(pctl.PCTL_SCHEDULE)
        if (schedule >> 8) & 0xF != position:
            result.mismatches.append("POSITION read %d after boundary %d, model %d" % (
                (schedule >> 8) & 0xF, epoch, position))
        await bench.steps(UPDATE_WAIT)
        following = (position + 1) % length
        words = decision.update_words(following)
        if words == last_words:
            if len(bench.updates) != issued:
                result.mismatches.append("update after boundary %d, where position %d repeats the last words" % (
                    epoch, following))
                issued = len(bench.updates)
            continue
        if len(bench.updates) != issued + 1:
            result.mismatches.append("%d updates after boundary %d, model expects one for position %d" % (
                len(bench.updates) - issued, epoch, following))
            issued = len(bench.updates)
            continue
        check_update(result, bench.updates[issued], words, "position %d" % following)
        last_words = words
        issued += 1


RESULTS = {}


async def run_all_mixes(dut):
    """Runs every mix once per simulation and keeps the results for both tests."""
    if RESULTS:
        return RESULTS
    bench = PctlBench(dut)
    await bench.start()
    for mix in load_mixes():
        result = MixResult(mix["name"], len(mix["tenants"]))
        bench.errors = []
        decision = await run_decision(bench, mix, result)
        if result.cycles is not None:
            await run_schedule(bench, decision, result)
        result.mismatches.extend(bench.errors)
        limit = pctl.Settings(**mix["settings"]).qos_limit
        result.best, result.best_free = search(decision.tenants, decision.sharing, limit)
        RESULTS[mix["name"]] = result
        dut._log.info("%s: %d tenants, %s cycles, %d mismatches", result.name, result.tenants, result.cycles,
                      len(result.mismatches))
    return RESULTS


@cocotb.test()
async def test_mix_decisions(dut):
    """Every register and every update of each mix's decision matches the model, within 20,000 cycles."""
    results = await run_all_mixes(dut)
    failures = []
    for result in results.values():
        for text in result.mismatches[:12]:
            failures.append("%s: %s" % (result.name, text))
        if len(result.mismatches) > 12:
            failures.append("%s: %d more mismatches" % (result.name, len(result.mismatches) - 12))
    cycles = [r.cycles for r in results.values() if r.cycles is not None]
    if cycles:
        dut._log.info("decision cycles: worst %d, median %d over %d mixes", max(cycles), statistics.median(cycles),
                      len(cycles))
    slow = [r for r in results.values() if r.cycles is not None and r.cycles > DECISION_TARGET]
    for result in slow:
        failures.append("%s: decision took %d cycles" % (result.name, result.cycles))
    if len(cycles) != len(results):
        failures.append("%d mixes never completed a decision" % (len(results) - len(cycles)))
    for text in failures:
        dut._log.error(text)
    assert not failures, "%d mismatches or slow decisions, first: %s" % (len(failures), failures[0])


@cocotb.test()
async def test_mix_quality(dut):
    """Fair speedup at least 95% of the reference search on every mix, QoS within -5% on 95% of them."""
    results = await run_all_mixes(dut)
    complete = [r for r in results.values() if r.fair_speedup is not None and r.qos is not None]
    assert len(complete) == len(results), "%d mixes have no result registers" % (len(results) - len(complete))

    for result in complete:
        dut._log.info(result.figures())
    ratios = [r.ratio for r in complete]
    speedup_misses = [r for r in complete if not r.meets_speedup]
    qos_misses = [r for r in complete if not r.meets_qos]
    qos_rate = 100.0 * (len(complete) - len(qos_misses)) / len(complete)
    dut._log.info("fair speedup against the search: worst %.3f, median %.3f; QoS met on %.1f%% of %d mixes",
                  min(ratios), statistics.median(ratios), qos_rate, len(complete))
    for result in speedup_misses:
        dut._log.warning("fair speedup miss: %s", result.figures())
    for result in qos_misses:
        dut._log.warning("QoS miss: %s", result.figures())

    assert not speedup_misses, "%d of %d mixes below %d%% of the best fair speedup: %s" % (
        len(speedup_misses), len(complete), SPEEDUP_PERCENT, ", ".join(r.name for r in speedup_misses))
    assert 100 * (len(complete) - len(qos_misses)) >= QOS_PASS_PERCENT * len(complete), \
        "QoS met on only %.1f%% of mixes" % qos_rate


@cocotb.test()
async def test_review_cases(dut):
    """The design review's cases of the candidate rounds, register for register and update for update."""
    bench = PctlBench(dut)
    await bench.start()
    failures = []
    for name, (tables, _) in REVIEW_CASES.items():
        bindings, counters, instructions, weights = review_case(tables)
        mix = {"settings": {}, "bindings": bindings, "counters": counters, "instructions": instructions,
               "weights": weights}
        result = MixResult(name, len(tables))
        bench.errors = []
        decision = await run_decision(bench, mix, result)
        if result.cycles is not None:
            await run_schedule(bench, decision, result)
        result.mismatches.extend(bench.errors)
        dut._log.info("%s: M %d N %d, FS 0x%x, %s cycles", name, decision.chosen.m, decision.chosen.n,
                      decision.score.fair_speedup, result.cycles)
        failures += ["%s: %s" % (name, text) for text in result.mismatches]
    for text in failures:
        dut._log.error(text)
    assert not failures, "%d mismatches, first: %s" % (len(failures), failures[0])
