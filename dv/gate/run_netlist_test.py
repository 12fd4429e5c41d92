#!/usr/bin/env python3
"""Build bll_top in Icarus Verilog and run the netlist test on it with cocotb."""

import argparse
import os
import sys
import time
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
TEST_MODULE = "test_netlist"


def rtl_sources():
    sources = []
    for line in (ROOT / "rtl" / "bll_rtl.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+"):
            sources.append(ROOT / line)
    return sources


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--params", required=True, help="bll_top parameters as NAME=VALUE words")
    parser.add_argument("--netlist", help="synthesized bll_top, without which the RTL runs")
    parser.add_argument("--cells", nargs="*", default=[], help="cell and macro models")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    build_dir = Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    parameters = {}
    includes = []
    if args.netlist:
        sources = [Path(args.netlist)] + [Path(cell) for cell in args.cells]
    else:
        sources = rtl_sources()
        includes = [ROOT / "rtl" / "include"]
        parameters = dict(item.split("=") for item in args.params.split())
    missing = [str(source) for source in sources if not source.is_file()]
    if missing:
        print("ERROR: missing sources: %s" % ", ".join(missing))
        return 1

    runner = get_runner("icarus")
    start = time.monotonic()
    runner.build(sources=sources, includes=includes, parameters=parameters, hdl_toplevel="bll_top",
                 build_dir=build_dir, timescale=("1ns", "1ps"), always=True,
                 log_file=build_dir / "build.log")
    print("TIME   build %.0f s" % (time.monotonic() - start), flush=True)

    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    python_path = os.pathsep.join([str(ROOT / "dv" / "gate"), str(ROOT / "dv"), str(ROOT)])
    start = time.monotonic()
    try:
        runner.test(test_module=TEST_MODULE, hdl_toplevel="bll_top", hdl_toplevel_lang="verilog",
                    build_dir=build_dir, test_dir=build_dir, seed=args.seed, results_xml=results,
                    extra_env={"PYTHONPATH": python_path, "BLL_NETLIST_PARAMS": args.params},
                    log_file=build_dir / "test.log")
    except (SystemExit, RuntimeError) as error:
        print("ERROR: the simulation did not finish: %s" % error)
    print("TIME   test %.0f s" % (time.monotonic() - start), flush=True)

    try:
        tests, failed = get_results(results)
    except RuntimeError as error:
        print(error)
        return 1
    print("%d passed, %d failed, see %s" % (tests - failed, failed, build_dir / "test.log"))
    return 0 if tests and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
