"""Radio-side tests of cty_tsu on the multi-node harness.

The harness is built once into build/radio/sim, and each cocotb test in
dv/tests/test_radio_cases.py runs in its own simulator process as one
pytest test. Coverage of every run is merged into build/radio/coverage.yml.
"""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
sys.path[:0] = [str(DV / "tb"), str(DV / "tests")]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "radio"
MODULE = "test_radio_cases"


@pytest.fixture(scope="session")
def harness():
    return runner.build_harness(BUILD, nodes=2)


@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_radio(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD)


@pytest.mark.parametrize("seed", [2, 3, 4, 5])
def test_radio_random_init(harness, seed):
    """Reset and the first cycle after it, from other random initial states."""
    runner.run_case(harness, MODULE, "test_reset_first_cycle", BUILD, seed=seed,
                    run_name=f"test_reset_first_cycle_seed{seed}")
