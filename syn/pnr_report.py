#!/usr/bin/env python3
"""Table of make pnr runs from the OpenROAD flow's reports and logs."""

import pathlib
import re
import sys

CORNERS = ("WC", "BC")
FIGURE_LINE = re.compile(
    r"^(?:(cells|macros|unrouted) (\d+)|(area) (-?\d+\.\d+)"
    r"|(setup|hold) (WC|BC) (-?\d+\.\d+|none))$"
)
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
ELAPSED = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[h:\]min:sec\..*Peak memory: (\d+)KB\.$"
)


def fail(message):
    print(f"ERROR: {message}")
    sys.exit(1)


def read_figures(path):
    figures = {}
    for line in path.read_text().splitlines():
        match = FIGURE_LINE.match(line)
        if not match:
            fail(f"{path}: line not understood: {line!r}")
        name, count, area_name, area, check, corner, slack = match.groups()
        if name:
            figures[name] = int(count)
        elif area_name:
            figures["area"] = float(area)
        else:
            if slack == "none":
                fail(f"{path}: no {check} path at corner {corner}")
            figures[(check, corner)] = float(slack)
    needed = ["cells", "macros", "area", "unrouted"]
    needed += [(check, corner) for check in ("setup", "hold") for corner in CORNERS]
    for key in needed:
        if key not in figures:
            fail(f"{path}: no figure for {key}")
    return figures


def read_drc(log_dir, report_dir):
    log = log_dir / "5_2_route.log"
    report = report_dir / "5_route_drc.rpt"
    for path in (log, report):
        if not path.is_file():
            fail(f"{path} not found")
    counts = VIOLATIONS.findall(log.read_text())
    if not counts:
        fail(f"{log}: no violation count from the detailed router")
    listed = report.read_text().count("violation type:")
    if listed != int(counts[-1]):
        fail(f"{report} lists {listed} violations, {log} counts {counts[-1]}")
    return listed


def read_resources(log_dir):
    seconds = 0
    peak_kb = 0
    steps = 0
    for log in sorted(log_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line.strip())
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + int(secs)
                peak_kb = max(peak_kb, int(memory))
                steps += 1
    if steps == 0:
        fail(f"{log_dir}: no step times in the logs")
    return seconds, peak_kb


def main():
    if len(sys.argv) < 2:
        fail("usage: pnr_report.py BUILD_FOLDER...")

    rows = []
    misses = []
    for folder in map(pathlib.Path, sys.argv[1:]):
        block = folder.name
        log_dir = folder / "logs" / "asap7" / block / "base"
        report_dir = folder / "reports" / "asap7" / block / "base"
        figure_file = report_dir / "6_bll_figures.rpt"
        if not figure_file.is_file():
            fail(f"{figure_file} not found")

        figures = read_figures(figure_file)
        drc = read_drc(log_dir, report_dir)
        seconds, peak_kb = read_resources(log_dir)

        slacks = [figures[(check, corner)] for check in ("setup", "hold") for corner in CORNERS]
        if min(slacks) < 0:
            misses.append(f"{block}: negative slack")
        if figures["unrouted"]:
            misses.append(f"{block}: {figures['unrouted']} unrouted nets")
        if drc:
            misses.append(f"{block}: {drc} DRC violations")
        rows.append(
            [
                f"`{block}`",
                f"{figures['cells']:,}",
                str(figures["macros"]),
                f"{figures['area']:,.0f}",
                *(f"{slack:.0f}" for slack in slacks),
                str(figures["unrouted"]),
                str(drc),
                f"{seconds / 60:.0f}",
                f"{peak_kb / 1048576:.1f}",
            ]
        )

    header = [
        "Block",
        "Cells",
        "Macros",
        "Area (um2)",
        "Setup WC (ps)",
        "Setup BC (ps)",
        "Hold WC (ps)",
        "Hold BC (ps)",
        "Unrouted nets",
        "DRC",
        "Run time (min)",
        "Peak memory (GB)",
    ]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    for row in rows:
        print("| " + " | ".join(row) + " |")

    for miss in misses:
        print(f"MISS: {miss}")
    if misses:
        sys.exit(1)


if __name__ == "__main__":
    main()
