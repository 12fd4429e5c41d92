#!/usr/bin/env python3
"""Table of make pnr runs from the OpenROAD flow's reports and logs.

Every block named gets a row or a line saying why it has none. The script
exits 1 when any block has no figures, misses a figure or leaves a net
unrouted or a DRC violation.
"""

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
FLOW_ERROR = re.compile(r"^\[ERROR ([A-Z]+-\d+)\]|^Error: ")


class Miss(Exception):
    """A block whose run gives no complete figures."""


def read_figures(path):
    figures = {}
    for line in path.read_text().splitlines():
        match = FIGURE_LINE.match(line)
        if not match:
            raise Miss(f"{path}: line not understood: {line!r}")
        name, count, area_name, area, check, corner, slack = match.groups()
        if name:
            figures[name] = int(count)
        elif area_name:
            figures["area"] = float(area)
        else:
            if slack == "none":
                raise Miss(f"{path}: no {check} path at corner {corner}")
            figures[(check, corner)] = float(slack)
    needed = ["cells", "macros", "area", "unrouted"]
    needed += [(check, corner) for check in ("setup", "hold") for corner in CORNERS]
    for key in needed:
        if key not in figures:
            raise Miss(f"{path}: no figure for {key}")
    return figures


def read_drc(log_dir, report_dir):
    log = log_dir / "5_2_route.log"
    report = report_dir / "5_route_drc.rpt"
    for path in (log, report):
        if not path.is_file():
            raise Miss(f"{path} not found")
    counts = VIOLATIONS.findall(log.read_text())
    if not counts:
        raise Miss(f"{log}: no violation count from the detailed router")
    listed = report.read_text().count("violation type:")
    if listed != int(counts[-1]):
        raise Miss(f"{report} lists {listed} violations, {log} counts {counts[-1]}")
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
        raise Miss(f"{log_dir}: no step times in the logs")
    return seconds, peak_kb


def stop_reason(log_dir):
    """The last step log of a run that has no figures, and its first error."""
    logs = sorted(log_dir.glob("*.log")) if log_dir.is_dir() else []
    if not logs:
        return "no flow log"
    last = logs[-1]
    for line in last.read_text(errors="replace").splitlines():
        match = FLOW_ERROR.match(line.strip())
        if match:
            return f"stopped in {last.stem}: {line.strip()}"
    return f"no figures, last step log {last.name}"


def block_row(folder):
    block = folder.name
    log_dir = folder / "logs" / "asap7" / block / "base"
    report_dir = folder / "reports" / "asap7" / block / "base"
    figure_file = report_dir / "6_bll_figures.rpt"
    if not figure_file.is_file():
        raise Miss(stop_reason(log_dir))

    figures = read_figures(figure_file)
    drc = read_drc(log_dir, report_dir)
    seconds, peak_kb = read_resources(log_dir)

    misses = []
    slacks = [figures[(check, corner)] for check in ("setup", "hold") for corner in CORNERS]
    if min(slacks) < 0:
        misses.append("negative slack")
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} unrouted nets")
    if drc:
        misses.append(f"{drc} DRC violations")
    row = [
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
    return row, misses


def main():
    if len(sys.argv) < 2:
        print("ERROR: usage: pnr_report.py BUILD_FOLDER...")
        sys.exit(1)

    rows = []
    misses = []
    for folder in map(pathlib.Path, sys.argv[1:]):
        try:
            row, block_misses = block_row(folder)
        except Miss as miss:
            misses.append(f"{folder.name}: {miss}")
            continue
        rows.append(row)
        misses += [f"{folder.name}: {miss}" for miss in block_misses]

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
    print(f"{len(rows)} of {len(sys.argv) - 1} blocks have figures, {len(misses)} misses")
    if misses:
        sys.exit(1)


if __name__ == "__main__":
    main()
