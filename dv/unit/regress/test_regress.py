"""cty_regress unit tests, one pytest test per cocotb test."""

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

TOPLEVEL = "cty_regress_tb"
BUILD = ROOT / "build" / "regress_unit"
CASES = HERE / "regress_cases.py"


def regress_sources():
    """The package, the register file, every cty_regress file and its checker."""
    names = [path.name for path in runner.read_filelist("rtl/cty_tsu.f")]
    sources = [path for path in runner.read_filelist("rtl/cty_tsu.f")
               if path.name in ("cty_pkg.sv", "cty_gated_reg.sv", "cty_rf.sv") or path.name.startswith("cty_regress")]
    assert "cty_regress.sv" in names, "cty_regress.sv is not in rtl/cty_tsu.f"
    checker = runner.read_filelist("rtl/chk/cty_chk.f")
    sources += [path for path in checker if path.name in ("cty_chk_reset.sv", "cty_regress_chk.sv")]
    return sources + [HERE / "cty_regress_tb.sv"]


@pytest.fixture(scope="session")
def bench():
    sources = regress_sources()
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    return runner.build(TOPLEVEL, sources, BUILD / "sim")


@pytest.mark.parametrize("testcase", runner.cocotb_tests(CASES))
def test_regress(bench, testcase):
    path = os.pathsep.join([str(HERE), str(DV), str(DV / "tb"), str(ROOT),
                            os.environ.get("PYTHONPATH", "")])
    runner.run_case(bench, "regress_cases", testcase, BUILD, toplevel=TOPLEVEL,
                    extra_env={"PYTHONPATH": path})
