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
GOAL = 90.0


def read_exclusions():
    """Entries of the form: kind | file or cover point | source text or bin | reason."""
    entries = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 4 or fields[0] not in ("line", "branch", "function", "point") or not all(fields):
            raise ValueError("%s:%d is not kind | where | what | reason" % (EXCLUSIONS.name, number))
        entries.append({"kind": fields[0], "where": fields[1], "what": fields[2],
                        "reason": fields[3], "number": number, "removed": 0})
    return entries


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
            number, block, name, count = value.split(",")
            key = (int(number), block, name, len(branches[current]))
            branches[current][key] = 0 if count == "-" else int(count)
        elif tag in ("TN", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH") or text == "end_of_record":
            pass
        else:
            raise ValueError("unexpected line in %s: %s" % (path, text))
    return lines, branches


def apply_exclusions(entries, lines, branches):
    for entry in entries:
        if entry["kind"] == "point":
            continue
        path = (ROOT / entry["where"]).resolve()
        if not path.exists():
            raise ValueError("exclusion on line %d names a missing file %s" % (entry["number"], entry["where"]))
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
            raise ValueError("exclusion on line %d matches no coverage point in %s" % (entry["number"], entry["where"]))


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
            data = yaml.safe_load(path.read_text())
            if not isinstance(data, dict):
                raise ValueError("%s is not a cover point database" % path)
            files += 1
            for name, item in data.items():
                if "bins:_hits" not in item:
                    continue
                for bin_name, count in item["bins:_hits"].items():
                    hits[name][str(bin_name)] += int(count)
    return hits, files


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build/sim")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--variants", default="srv,edge")
    args = parser.parse_args()
    build_root = (ROOT / args.build_dir).resolve()
    out = (ROOT / args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    report = []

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
        for run in record["runs"]:
            data = Path(run["coverage"])
            if not data.exists() or data.stat().st_size == 0:
                problems.append("no coverage data from %s" % run["label"])
                continue
            data_files.append(str(data))
            folders.append(run["test_dir"])
        ran = {"/".join(run["label"].split("/")[:3]) for run in record["runs"]}
        for build in record["builds"]:
            if build not in ran:
                problems.append("no test ran on the build %s" % build)
    if not data_files:
        problems.append("no coverage data at all")
        return finish(problems, report, out)

    # Merge with verilator_coverage
    info = out / "merged.info"
    info.unlink(missing_ok=True)
    listing = out / "data_files.txt"
    listing.write_text("\n".join(data_files) + "\n")
    result = subprocess.run(["verilator_coverage", "--write-info", str(info)] + data_files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not info.exists():
        problems.append("verilator_coverage failed: " + (result.stderr.strip() or "no output"))
        return finish(problems, report, out)

    entries = read_exclusions()
    lines, branches = read_info(info)

    # Shipped RTL only, without the bound checkers
    def counted(path):
        relative = path.relative_to(ROOT) if path.is_relative_to(ROOT) else None
        return relative is not None and relative.parts[0] == "rtl" and not path.name.endswith("_sva.sv")

    lines = {path: counts for path, counts in lines.items() if counted(path)}
    branches = {path: counts for path, counts in branches.items() if counted(path)}
    if not lines:
        problems.append("the merged data holds no line of rtl/")
        return finish(problems, report, out)
    apply_exclusions(entries, lines, branches)

    runs = sum(len(record["runs"]) for record in records)
    report.append("Verilator line and branch coverage of rtl/ without the *_sva.sv checkers and")
    report.append("testbench wrappers, merged from %d test runs (%s), with %d exclusions from %s"
                  % (runs, ", ".join("%s seed %d" % (record["variant"], record["seed"]) for record in records),
                     len(entries), EXCLUSIONS.relative_to(ROOT)))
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
    for label, value in (("lines", line_percent), ("branches", branch_percent)):
        if value < GOAL:
            problems.append("%.1f%% of %s hit, below %.0f%%" % (value, label, GOAL))

    # Cover points of the test plan
    hits, files = read_points(folders)
    if not hits:
        problems.append("no cover point database from any test run")
    waived = {(entry["where"], entry["what"]): entry for entry in entries if entry["kind"] == "point"}
    report.append("")
    report.append("Cover points from %d test runs that wrote their database" % files)
    report.append("%-36s %-26s %9s" % ("cover point", "bin", "hits"))
    for name in sorted(hits):
        for bin_name, count in hits[name].items():
            note = ""
            if (name, bin_name) in waived:
                waived[(name, bin_name)]["removed"] += 1
                note = "  excluded: " + waived[(name, bin_name)]["reason"]
            elif not count:
                note = "  GAP"
                problems.append("cover point %s bin %s never hit" % (name, bin_name))
            report.append("%-36s %-26s %9d%s" % (name, bin_name, count, note))
    for entry in waived.values():
        if not entry["removed"]:
            problems.append("exclusion on line %d names no cover bin" % entry["number"])

    report.append("")
    report.append("Exclusions")
    for entry in entries:
        report.append("%s %s %s: %d points, %s" % (entry["kind"], entry["where"], entry["what"], entry["removed"],
                                                  entry["reason"]))
    report.append("")
    report.append("Test runs")
    for record in records:
        report += ["%s %s" % (run["label"], ",".join(run["tests"])) for run in record["runs"]]
    return finish(problems, report, out)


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
