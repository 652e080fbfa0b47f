#!/usr/bin/env python3
"""Gate-level tests of cty_tsu."""

import argparse
import functools
import os
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
# The simulators take their Python path from this process
sys.path[:0] = [str(ROOT), str(ROOT / "dv" / "tb"), str(ROOT / "dv" / "gates")]

import runner  # noqa: E402
from cocotb_tools.runner import get_results, get_runner  # noqa: E402

MODULE = "gate_cases"
TESTS = runner.cocotb_tests(ROOT / "dv" / "gates" / f"{MODULE}.py")
TOP = "cty_tsu"
CELLS = Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2" / "libs.ref" / "sg13g2_stdcell" / "verilog"


def arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    view = parser.add_mutually_exclusive_group(required=True)
    view.add_argument("--netlist", type=Path, help="synthesized or routed netlist, run in Icarus")
    view.add_argument("--rtl", action="store_true", help="the RTL with its checkers, run in Verilator")
    parser.add_argument("--cells", type=Path, default=CELLS, help="folder of the library cell models")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "gatesim")
    parser.add_argument("tests", nargs="*", default=TESTS, help=f"tests to run (default: {' '.join(TESTS)})")
    return parser.parse_args()


def build_netlist(netlist, cells, build_dir):
    """Compile the netlist with the cell models; returns a runner, or None after a printed error."""
    if not netlist.is_file():
        print(f"gatesim: netlist {netlist} not found")
        return None
    sources = [netlist.resolve(), cells / "sg13g2_stdcell.v", cells / "sg13g2_udp.v"]
    for source in sources[1:]:
        if not source.is_file():
            print(f"gatesim: cell model {source} not found")
            return None
    build_dir.mkdir(parents=True, exist_ok=True)
    log = build_dir / "compile.log"
    print(f"gatesim: compiling {netlist} in Icarus, log in {log}", flush=True)
    simulator = get_runner("icarus")
    try:
        simulator.build(sources=[str(source) for source in sources], hdl_toplevel=TOP, build_dir=str(build_dir),
                        build_args=["-gno-specify"], timescale=("1ns", "1ps"), always=True, log_file=str(log))
    except (SystemExit, Exception) as error:
        print(f"gatesim: compile failed ({error}), last lines of {log}:")
        print("\n".join(log.read_text().splitlines()[-20:]) if log.exists() else "(no log)")
        return None
    return simulator


def run_netlist(simulator, test, build_dir):
    test_dir = build_dir / test
    results = simulator.test(test_module=MODULE, hdl_toplevel=TOP, testcase=test, build_dir=str(build_dir),
                             test_dir=str(test_dir), results_xml=str(test_dir / "results.xml"))
    return get_results(results)


def run_rtl(bench, test, build_dir):
    print(f"gatesim: {test} on the RTL, log in {build_dir / test / 'sim.log'}", flush=True)
    return runner.run(bench, TOP, MODULE, test, build_dir, test_dir=build_dir / test)


def main():
    args = arguments()
    unknown = sorted(set(args.tests) - set(TESTS))
    if unknown:
        print(f"gatesim: no such test {' '.join(unknown)}")
        return 2

    # Build the view under test
    if args.rtl:
        build_dir = args.build / "rtl"
        print("gatesim: building the RTL in Verilator", flush=True)
        bench = runner.build(TOP, runner.design_sources(), build_dir)
        run = functools.partial(run_rtl, bench, build_dir=build_dir)
    else:
        build_dir = args.build / "icarus"
        simulator = build_netlist(args.netlist, args.cells, build_dir)
        run = functools.partial(run_netlist, simulator, build_dir=build_dir) if simulator else None

    # Run each test in its own simulator process
    outcomes = []
    for test in args.tests:
        start = time.monotonic()
        try:
            total, failed = run(test) if run else (0, 0)
            passed = total == 1 and failed == 0
        except (SystemExit, Exception) as error:
            print(f"gatesim: {test} did not finish: {error}")
            passed = False
        outcomes.append((test, passed, time.monotonic() - start))

    # Summarize
    view = "rtl" if args.rtl else args.netlist.name
    for test, passed, seconds in outcomes:
        print(f"gatesim: {'PASS' if passed else 'FAIL'} {test:<22} {view:<12} {seconds:7.1f} s")
    failures = sum(not passed for _, passed, _ in outcomes)
    print(f"{len(outcomes) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
