"""Build and run cocotb benches on Verilator."""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]


def read_filelist(name):
    """Return the sources of a .f file, paths relative to the repository."""
    lines = (ROOT / name).read_text().split()
    return [ROOT / line for line in lines if not line.startswith("//")]


def design_sources(checkers=True):
    sources = read_filelist("rtl/cty_tsu.f")
    if checkers:
        sources += read_filelist("rtl/chk/cty_chk.f")
    return sources


def build(toplevel, sources, build_dir, parameters=None, extra_args=()):
    """Compile one bench; returns the runner. Rebuilds only what changed."""
    runner = get_runner("verilator")
    args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-O2",
        "--output-split",
        "20000",
        *extra_args,
    ]
    if os.environ.get("CTY_COVERAGE"):
        args += ["--coverage-line", "--coverage-user"]
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        build_dir=str(build_dir),
        build_args=args,
        parameters=parameters or {},
        timescale=("1ns", "1fs"),
    )
    return runner


def run(runner, toplevel, test_module, testcase, build_dir, seed=1, test_dir=None):
    """Run one cocotb test and return (passed, failed)."""
    build_dir = Path(build_dir)
    test_dir = Path(test_dir or build_dir / f"run_{testcase}")
    test_dir.mkdir(parents=True, exist_ok=True)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        build_dir=str(build_dir),
        test_dir=str(test_dir),
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        timescale=("1ns", "1fs"),
    )
    return get_results(results)
