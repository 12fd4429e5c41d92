#!/usr/bin/env python3
"""Build and run the cocotb test areas on Verilator."""

import argparse
import concurrent.futures
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFS = ROOT / "rtl" / "include" / "bll_defs.vh"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
CI_TESTS = ROOT / "dv" / "ci_tests.txt"
TARGET_NAME = re.compile(r"^[a-z][a-z0-9_]*$")
# The message of TargetMissed in dv/env/targets.py, the only failure that a
# line of the known failures can waive
TARGETS_MISSED = re.compile(r"^targets ([a-z0-9_,]+) missed: ")
VARIANT_KEYS = ("NUM_SLICES", "SET_W", "DATA_W", "PARTID_W", "HAS_PCTL", "NUM_WREC")

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    # Warnings are gated by make lint with -Wall on the shipped RTL. The
    # simulation build also reads testbench wrappers that lint does not cover,
    # so warnings there must not stop a test run.
    "-Wno-fatal",
    # Generated functions are split, because gcc took more than 20 minutes
    # on single functions of 15,000 lines in the edge slice files
    "--output-split",
    "20000",
    "--output-split-cfuncs",
    "3000",
]
# With --coverage every test run writes its own line and branch counts and
# cover points, which make coverage merges and CI runs its tests on
COVERAGE_ARGS = ["--coverage-line"]
PLUSARGS = ["+verilator+rand+reset+2"]

# Scheduling guesses, refined by the manifests' seconds fields
DEFAULT_TEST_SECONDS = 30
VERILATE_SECONDS_PER_SOURCE = 2
COMPILE_SECONDS_PER_MB = 12
COMPILE_SECONDS_PER_SLOT = 60


def variant_parameters(variant):
    values = {}
    pattern = re.compile(r"`define\s+BLL_(SRV|EDGE)_(\w+)\s+(\d+)")
    for line in DEFS.read_text().splitlines():
        match = pattern.match(line.strip())
        if match and match.group(1) == variant.upper():
            values[match.group(2)] = int(match.group(3))
    return {key: values[key] for key in VARIANT_KEYS}


def read_sources(entries):
    sources = []
    includes = []
    for entry in entries:
        path = ROOT / entry
        if path.suffix != ".f":
            sources.append(str(path))
            continue
        for line in path.read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                includes.extend(str(ROOT / item) for item in line[8:].split("+") if item)
            elif line.startswith("-f "):
                more_sources, more_includes = read_sources([line[3:].strip()])
                sources.extend(more_sources)
                includes.extend(more_includes)
            else:
                sources.append(str(ROOT / line))
    return sources, includes


def test_functions(module_path):
    """Names of the cocotb and pyuvm tests in a module, in file order."""
    pattern = re.compile(
        r"^@(?:cocotb|pyuvm)\.test\b.*\n(?:@.*\n)*(?:async\s+def|class)\s+(\w+)", re.MULTILINE
    )
    return pattern.findall(module_path.read_text())


def load_areas():
    """Read every dv/unit/*/manifest.py and dv/top/manifest.py.

    A manifest defines BUILDS, a list of dicts with the keys name, toplevel,
    sources (files or .f lists from the repository root), parameters, tests
    (test module names in that folder) and optionally variant, which adds the
    bll_top parameter set of the chosen VARIANT and builds once per variant,
    seconds, which maps test functions or modules (and "default") to
    their rough CPU seconds so that the longest tests start first, and
    threads, which maps a variant to the Verilator threads of its build.
    """
    manifests = sorted(ROOT.glob("dv/unit/*/manifest.py"))
    top_manifest = ROOT / "dv" / "top" / "manifest.py"
    if top_manifest.exists():
        manifests.append(top_manifest)
    areas = []
    for manifest in manifests:
        scope = {}
        exec(compile(manifest.read_text(), str(manifest), "exec"), scope)
        areas.append((manifest.parent, scope["BUILDS"]))
    return areas


