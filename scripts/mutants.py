#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks RTL lines with shuf, half in control logic, picks each line's
fault from the fixed operator list, and appends rows to the table. Rows are
never rewritten, and a later draw only adds rows.
check: says for every row whether its old text is still on the line it
names, where it moved to, or that it is gone.
run: applies each selected row to a copy of the tree and runs the row's
tests there until the first one fails, in the row's own variant if it names
one. A test failure (including the
testbench's cycle watchdog) kills the mutant. A build error or a wall-clock
time-out does not.
"""

import argparse
import concurrent.futures
import os
import queue
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
DISPOSITIONS = ROOT / "dv" / "mutants" / "dispositions.tsv"
MAX_WAIVED = 2
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py",
    "# plants in a copy of the RTL, never in the product, to check that the named",
    "# tests catch it. Columns: id, unit, file, line, class, old text, new text, tests,",
    "# and the variant to run in where a row needs its own.",
]
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "tests", "variant"]

# Fixed operator list, tried on a line in this order of preference
OPERATORS = [
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("band-to-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-to-band", r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|state|grant|full|empty|count|ptr|pending|busy|nack|"
    r"blocked|lock|hit|alloc|free|last|done|retry|credit|stall|take|pop|push"
)
SKIP = re.compile(
    r"^\s*(//|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|`|genvar\b|"
    r"integer\b|function\b|endfunction|task\b|endtask|\.\w+\s*\(|\)\s*;|reg\s|wire\s+\[?[^=]*;)"
)

# Unit of a file, and the test area that checks it
UNIT_AREAS = [
    ("bll_tagpipe", "tagpipe"),
    ("bll_mshr", "mshr"),
    ("bll_ingress", "ingress"),
    ("bll_data", "data"),
    ("bll_egress", "egress"),
    ("bll_regs", "regs"),
    ("bll_cfgstop", "regs"),
    ("bll_occring", "occring"),
    ("bll_umon", "umon"),
    ("bll_pctl", "pctl"),
    ("bll_slice", "top"),
    ("bll_top", "top"),
]


def unit_of(path):
    name = path.name
    if path.parent.name == "lib":
        return name[:-2]
    for prefix, area in UNIT_AREAS:
        if name.startswith(prefix):
            return area
    return None


def tests_of(unit):
    """Test modules of the area that checks a unit."""
    if unit.startswith("bll_"):
        return ["test_" + unit]
    area = ROOT / "dv" / ("top" if unit == "top" else "unit/" + unit)
    manifest = area / "manifest.py"
    if not manifest.exists():
        return []
    scope = {}
    exec(compile(manifest.read_text(), str(manifest), "exec"), scope)
    modules = []
    for entry in scope["BUILDS"]:
        for module in entry["tests"]:
            if module not in modules:
                modules.append(module)
    return modules


def candidates(units=None):
    files = sorted(ROOT.glob("rtl/core/*.v")) + sorted(ROOT.glob("rtl/lib/*.v"))
    control, data = [], []
    for path in files:
        # macro tiling is built only for synthesis, where no test can reach it
        if path.name.endswith(("_tile.v", "_tiles.v")) or unit_of(path) is None:
            continue
        if units and unit_of(path) not in units:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # reset lines would only test that the design comes out of reset
            if not text.strip() or SKIP.match(text) or "rst_n" in text:
                continue
            if not any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                continue
            key = "%s:%d" % (path.relative_to(ROOT), number)
            (control if CONTROL_WORDS.search(text) else data).append(key)
    return control, data


def shuf(items, count):
    if not items or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count)], input="\n".join(items) + "\n", capture_output=True,
        text=True, check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            row = dict(zip(COLUMNS, fields))
            row.setdefault("variant", "")
            rows.append(row)
    return rows


def draw(count, units=None):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = candidates(units)
    control = [key for key in control if tuple(key.rsplit(":", 1)) not in taken]
    data = [key for key in data if tuple(key.rsplit(":", 1)) not in taken]
    picked = [(key, "control") for key in shuf(control, count // 2)]
    picked += [(key, "data") for key in shuf(data, count - len(picked))]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    lines = []
    for key, kind in picked:
        file_name, number = key.rsplit(":", 1)
        path = ROOT / file_name
        old = path.read_text().splitlines()[int(number) - 1]
        usable = [op for op in OPERATORS if re.search(op[1], old)]
        choice = shuf([op[0] for op in usable], 1)[0]
        _, pattern, replacement = next(op for op in usable if op[0] == choice)
        new = re.sub(pattern, replacement, old, count=1)
        unit = unit_of(path)
        lines.append(
            "\t".join([
                str(next_id), unit, file_name, number, kind, old.strip(), new.strip(),
                ",".join(tests_of(unit)),
            ])
        )
        next_id += 1
    text = TABLE.read_text() if TABLE.exists() else "\n".join(HEADER) + "\n"
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text(text + "\n".join(lines) + "\n")
    print("drew %d rows into %s" % (len(lines), TABLE.relative_to(ROOT)))


def locate(lines, row):
    """Line number of a row's old text: where it was drawn, or where it moved to."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    # Edits above the line move it; take the copy nearest to where it was
    return min(matches, key=lambda candidate: abs(candidate - number))


def check():
    """Print where every row's old text is now. Fails on a row whose line is gone."""
    gone = 0
    for row in read_table():
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = locate(lines, row)
        matches = sum(1 for text in lines if text.strip() == row["old"])
        if number is None:
            state = "gone"
            gone += 1
        elif number == int(row["line"]):
            state = "at line"
        else:
            state = "moved to %d" % number
        if matches > 1:
            state += ", %d lines hold the text" % matches
        print("%-4s %s:%s %s" % (row["id"], row["file"], row["line"], state))
    print("%d rows gone" % gone)
    return 1 if gone else 0


def run_row(row, variant, slot, seed):
    # The copy sits at the same path for every row of a slot, because
    # Verilator writes source paths into the C++ and the compiler cache
    # would miss on a new one
    shutil.rmtree(slot, ignore_errors=True)
    slot.mkdir(parents=True)
    copy = slot / "tree"
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    path = copy / row["file"]
    lines = path.read_text().splitlines()
    number = locate(lines, row)
    if number is None:
        return "line gone"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines) + "\n")
    if not row["tests"]:
        return "no test"
    log = slot / "run.log"
    start = time.monotonic()
    with log.open("w") as stream:
        process = subprocess.Popen(
            [sys.executable, "scripts/run_tests.py", "--variant", variant, "--tests", row["tests"],
             "--seed", str(seed), "--build-dir", "build/mutant", "--jobs", "2", "--stop-on-fail"],
            cwd=copy, stdout=stream, stderr=subprocess.STDOUT,
        )
        # wait4 counts the CPU time of the row's builds and tests too
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    output = log.read_text()
    failures = [line for line in output.splitlines() if line.startswith("FAIL")]
    real = [line for line in failures if "timed out" not in line]
    if "BUILD FAILED" in output:
        outcome = "does not build"
        print("       row %s build output ends:\n%s" % (row["id"], "\n".join(output.splitlines()[-15:])),
              flush=True)
    elif real:
        outcome = "killed"
    elif failures:
        outcome = "timed out"
    else:
        outcome = "survived"
    print("TIME   mutant %s %s, %.0f s, cpu %.0f s" % (row["id"], outcome, time.monotonic() - start,
                                                     usage.ru_utime + usage.ru_stime), flush=True)
    if failures:
        print("       %s" % failures[0], flush=True)
    return outcome


