"""Flood protocol and network-time tests of cty_tsu.

The five-node harness is built once into build/network/sim, and each cocotb
test in dv/tests/test_network_cases.py runs in its own simulator process as
one pytest test. Coverage is merged into build/network/coverage.yml.
"""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
sys.path[:0] = [str(DV / "tb"), str(DV / "tests")]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "network"
MODULE = "test_network_cases"


@pytest.fixture(scope="session")
def harness():
    return runner.build_harness(BUILD, nodes=5)


@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_network(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD)