def read_known_failures():
    """Lines of dv/known_failures.txt by test name, each as (targets, reason)."""
    known = {}
    if not KNOWN_FAILURES.exists():
        return known
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, rest = line.partition(" ")
        field, _, reason = rest.strip().partition(" ")
        targets = set(field[len("target="):].split(",")) if field.startswith("target=") else set()
        if not targets or not all(TARGET_NAME.match(target) for target in targets) or not reason.strip():
            raise ValueError("%s:%d is not: name target=name[,name] reason" % (KNOWN_FAILURES.name, number))
        known.setdefault(name, []).append((targets, reason.strip()))
    return known


def read_ci_tests():
    """Variants of the tests that dv/ci_tests.txt lists, and the CPU seconds of runs it leaves out."""
    listed = {}
    for number, line in enumerate(CI_TESTS.read_text().splitlines(), 1):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        where = "%s:%d" % (CI_TESTS.name, number)
        if len(fields) < 2:
            raise ValueError("%s names no variants" % where)
        variants = set() if fields[1] == "none" else set(fields[1].split(","))
        moved = {}
        for item in fields[2:]:
            variant, _, seconds = item.partition("=")
            if not seconds.isdigit():
                raise ValueError("%s: %s is not variant=seconds" % (where, item))
            moved[variant] = int(seconds)
        if not variants <= {"srv", "edge"} or not set(moved) <= {"srv", "edge"}:
            raise ValueError("%s names a variant other than srv and edge" % where)
        listed[fields[0]] = (variants, moved, where)
    return listed


def ci_variants(listed, area, module, name):
    """Variants in which CI runs a test: its line in dv/ci_tests.txt, else the default."""
    for key in ("%s.%s" % (module, name), name):
        if key in listed:
            return listed[key][0]
    return {"edge"} if area.name == "top" else {"srv"}


def check_ci_tests(listed, areas):
    """Every line names a test, and every run it leaves out has its CPU seconds."""
    problems = []
    found = {}
    for area, entries in areas:
        for entry in entries:
            for module in entry["tests"]:
                path = area / (module + ".py")
                if path.exists():
                    for name in test_functions(path):
                        for key in (name, "%s.%s" % (module, name)):
                            if (area, module, name) not in found.setdefault(key, []):
                                found[key].append((area, module, name))
    for name, (variants, moved, where) in listed.items():
        if name not in found:
            problems.append("%s names no test: %s" % (where, name))
            continue
        if len({place[:2] for place in found[name]}) > 1:
            problems.append("%s: %s is in several modules, so it needs its module name" % (where, name))
            continue
        default = ci_variants({}, *found[name][0])
        for variant in default - variants:
            if variant not in moved:
                problems.append("%s leaves the %s run of %s out of CI without its CPU seconds"
                                % (where, variant, name))
    return problems


def child_main(request):
    from cocotb_tools.runner import Verilator

    class PortsPublic(Verilator):
        """Verilator runner that makes only the toplevel's own signals public.

        The stock runner makes every signal public, which multiplies build
        time and slows the simulation several times over. A build that sets
        ports_public reaches only the toplevel's ports and the RAM arrays,
        which the RAM wrappers mark public themselves.
        """

        def _build_command(self):
            verilate, compile_step = super()._build_command()
            if request.get("ports_public"):
                verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
            if request["action"] == "verilate":
                return [verilate]
            jobs = compile_step.index("-j")
            compile_step[jobs + 1] = str(request["make_jobs"])
            return [compile_step]

    runner = PortsPublic()
    if request["action"] in ("verilate", "compile"):
        sources = list(request["sources"])
        if request.get("ports_public"):
            control = Path(request["build_dir"]) / "ports_public.vlt"
            control.write_text(
                "`verilator_config\npublic_flat_rw -module \"%s\" -var \"*\"\n" % request["toplevel"]
            )
            sources.insert(0, str(control))
        runner.build(
            sources=sources,
            includes=request["includes"],
            parameters=request["parameters"],
            hdl_toplevel=request["toplevel"],
            build_args=BUILD_ARGS + (COVERAGE_ARGS if request.get("coverage") else [])
            + (["--threads", str(request["threads"])] if request.get("threads", 1) > 1 else []),
            build_dir=request["build_dir"],
            log_file=request["log"],
        )
    else:
        plusargs = PLUSARGS + ["+verilator+seed+%d" % max(1, request["seed"])]
        extra_env = {"PYTHONPATH": python_path(request["area"]), "BLL_VARIANT": request["variant"]}
        if request["coverage"]:
            plusargs.append("+verilator+coverage+file+" + request["coverage"])
            extra_env["BLL_COVERAGE_DIR"] = request["test_dir"]
        runner.test(
            test_module=request["module"],
            hdl_toplevel=request["toplevel"],
            hdl_toplevel_lang="verilog",
            build_dir=request["build_dir"],
            test_dir=request["test_dir"],
            testcase=request["testcase"],
            seed=request["seed"],
            plusargs=plusargs,
            extra_env=extra_env,
            results_xml=request["results"],
            log_file=request["log"],
        )