def run(ids, ci_only, variant, jobs, seed):
    rows = read_table()
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if ci_only:
        units = set()
        if CI_UNITS.exists():
            units = {line.split()[0] for line in CI_UNITS.read_text().splitlines()
                     if line.strip() and not line.startswith("#")}
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("no mutant rows selected")
        print("0 passed, 1 failed")
        return 1
    # Rows proved equivalent or waived are reported, not run
    settled = {}
    if DISPOSITIONS.exists():
        for line in DISPOSITIONS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                row_id, kind, reason = line.split("\t")[:3]
                settled[row_id] = (kind, reason)
    waived = [row_id for row_id, (kind, _) in settled.items() if kind == "waived"]
    if len(waived) > MAX_WAIVED:
        print("ERROR: %d rows waived, at most %d allowed" % (len(waived), MAX_WAIVED))
        print("0 passed, 1 failed")
        return 1
    # Rows of one unit run one after the other, so that with one job each
    # finds the files of the row before it in the compiler cache
    pending = sorted((row for row in rows if row["id"] not in settled), key=lambda row: row["unit"])
    killed = 0
    others = 0
    # A top-level build can fail for want of memory on a loaded machine, so a
    # row that does not build is built once more before it counts
    slots = queue.Queue()
    for index in range(jobs):
        slots.put(ROOT / "build" / "mutant_slots" / str(index))

    def run_row_again(row):
        slot = slots.get()
        try:
            outcome = run_row(row, row["variant"] or variant, slot, seed)
            if outcome == "does not build":
                outcome = run_row(row, row["variant"] or variant, slot, seed)
        finally:
            slots.put(slot)
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = dict(zip([row["id"] for row in pending], pool.map(run_row_again, pending)))
    shutil.rmtree(ROOT / "build" / "mutant_slots", ignore_errors=True)
    for row in rows:
        if row["id"] in settled:
            kind, reason = settled[row["id"]]
            outcome = kind
        else:
            outcome = outcomes[row["id"]]
        print("%-4s %-10s %-16s %-5s %s:%s" % (row["id"], row["unit"], outcome, row["variant"] or variant,
                                               row["file"], row["line"]))
        if outcome in ("killed", "equivalent", "waived"):
            killed += 1
        else:
            others += 1
    print("%d killed or settled, %d not killed" % (killed, others))
    print("%d passed, %d failed" % (killed, others))
    return 0 if others == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--units", default="", help="draw only from these units (comma list)")
    sub.add_parser("check")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--ci", action="store_true")
    run_parser.add_argument("--variant", default="srv")
    run_parser.add_argument("--seed", type=int, default=1)
    run_parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, [item for item in args.units.split(",") if item] or None)
        return 0
    if args.command == "check":
        return check()
    ids = [item for item in args.ids.split(",") if item]
    return run(ids, args.ci, args.variant, args.jobs, args.seed)


if __name__ == "__main__":
    os.chdir(ROOT)
    sys.exit(main())
