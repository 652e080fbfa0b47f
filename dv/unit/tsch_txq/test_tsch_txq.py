"""cty_tsch_txq unit tests, one pytest test per cocotb test."""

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

TOPLEVEL = "cty_tsch_txq_tb"
BUILD = ROOT / "build" / "tsch_txq"
CASES = HERE / "tsch_txq_cases.py"
UNITS = ("cty_tsch_pkg.sv", "cty_gated_reg.sv", "cty_tsch_txq.sv")
CHECKERS = ("cty_chk_reset.sv", "cty_tsch_txq_chk.sv")


def txq_sources():
    """The package, the register group, the queue, its checker and the harness."""
    design = runner.read_filelist("rtl/cty_tsch.f")
    sources = [path for path in design if path.name in UNITS]
    assert len(sources) == len(UNITS), f"rtl/cty_tsch.f lacks one of {UNITS}"
    checkers = runner.read_filelist("rtl/chk/cty_tsch_chk.f")
    sources += [path for path in checkers if path.name in CHECKERS]
    assert len(sources) == len(UNITS) + len(CHECKERS), \
        f"rtl/chk/cty_tsch_chk.f lacks one of {CHECKERS}"
    return sources + [HERE / "cty_tsch_txq_tb.sv"]


@pytest.fixture(scope="session")
def bench():
    sources = txq_sources()
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    return runner.build(TOPLEVEL, sources, BUILD / "sim")


@pytest.mark.parametrize("testcase", runner.cocotb_tests(CASES))
def test_tsch_txq(bench, testcase):
    path = os.pathsep.join([str(HERE), str(DV), str(DV / "tb"), str(ROOT),
                            os.environ.get("PYTHONPATH", "")])
    runner.run_case(bench, "tsch_txq_cases", testcase, BUILD, toplevel=TOPLEVEL,
                    extra_env={"PYTHONPATH": path})