def python_path(area):
    """Test folder first, then dv/ for the shared env and model packages."""
    paths = [area, str(ROOT / "dv"), str(ROOT)]
    if os.environ.get("PYTHONPATH"):
        paths.append(os.environ["PYTHONPATH"])
    return os.pathsep.join(paths)


NOT_RUN = "not run, stopped at the first failure"
STOP = threading.Event()
RUNNING = set()
RUNNING_LOCK = threading.Lock()


def known_lines(known, label, name):
    # A line may name the variant, as in srv:test_isolation_stream
    variant = label.split("/")[0]
    keys = (name, "%s.%s" % (label.split("/")[-1], name), "%s:%s" % (variant, name))
    return [entry for key in keys for entry in known.get(key, [])]


def simulator_errors(log_path):
    """Lines in which the simulator reported an error, such as a bound checker's assertion."""
    try:
        text = Path(log_path).read_text(errors="replace")
    except OSError:
        return ["no log at %s" % log_path]
    return [line.strip() for line in text.splitlines() if line.lstrip().startswith("%Error")]


def waiver(known, label, name, failure, log_path):
    """What waives a failed test, or None when it failed on more than listed targets.

    Only a TargetMissed, which the bench raises after every other check has
    passed, that names nothing but listed targets is waived. A failure of any
    other kind, a test without a result, a simulator error in the log or an
    unlisted target fails.
    """
    lines = known_lines(known, label, name)
    if not lines or failure is None:
        return None
    kind, message = failure
    match = TARGETS_MISSED.match(message)
    if kind != "TargetMissed" or not match:
        return None
    missed = set(match.group(1).split(","))
    if not missed <= set().union(*(targets for targets, _ in lines)):
        return None
    if simulator_errors(log_path):
        return None
    return "missed %s, which dv/known_failures.txt lists" % ",".join(sorted(missed))


def unwaived(known, label, name, failure, log_path):
    """Why a listed test's failure is not waived."""
    targets = sorted(set().union(*(targets for targets, _ in known_lines(known, label, name))))
    errors = simulator_errors(log_path)
    if failure is None:
        seen = "no result"
    elif errors:
        seen = errors[0]
    else:
        seen = "%s: %s" % failure
    if len(seen) > 300:
        seen = seen[:300] + "..."
    return "listed for target %s only, failed on %s" % (",".join(targets), seen)


def stop_children():
    with RUNNING_LOCK:
        for process in RUNNING:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass


def run_build(request, timeout):
    if STOP.is_set():
        return -1, NOT_RUN
    code, message = run_child(request, timeout)

    # On the shared build machine a build's runner process has been killed
    # from outside while its compilers ran on, so such a build runs once more
    if code < 0 and not message and not STOP.is_set():
        print("RETRY  %s %s, killed by signal %d" % (request["action"], request["label"], -code), flush=True)
        code, message = run_child(request, timeout)
        if code < 0 and not message:
            message = "killed by signal %d twice" % -code
    if STOP.is_set() and code != 0:
        return code, NOT_RUN
    return code, message


