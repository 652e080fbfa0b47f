"""cty_tsch_rx unit tests, one pytest test per cocotb test."""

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

TOPLEVEL = "cty_tsch_rx_tb"
BUILD = ROOT / "build" / "tsch_rx"
CASES = HERE / "tsch_rx_cases.py"
UNIT_FILES = ("cty_pkg.sv", "cty_tsch_pkg.sv", "cty_gated_reg.sv", "cty_crc16.sv")


def rx_sources():
    """The packages, the shared cells, every cty_tsch_rx file and its checker."""
    design = runner.read_filelist("rtl/cty_tsch.f")
    names = [path.name for path in design]
    assert "cty_tsch_rx.sv" in names, "cty_tsch_rx.sv is not in rtl/cty_tsch.f"
    sources = [path for path in design if path.name in UNIT_FILES or path.name.startswith("cty_tsch_rx")]
    checker = runner.read_filelist("rtl/chk/cty_tsch_chk.f")
    sources += [path for path in checker if path.name in ("cty_chk_reset.sv", "cty_tsch_rx_chk.sv")]
    return sources + [HERE / "cty_tsch_rx_tb.sv"]


@pytest.fixture(scope="session")
def bench():
    sources = rx_sources()
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    return runner.build(TOPLEVEL, sources, BUILD / "sim")


@pytest.mark.parametrize("testcase", runner.cocotb_tests(CASES))
def test_tsch_rx(bench, testcase):
    path = os.pathsep.join([str(HERE), str(DV), str(DV / "tb"), str(ROOT),
                            os.environ.get("PYTHONPATH", "")])
    runner.run_case(bench, "tsch_rx_cases", testcase, BUILD, toplevel=TOPLEVEL,
                    extra_env={"PYTHONPATH": path})
