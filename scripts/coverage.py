#!/usr/bin/env python3
"""Merge the test runs' Verilator coverage and cover points, and report them."""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
KNOWN_MISSES = ROOT / "dv" / "coverage_known_misses.txt"
GOAL = 90.0
DATA_HEADER = "# SystemC::Coverage-3"


class CoverageError(Exception):
    """Data that is missing or cannot be read, which fails the report."""


def read_exclusions():
    """Entries of the form: kind | file or cover point | source text or bin | reason."""
    entries = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 4 or fields[0] not in ("line", "branch", "function", "point") or not all(fields):
            raise CoverageError("%s:%d is not kind | where | what | reason" % (EXCLUSIONS.name, number))
        entries.append({"kind": fields[0], "where": fields[1], "what": fields[2],
                        "reason": fields[3], "number": number, "removed": 0})
    return entries


def read_known_misses():
    """Floors of a measured shortfall and cover bins known to be missed."""
    floors = {}
    gaps = {}
    if not KNOWN_MISSES.exists():
        raise CoverageError("%s is missing" % KNOWN_MISSES.relative_to(ROOT))
    for number, line in enumerate(KNOWN_MISSES.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        where = "%s:%d" % (KNOWN_MISSES.name, number)
        if fields[0] in ("lines", "branches") and len(fields) == 2:
            try:
                floors[fields[0]] = float(fields[1].rstrip("%"))
            except ValueError:
                raise CoverageError("%s has no percentage" % where) from None
        elif fields[0] == "gap" and len(fields) == 3 and all(fields):
            gaps[(fields[1], fields[2])] = number
        else:
            raise CoverageError("%s is neither lines | percent, branches | percent nor gap | point | bin"
                                % where)
    return floors, gaps


def check_data(path):
    """A counts file must be whole, because verilator_coverage takes a cut one silently."""
    record = re.compile(r"C '[^']*' \d+\n\Z")
    with open(path, errors="replace") as stream:
        if stream.readline().strip() != DATA_HEADER:
            raise CoverageError("%s is not a Verilator coverage file" % path)
        count = 0
        for number, text in enumerate(stream, 2):
            if not record.match(text):
                raise CoverageError("%s:%d is not a coverage record" % (path, number))
            count += 1
    if not count:
        raise CoverageError("%s holds no coverage record" % path)


def read_info(path):
    """Line and branch counts per file from verilator_coverage's lcov output."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for text in path.read_text().splitlines():
        tag, _, value = text.partition(":")
        if tag == "SF":
            current = Path(value).resolve()
        elif tag == "DA" and current:
            number, count = value.split(",")[:2]
            lines[current][int(number)] = lines[current].get(int(number), 0) + int(count)
        elif tag == "BRDA" and current:
            fields = value.split(",")
            if len(fields) != 4:
                raise CoverageError("unexpected branch record in %s: %s" % (path, text))
            number, block, name, count = fields
            key = (int(number), block, name, len(branches[current]))
            branches[current][key] = 0 if count == "-" else int(count)
        elif tag in ("TN", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH") or text == "end_of_record":
            pass
        else:
            raise CoverageError("unexpected line in %s: %s" % (path, text))
    return lines, branches


def apply_exclusions(entries, lines, branches):
    for entry in entries:
        if entry["kind"] == "point":
            continue
        path = (ROOT / entry["where"]).resolve()
        if not path.exists():
            raise CoverageError("exclusion on line %d names a missing file %s" % (entry["number"], entry["where"]))
        source = path.read_text().splitlines()
        numbers = {index + 1 for index, text in enumerate(source) if entry["what"] in text}
        if entry["kind"] == "function":
            numbers = function_lines(source, entry["what"])
        for key in [key for key in branches.get(path, {}) if key[0] in numbers]:
            del branches[path][key]
            entry["removed"] += 1
        if entry["kind"] in ("line", "function"):
            for number in numbers & set(lines.get(path, {})):
                del lines[path][number]
                entry["removed"] += 1
        if not entry["removed"]:
            raise CoverageError("exclusion on line %d matches no coverage point in %s"
                                % (entry["number"], entry["where"]))


def function_lines(source, name):
    """Lines of a Verilog function, from its header to endfunction."""
    header = re.compile(r"^\s*function\b.*\b%s\s*[;(]" % re.escape(name))
    for index, text in enumerate(source):
        if header.match(text):
            end = next(number for number in range(index, len(source)) if "endfunction" in source[number])
            return set(range(index + 1, end + 2))
    return set()


def read_points(folders):
    hits = defaultdict(lambda: defaultdict(int))
    files = 0
    for folder in folders:
        for path in sorted(Path(folder).glob("*.yml")):
            try:
                data = yaml.safe_load(path.read_text())
            except yaml.YAMLError as error:
                raise CoverageError("%s cannot be read: %s" % (path, error)) from None
            if not isinstance(data, dict):
                raise CoverageError("%s is not a cover point database" % path)
            files += 1
            for name, item in data.items():
                if not isinstance(item, dict) or "bins:_hits" not in item:
                    continue
                for bin_name, count in item["bins:_hits"].items():
                    hits[name][str(bin_name)] += int(count)
    return hits, files


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build/cov")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--variants", default="srv,edge")
    args = parser.parse_args()
    out = (ROOT / args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    report = []
    try:
        measure(args, out, problems, report)
    except (CoverageError, OSError, ValueError, KeyError) as error:
        problems.append("%s: %s" % (type(error).__name__, error))
    return finish(problems, report, out)


def measure(args, out, problems, report):
    build_root = (ROOT / args.build_dir).resolve()

    # Test runs of each variant's last whole suite
    records = []
    for variant in args.variants.split(","):
        path = build_root / ("%s.runs.json" % variant)
        if not path.exists():
            problems.append("no record of a whole %s suite in %s" % (variant, path))
            continue
        records.append(json.loads(path.read_text()))
    data_files = []
    folders = []
    for record in records:
        if not record["runs"]:
            problems.append("the %s record names no test run" % record["variant"])
        for run in record["runs"]:
            data = Path(run["coverage"])
            if not data.exists() or data.stat().st_size == 0:
                problems.append("no coverage data from %s" % run["label"])
                continue
            check_data(data)
            data_files.append(str(data))
            folders.append(run["test_dir"])
        ran = {"/".join(run["label"].split("/")[:3]) for run in record["runs"]}
        for build in record["builds"]:
            if build not in ran:
                problems.append("no test ran on the build %s" % build)
    if not data_files:
        problems.append("no coverage data at all")
        return

    # Merge with verilator_coverage
    info = out / "merged.info"
    info.unlink(missing_ok=True)
    listing = out / "data_files.txt"
    listing.write_text("\n".join(data_files) + "\n")
    result = subprocess.run(["verilator_coverage", "--write-info", str(info)] + data_files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not info.exists():
        problems.append("verilator_coverage failed: " + (result.stderr.strip() or "no output"))
        return

    entries = read_exclusions()
    floors, gaps = read_known_misses()
    lines, branches = read_info(info)

    # Shipped RTL only, without the bound checkers
    def counted(path):
        relative = path.relative_to(ROOT) if path.is_relative_to(ROOT) else None
        return relative is not None and relative.parts[0] == "rtl" and not path.name.endswith("_sva.sv")

    lines = {path: counts for path, counts in lines.items() if counted(path)}
    branches = {path: counts for path, counts in branches.items() if counted(path)}
    if not lines or not any(branches.values()):
        problems.append("the merged data holds no line or no branch of rtl/")
        return
    apply_exclusions(entries, lines, branches)

    runs = sum(len(record["runs"]) for record in records)
    report.append("Verilator line and branch coverage of rtl/ without the *_sva.sv checkers and")
    report.append("testbench wrappers, merged from %d test runs (%s), with %d exclusions from %s"
                  % (runs, ", ".join("%s seed %d, %s suite, %d runs" % (record["variant"], record["seed"],
                                                                 record.get("suite", "full"), len(record["runs"]))
                                     for record in records),
                     len(entries), EXCLUSIONS.relative_to(ROOT)))
    report.append("The test runs are listed at the end of %s" % (out / "report.txt"))
    report.append("")
    report.append("%-44s %7s %7s %9s %9s" % ("file", "lines", "line %", "branches", "branch %"))
    total = [0, 0, 0, 0]
    missed = []
    for path in sorted(set(lines) | set(branches)):
        line_counts = lines.get(path, {})
        branch_counts = branches.get(path, {})
        if not line_counts and not branch_counts:
            continue
        line_hit = sum(1 for count in line_counts.values() if count)
        branch_hit = sum(1 for count in branch_counts.values() if count)
        total = [total[0] + line_hit, total[1] + len(line_counts), total[2] + branch_hit,
                 total[3] + len(branch_counts)]
        name = str(path.relative_to(ROOT))
        report.append("%-44s %7d %7.1f %9d %9.1f" % (name, len(line_counts), percent(line_hit, len(line_counts)),
                                                     len(branch_counts), percent(branch_hit, len(branch_counts))))
        missed += ["%s:%d line" % (name, number) for number, count in sorted(line_counts.items()) if not count]
        missed += ["%s:%d branch %s" % (name, key[0], key[2]) for key, count in sorted(branch_counts.items())
                   if not count]
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    report.append("%-44s %7d %7.1f %9d %9.1f" % ("total", total[1], line_percent, total[3], branch_percent))
    (out / "missed.txt").write_text("\n".join(missed) + "\n")
    report.append("")
    report.append("%d lines and branches never hit are listed in %s" % (len(missed), out / "missed.txt"))

    # Against the goal, or against the floor of a listed shortfall
    report.append("")
    for label, value in (("lines", line_percent), ("branches", branch_percent)):
        shown = round(value, 1)
        floor = floors.get(label)
        if shown >= GOAL:
            note = "" if floor is None else ", the listed floor of %.1f%% can go" % floor
            report.append("%s %.1f%%, goal %.0f%% met%s" % (label, shown, GOAL, note))
        elif floor is None:
            problems.append("%s %.1f%%, below the %.0f%% goal, and %s lists no floor"
                            % (label, shown, GOAL, KNOWN_MISSES.relative_to(ROOT)))
        elif shown < floor:
            problems.append("%s %.1f%%, below the %.0f%% goal and below the listed floor of %.1f%%"
                            % (label, shown, GOAL, floor))
        else:
            report.append("KNOWN MISS %s %.1f%%, below the %.0f%% goal, listed floor %.1f%%"
                          % (label, shown, GOAL, floor))

    # Cover points of the test plan
    hits, files = read_points(folders)
    if not hits:
        problems.append("no cover point database from any test run")
    waived = {(entry["where"], entry["what"]): entry for entry in entries if entry["kind"] == "point"}
    known_gaps = []
    report.append("")
    report.append("Cover points from %d test runs that wrote their database" % files)
    report.append("%-36s %-26s %9s" % ("cover point", "bin", "hits"))
    bins = 0
    bins_hit = 0
    for name in sorted(hits):
        for bin_name, count in hits[name].items():
            note = ""
            if (name, bin_name) in waived:
                waived[(name, bin_name)]["removed"] += 1
                note = "  excluded: " + waived[(name, bin_name)]["reason"]
            else:
                bins += 1
                bins_hit += 1 if count else 0
                if count and (name, bin_name) in gaps:
                    note = "  listed as a gap but hit"
                elif not count and (name, bin_name) in gaps:
                    note = "  GAP, listed"
                    known_gaps.append("%s %s" % (name, bin_name))
                elif not count:
                    note = "  GAP"
                    problems.append("cover point %s bin %s never hit and not listed" % (name, bin_name))
            report.append("%-36s %-26s %9d%s" % (name, bin_name, count, note))
    for (name, bin_name), number in gaps.items():
        if bin_name not in hits.get(name, {}):
            problems.append("%s:%d names no cover bin" % (KNOWN_MISSES.name, number))
    for entry in waived.values():
        if not entry["removed"]:
            problems.append("exclusion on line %d names no cover bin" % entry["number"])
    report.append("%d of %d cover bins hit" % (bins_hit, bins))
    if known_gaps:
        report.append("KNOWN MISS %d cover bins never hit, listed in %s"
                      % (len(known_gaps), KNOWN_MISSES.relative_to(ROOT)))

    report.append("")
    report.append("Exclusions")
    for entry in entries:
        report.append("%s %s %s: %d points, %s" % (entry["kind"], entry["where"], entry["what"], entry["removed"],
                                                  entry["reason"]))
    report.append("")
    report.append("Test runs")
    for record in records:
        report += ["%s %s" % (run["label"], ",".join(run["tests"])) for run in record["runs"]]


def finish(problems, report, out):
    for problem in problems:
        report.append("FAIL %s" % problem)
    report.append("coverage %s" % ("failed" if problems else "passed"))
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(line for line in report if not re.match(r"^(srv|edge)/", line)))
    print("full report in %s" % (out / "report.txt"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
