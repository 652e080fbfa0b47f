"""Flood protocol and network-time tests of cty_tsu.

The five-node harness is built once into build/network/sim, and each cocotb
test in dv/tests/test_network_cases.py runs in its own simulator process as
one pytest test. The two accuracy tests run a second time with stamp noise
on the air. Coverage is merged into build/network/coverage.yml.
"""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
sys.path[:0] = [str(DV / "tb"), str(DV / "tests")]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "network"
MODULE = "test_network_cases"

# Stamp noise of the numerics target on every received SFD
NOISE = {"CTY_SFD_NOISE_NS": "20", "CTY_SFD_NOISE_SEED": "2026"}
NOISY_CASES = ["test_single_hop_accuracy", "test_four_hop_chain"]


@pytest.fixture(scope="session")
def harness():
    return runner.build_harness(BUILD, nodes=5)


@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_network(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD)


@pytest.mark.parametrize("testcase", NOISY_CASES)
def test_network_noisy(harness, testcase):
    """Accuracy targets with 20 ns RMS noise on every received SFD."""
    runner.run_case(harness, MODULE, testcase, BUILD, run_name=f"{testcase}_noisy", extra_env=NOISE)
