"""TSCH time port tests of cty_tsu.

The one-node harness is built once into build/time_port/sim, and each
cocotb test in dv/tests/test_time_port_cases.py runs in its own simulator
process as one pytest test.
"""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
sys.path[:0] = [str(DV / "tb"), str(DV / "tests")]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "time_port"
MODULE = "test_time_port_cases"


@pytest.fixture(scope="session")
def harness():
    return runner.build_harness(BUILD, nodes=1)


@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_time_port(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD)