def run_test(request, timeout, stop_on_fail, known):
    if STOP.is_set():
        return -1, NOT_RUN
    # files left by an earlier run must not stand for this one
    Path(request["results"]).unlink(missing_ok=True)
    if request["coverage"]:
        Path(request["coverage"]).unlink(missing_ok=True)
    for points in Path(request["test_dir"]).glob("*.yml"):
        points.unlink()
    code, message = run_child(request, timeout)
    outcomes, failures = parse_results(Path(request["results"]))
    if STOP.is_set() and code != 0 and not outcomes:
        return code, NOT_RUN
    # A time-out is not a failure that stops the run
    failed = [name for name, ok in outcomes.items() if not ok]
    if not outcomes and code != 0 and not message:
        failed = [request["testcase"] or request["module"]]
    label = request["label"].rsplit("/", 1)[0]
    if stop_on_fail and any(waiver(known, label, name, failures.get(name), request["log"]) is None
                            for name in failed):
        STOP.set()
        stop_children()
    return code, message


def run_child(request, timeout):
    command = [sys.executable, str(Path(__file__).resolve()), "--child", json.dumps(request)]
    env = dict(os.environ)
    env["PYTHONPATH"] = python_path(request["area"])

    # Own process group, so a hung simulator is killed with its parent. The
    # child stays in the runner's session, because with the kernel's session
    # autogroups a new session per test would take an equal share of the CPU
    # and make nice on the runner useless.
    process = subprocess.Popen(
        command,
        cwd=ROOT,
        env=env,
        stdout=subprocess.DEVNULL,
        stderr=subprocess.STDOUT,
        process_group=0,
    )
    start = time.monotonic()
    with RUNNING_LOCK:
        RUNNING.add(process)

    # wait4 gives the CPU time of the child and of every process it waited
    # for, which is the simulator or the compilers
    timed_out = threading.Event()

    def expire():
        timed_out.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)

    # Nothing of the child's group may outlive it
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    if timed_out.is_set():
        code = -1
        message = "timed out after %d s" % timeout
    else:
        code = process.returncode
        message = ""
    with RUNNING_LOCK:
        RUNNING.discard(process)
    print("TIME   %s %s %.0f s, cpu %.0f s" % (request["action"], request["label"],
                                             time.monotonic() - start,
                                             usage.ru_utime + usage.ru_stime), flush=True)
    return code, message


def parse_results(results_path):
    """Pass or fail of each test case in a results file, and the exception type
    and message of each failed one."""
    outcomes = {}
    failures = {}
    if not results_path.exists():
        return outcomes, failures
    try:
        tree = ElementTree.parse(results_path)
    except ElementTree.ParseError:
        return outcomes, failures
    for case in tree.iter("testcase"):
        name = case.get("name")
        problem = next((found for found in (case.find("failure"), case.find("error")) if found is not None), None)
        skipped = case.find("skipped") is not None
        outcomes[name] = problem is None and not skipped
        if problem is not None:
            failures[name] = (problem.get("type", problem.tag), problem.get("message", ""))
    return outcomes, failures


