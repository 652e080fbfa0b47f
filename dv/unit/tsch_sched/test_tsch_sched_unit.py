"""cty_tsch_sched unit tests, one pytest test per cocotb test."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
ROOT = DV.parent
if str(DV / "tb") not in sys.path:
    sys.path.insert(0, str(DV / "tb"))

import runner  # noqa: E402

TOPLEVEL = "cty_tsch_sched_tb"
BUILD = ROOT / "build" / "tsch_sched"
CASES = HERE / "tsch_sched_cases.py"
UNITS = ("cty_tsch_pkg.sv", "cty_gated_reg.sv", "cty_tsch_slot.sv", "cty_tsch_sched.sv")
CHECKERS = ("cty_chk_reset.sv", "cty_tsch_slot_chk.sv", "cty_tsch_sched_chk.sv")


def sched_sources():
    """The package, the register group, the slot clock, the scheduler and their checkers."""
    design = runner.read_filelist("rtl/cty_tsch.f")
    sources = [path for path in design if path.name in UNITS]
    assert len(sources) == len(UNITS), f"rtl/cty_tsch.f lacks one of {UNITS}"
    checkers = runner.read_filelist("rtl/chk/cty_chk.f") + runner.read_filelist(
        "rtl/chk/cty_tsch_chk.f")
    sources += [path for path in checkers if path.name in CHECKERS]
    return sources + [HERE / "cty_tsch_sched_tb.sv"]


@pytest.fixture(scope="session")
def bench():
    sources = sched_sources()
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    return runner.build(TOPLEVEL, sources, BUILD / "sim")


@pytest.mark.parametrize("testcase", runner.cocotb_tests(CASES))
def test_tsch_sched_unit(bench, testcase):
    path = os.pathsep.join([str(HERE), str(DV), str(DV / "tb"), str(ROOT),
                            os.environ.get("PYTHONPATH", "")])
    runner.run_case(bench, "tsch_sched_cases", testcase, BUILD, toplevel=TOPLEVEL,
                    extra_env={"PYTHONPATH": path})
