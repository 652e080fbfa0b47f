"""Corner-case tests of cty_tsu.

The one-node harness is built once into build/corners/sim, and each cocotb
test in dv/tests/test_corner_cases.py runs in its own simulator process as
one pytest test.
"""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
sys.path[:0] = [str(DV / "tb"), str(DV / "tests")]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "corners"
MODULE = "test_corner_cases"


@pytest.fixture(scope="session")
def harness():
    return runner.build_harness(BUILD, nodes=1)


@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_corners(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD)