def select_builds(variant, selected, build_root, matched, results, coverage, suite, listed):
    """Builds of one variant, each with the test runs that use it.

    Named tests run wherever they are asked for. Without names the ci suite
    takes each test in the variants of dv/ci_tests.txt, and the full suite
    takes every test.
    """
    builds = []
    for area, entries in load_areas():
        for entry in entries:
            # A build made for one variant runs only in that variant's pass
            if entry.get("only", variant) != variant:
                continue
            parameters = dict(entry.get("parameters", {}))
            build_dir = build_root / area.relative_to(ROOT / "dv") / entry["name"]
            if entry.get("variant"):
                parameters.update(variant_parameters(variant))
                build_dir = build_dir / variant
            label = "%s/%s/%s" % (variant, area.name, entry["name"])
            jobs = []
            for module in entry["tests"]:
                module_path = area / (module + ".py")
                if not module_path.exists():
                    if not selected or module in selected:
                        matched.add(module)
                        results.append(("%s/%s" % (label, module), module, False, "test module not found"))
                    continue
                functions = test_functions(module_path)
                if not selected and suite == "ci":
                    functions = [name for name in functions if variant in ci_variants(listed, area, module, name)]
                    if not functions:
                        continue
                if not selected or module in selected:
                    matched.add(module)
                    chosen = functions
                    testcase = None
                else:
                    # a name can carry its module (test_bll_data.test_read_errors)
                    qualified = {"%s.%s" % (module, name): name for name in functions}
                    chosen = [name for name in functions if name in selected]
                    chosen += [name for key, name in qualified.items() if key in selected and name not in chosen]
                    matched.update(chosen)
                    matched.update(key for key in qualified if key in selected)
                    testcase = ",".join(chosen) if chosen else None
                if chosen or testcase is None and (not selected or module in selected):
                    jobs.append((module, chosen, testcase))
            if not jobs:
                continue

            # One process per test function, also where several functions of
            # a module are named, so a long module does not hold the run up.
            # Every test resets the design itself, so none relies on the one
            # before it.
            runs = []
            for module, chosen, testcase in jobs:
                if chosen:
                    runs.extend((module, [name], name) for name in chosen)
                else:
                    runs.append((module, chosen, testcase))
            sources, includes = read_sources(entry["sources"])
            builds.append({
                "action": "verilate",
                "area": str(area),
                "sources": sources,
                "includes": includes,
                "parameters": parameters,
                "toplevel": entry["toplevel"],
                "ports_public": bool(entry.get("ports_public")),
                "build_dir": str(build_dir),
                "log": str(build_dir / "build.log"),
                "label": label,
                "variant": variant,
                "runs": runs,
                "seconds": entry.get("seconds", {}),
                "threads": entry.get("threads", {}).get(variant, 1),
                "coverage": coverage,
            })
    return builds


def test_estimate(build, module, chosen):
    """Rough CPU seconds of one test run, for the order in which runs start."""
    hints = build["seconds"]
    total = 0
    for name in chosen or [module]:
        total += hints.get(name, hints.get(module, hints.get("default", DEFAULT_TEST_SECONDS)))
    return total


def compile_estimate(build_dir):
    """Expected CPU seconds of the C++ compile, from the size of Verilator's output."""
    size = sum(path.stat().st_size for path in Path(build_dir).glob("*.cpp"))
    return COMPILE_SECONDS_PER_MB * size / 1e6


class Task:
    """One child process with the slots it holds and what follows when it ends."""

    def __init__(self, request, slots, priority, finish):
        self.request = request
        self.slots = slots
        self.priority = priority
        self.finish = finish


