#!/usr/bin/env python3
"""Unit table of make synth from the Yosys statistics and the OpenSTA reports."""

import json
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNIT_DEPTH = 3
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHL|DLL)")
MACRO = re.compile(r"^fake(ram7|regfile)_")
TIME = r"-?\d+(?:\.\d+)?"
GZIP_NOTE = re.compile(r"^Found gzip magic in file .*, decompressing using zlib\.$")


class ReportError(Exception):
    pass


def read_stat(path):
    """Yosys stat -json, after the notes the Liberty reader prints."""
    lines = path.read_text().splitlines()
    start = 0
    while start < len(lines) and lines[start] != "{":
        if not GZIP_NOTE.match(lines[start]):
            raise ReportError("%s: unparsed line %r" % (path, lines[start]))
        start += 1
    try:
        return json.loads("\n".join(lines[start:]))["modules"]
    except (ValueError, KeyError) as error:
        raise ReportError("%s: %s" % (path, error))


def base_name(module):
    return module.lstrip("\\").split("$")[0]


def totals(modules, module, memo):
    """Cells, flops, area and macro counts of a module with everything below it."""
    if module in memo:
        return memo[module]
    stats = modules[module]
    cells = 0
    flops = 0
    macros = {}
    for cell_type, count in stats["num_cells_by_type"].items():
        child = "\\" + cell_type if "\\" + cell_type in modules else cell_type
        if child in modules:
            below = totals(modules, child, memo)
            cells += count * below[0]
            flops += count * below[1]
            for name, number in below[3].items():
                macros[name] = macros.get(name, 0) + count * number
        elif MACRO.match(cell_type):
            macros[cell_type] = macros.get(cell_type, 0) + count
        else:
            cells += count
            if FLOP.match(cell_type):
                flops += count
    # Yosys gives the area with everything below the module, macros included
    area = float(stats.get("area", 0.0))
    memo[module] = (cells, flops, area, macros)
    return memo[module]


def read_sections(path, names):
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        match = re.match(r"^== (\S+)$", line)
        if match:
            current = match.group(1)
            sections[current] = []
        elif current is None:
            raise ReportError("%s: unparsed line %r" % (path, line))
        else:
            sections[current].append(line)
    for name in names:
        if name not in sections:
            raise ReportError("%s: no %s section" % (path, name))
    return sections


def read_timing(path):
    sections = read_sections(path, ["totals", "units"])
    result = {}
    for line in sections["totals"]:
        match = re.match(r"^(wns|tns|endpoints) (%s)$" % TIME, line)
        internal = re.match(r"^internal (%s) (\S+) (\S+)$" % TIME, line)
        if match:
            result[match.group(1)] = float(match.group(2))
        elif internal:
            result["internal"] = (float(internal.group(1)), internal.group(2), internal.group(3))
        else:
            raise ReportError("%s: unparsed line %r" % (path, line))
    for key in ("wns", "tns", "endpoints", "internal"):
        if key not in result:
            raise ReportError("%s: no %s line" % (path, key))
    units = {}
    for line in sections["units"]:
        match = re.match(r"^(\S+) (%s) (\S+) (\S+)$" % TIME, line)
        if not match:
            raise ReportError("%s: unparsed line %r" % (path, line))
        units[match.group(1)] = (float(match.group(2)), match.group(3), match.group(4))
    if not units:
        raise ReportError("%s: no unit has a timed endpoint" % path)
    return result, units


def check_paths(path, units):
    sections = read_sections(path, list(units))
    for unit, lines in sections.items():
        if not any(re.search(r"slack \((MET|VIOLATED)\)$", line) for line in lines):
            raise ReportError("%s: the path of %s has no slack line" % (path, unit))


def read_hierarchy(path):
    instances = []
    for line in path.read_text().splitlines():
        match = re.match(r"^(\S+) (\S+)$", line)
        if not match:
            raise ReportError("%s: unparsed line %r" % (path, line))
        # OpenSTA escapes the brackets of generate blocks in module names
        module = match.group(2).replace("\\[", "[").replace("\\]", "]")
        instances.append((match.group(1), module))
    return instances


def core_modules():
    return {path.stem for path in (ROOT / "rtl" / "core").glob("*.v")}


def summarize(prefix):
    prefix = Path(prefix)
    top = prefix.name.rsplit("_", 1)[0]
    modules = read_stat(Path(str(prefix) + ".stat.json"))
    timing, unit_slacks = read_timing(Path(str(prefix) + ".timing.txt"))
    check_paths(Path(str(prefix) + ".paths.txt"), unit_slacks)
    instances = read_hierarchy(Path(str(prefix) + ".hier.txt"))

    # An unmapped internal cell has no timing model, so the table would be wrong
    for module, stats in sorted(modules.items()):
        for cell_type in sorted(stats["num_cells_by_type"]):
            if cell_type.startswith("$") and cell_type not in modules:
                raise ReportError("%s: %d unmapped %s cells in %s" % (
                    prefix, stats["num_cells_by_type"][cell_type], cell_type, base_name(module)))

    top_module = next((name for name in modules if base_name(name) == top), None)
    if top_module is None:
        raise ReportError("%s: module %s missing from the statistics" % (prefix, top))

    # Rows: the top and every unit instance of rtl/core below it
    core = core_modules()
    rows = [(top, top_module)]
    for instance, module in instances:
        if base_name(module) in core:
            key = module if module in modules else "\\" + module
            if key not in modules:
                raise ReportError("%s: no statistics for %s" % (prefix, module))
            rows.append((instance, key))

    memo = {}
    table = []
    for instance, module in rows:
        cells, flops, area, macros = totals(modules, module, memo)
        inside = [
            value for unit, value in unit_slacks.items()
            if instance == top or unit == instance or unit.startswith(instance + "/")
        ]
        if instance == top:
            inside = list(unit_slacks.values())
        if inside:
            slack, start, end = min(inside, key=lambda value: value[0])
            worst = "%.0f" % slack
            path = "%s to %s" % (start, end)
        else:
            worst = "no endpoint"
            path = ""
        macro_text = ", ".join("%d x %s" % (count, name) for name, count in sorted(macros.items()))
        table.append([
            instance, base_name(module), str(cells), str(flops), "%.0f" % area,
            macro_text or "none", worst, path,
        ])
    return timing, table


def main():
    if len(sys.argv) < 2:
        print("usage: summary.py OUTPUT_PREFIX...")
        return 1
    lines = []
    try:
        for prefix in sys.argv[1:]:
            timing, table = summarize(prefix)
            lines.append("%s: WNS %.0f ps, TNS %.0f ps over %d endpoints" % (
                Path(prefix).name, timing["wns"], timing["tns"], timing["endpoints"]))
            lines.append("")
            lines.append("Worst register-to-register path: %.0f ps, %s to %s" % timing["internal"])
            lines.append("")
            header = ["Instance", "Module", "Cells", "Flops", "Area (um2)", "Macros",
                      "Worst slack (ps)", "Worst path"]
            lines.append("| " + " | ".join(header) + " |")
            lines.append("|" + "---|" * len(header))
            lines.extend("| " + " | ".join(row) + " |" for row in table)
            lines.append("")
    except (OSError, ReportError) as error:
        print("ERROR: %s" % error)
        return 1
    text = "\n".join(lines)
    (Path(sys.argv[1]).parent / "summary.md").write_text(text + "\n")
    print(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