class Scheduler:
    """Starts tasks highest priority first while a slot is free.

    A compile on several cores takes all its slots as soon as one is free,
    even if that overbooks the machine for a while. Nothing else starts
    until the count is back below the limit, so the long top-level compiles
    are not starved by a stream of short tests. A threaded simulation waits
    instead until all its slots are free, because Verilator's threads spin
    and slow each other down badly on shared cores.
    """

    def __init__(self, slots):
        self.slots = slots
        self.free = slots
        self.ready = []
        self.running = {}
        self.pool = concurrent.futures.ThreadPoolExecutor(max_workers=slots)
        # Every build compiles the same Verilator runtime. With ccache the
        # first compile runs alone, so the others find the runtime cached.
        self.primed = os.environ.get("OBJCACHE", "") != "ccache"
        self.primer = None

    def add(self, task):
        self.ready.append(task)

    def start(self, task, slots, work):
        self.ready.remove(task)
        self.free -= slots
        task.taken = slots
        self.running[self.pool.submit(work, task)] = task

    def run(self, work):
        while self.ready or self.running:
            self.ready.sort(key=lambda task: -task.priority)
            for task in list(self.ready):
                if task.request["action"] == "compile" and not self.primed:
                    if self.primer not in (None, task):
                        continue
                    self.primer = task
                if self.free < 1:
                    break
                if task.request["action"] == "test" and task.slots > self.free:
                    break
                self.start(task, min(task.slots, self.slots), work)
            if not self.running:
                raise RuntimeError("scheduler stalled with %d tasks ready" % len(self.ready))
            done, _ = concurrent.futures.wait(self.running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                task = self.running.pop(future)
                self.free += task.taken
                if task is self.primer:
                    self.primed = True
                task.finish(task, future.result())
        self.pool.shutdown()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--variant", default="srv",
                        help="srv, edge, or both as srv,edge in one run")
    parser.add_argument("--tests", default="")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-dir", default="build/sim")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "2400")))
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="stop at the first test that fails and is not a known failure")
    parser.add_argument("--suite", choices=("ci", "full"), default="ci",
                        help="without --tests: the tests that CI runs (dv/ci_tests.txt) or every test")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and branch coverage and keep every run's counts")
    parser.add_argument("--child")
    args = parser.parse_args()

    if args.child:
        child_main(json.loads(args.child))
        return 0

    variants = [name.strip() for name in args.variant.split(",") if name.strip()]
    unknown = [name for name in variants if name not in ("srv", "edge")]
    if unknown or not variants:
        print("ERROR: unknown variant %s" % args.variant)
        print("0 passed, 1 failed")
        return 1

    build_root = (ROOT / args.build_dir).resolve()
    selected = [name.strip() for name in args.tests.split(",") if name.strip()]
    matched = set()
    results = []
    builds = []
    try:
        listed = read_ci_tests()
        problems = check_ci_tests(listed, load_areas())
    except (OSError, ValueError) as error:
        problems = [str(error)]
    if problems:
        print("\n".join("ERROR: " + problem for problem in problems))
        print("0 passed, 1 failed")
        return 1
    for variant in variants:
        builds += select_builds(variant, selected, build_root, matched, results, args.coverage, args.suite,
                                listed)
    missing = [name for name in selected if name not in matched]
    if missing:
        print("ERROR: no test named %s" % ", ".join(missing))
        print("0 passed, %d failed" % len(missing))
        return 1

    try:
        known = read_known_failures()
    except ValueError as error:
        print("ERROR: %s" % error)
        print("0 passed, 1 failed")
        return 1
    scheduler = Scheduler(max(1, args.jobs))
    test_runs = []

    def work(task):
        if task.request["action"] == "test":
            return run_test(task.request, args.timeout, args.stop_on_fail, known)
        return run_build(task.request, args.timeout)

    def build_failed(build, message):
        if message != NOT_RUN:
            print("BUILD FAILED %s %s (see %s)" % (build["label"], message, build["log"]), flush=True)
        for module, chosen, _ in build["runs"]:
            reason = NOT_RUN if message == NOT_RUN else "build failed"
            results.extend(("%s/%s" % (build["label"], module), name, False, reason) for name in chosen)

    def compiled(task, outcome):
        build = task.request
        code, message = outcome
        if code != 0:
            build_failed(build, message)
            return
        for module, chosen, testcase in build["runs"]:
            label = "%s/%s" % (build["label"], module)
            if STOP.is_set():
                results.extend((label, name, False, NOT_RUN) for name in chosen)
                continue
            run_name = testcase.replace(",", "_") if testcase else module
            test_dir = Path(build["build_dir"]) / ("run_%s_%s" % (module, run_name))
            test_dir.mkdir(parents=True, exist_ok=True)
            request = {
                "action": "test",
                "label": "%s/%s" % (label, run_name),
                "area": build["area"],
                "module": module,
                "toplevel": build["toplevel"],
                "build_dir": build["build_dir"],
                "test_dir": str(test_dir),
                "testcase": testcase,
                "seed": args.seed,
                "variant": build["variant"],
                "results": str(test_dir / "results.xml"),
                "coverage": str(test_dir / "coverage.dat") if args.coverage else None,
                "log": str(test_dir / "test.log"),
            }
            test_runs.append((label, chosen, request))
            slots = min(build["threads"], scheduler.slots)
            scheduler.add(Task(request, slots, test_estimate(build, module, chosen), tested))

    def verilated(task, outcome):
        build = task.request
        code, message = outcome
        if code != 0:
            build_failed(build, message)
            return
        # Big outputs compile on several cores, small ones on one
        seconds = compile_estimate(build["build_dir"])
        slots = max(1, min(scheduler.slots, int(seconds // COMPILE_SECONDS_PER_SLOT) + 1))
        request = dict(build, action="compile", make_jobs=slots,
                       log=str(Path(build["build_dir"]) / "compile.log"))
        longest = max(test_estimate(build, module, chosen) for module, chosen, _ in build["runs"])
        scheduler.add(Task(request, slots, seconds / slots + longest, compiled))

    def tested(task, outcome):
        task.request["outcome"] = outcome

    # Builds with the longest path to their last test start first
    for build in builds:
        Path(build["build_dir"]).mkdir(parents=True, exist_ok=True)
        longest = max(test_estimate(build, module, chosen) for module, chosen, _ in build["runs"])
        guess = VERILATE_SECONDS_PER_SOURCE * len(build["sources"])
        scheduler.add(Task(build, 1, guess + longest, verilated))
    scheduler.run(work)

    failure_of = {}
    for label, chosen, request in test_runs:
        code, message = request["outcome"]
        outcomes, failures = parse_results(Path(request["results"]))
        expected = list(chosen)
        if request["testcase"] is None:
            expected += [name for name in outcomes if name not in expected]
        if not expected:
            expected = [request["module"]]
        for name in expected:
            if message == NOT_RUN:
                results.append((label, name, False, NOT_RUN))
            elif name in outcomes:
                reason = "" if outcomes[name] else "see " + request["log"]
                results.append((label, name, outcomes[name], reason))
                failure_of[label, name] = (failures.get(name), request["log"])
            else:
                reason = message or "did not finish (exit %d), see %s" % (code, request["log"])
                results.append((label, name, False, reason))

    # What make coverage merges, after a whole suite only
    if args.coverage and not selected:
        for variant in variants:
            runs = [{"label": request["label"], "tests": chosen, "test_dir": request["test_dir"],
                     "coverage": request["coverage"]}
                    for _, chosen, request in test_runs if request["variant"] == variant]
            builds_run = [build["label"] for build in builds if build["variant"] == variant]
            record = build_root / ("%s.runs.json" % variant)
            record.write_text(json.dumps({"variant": variant, "seed": args.seed, "suite": args.suite,
                                          "builds": builds_run,
                                          "runs": runs}, indent=1) + "\n")

    # Report
    passed = 0
    failed = 0
    not_run = 0
    known_failed = []
    for label, name, ok, reason in sorted(results):
        listed = bool(known_lines(known, label, name))
        failure, log_path = failure_of.get((label, name), (None, ""))
        waived = None if ok or not listed else waiver(known, label, name, failure, log_path)
        if reason == NOT_RUN:
            not_run += 1
            print("NOTRUN %s::%s" % (label, name))
        elif ok:
            passed += 1
            note = "  (listed as a known failure but passed)" if listed else ""
            print("PASS   %s::%s%s" % (label, name, note))
        elif waived:
            known_failed.append(name)
            print("KNOWN  %s::%s  %s, %s" % (label, name, reason, waived))
        else:
            failed += 1
            if listed:
                reason = "%s, %s" % (reason, unwaived(known, label, name, failure, log_path))
            print("FAIL   %s::%s  %s" % (label, name, reason))
    if known_failed:
        print("%d known failures: %s" % (len(known_failed), ", ".join(known_failed)))
    if not_run:
        print("%d not run after the first failure" % not_run)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
