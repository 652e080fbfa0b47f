"""Top-level tests of cty_tsch on the TSCH harness.

The harness is built once into build/tsch/sim, and each cocotb test in
dv/tests/test_tsch_cases.py runs in its own simulator process as one
pytest test.
"""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
# The simulator's Python path is this process's sys.path, and the cases
# import dv.* from the repository root
sys.path[:0] = [str(DV / "tb"), str(DV / "tests"), str(DV.parent)]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "tsch"
MODULE = "test_tsch_cases"

@pytest.fixture(scope="session")
def harness():
    return runner.build_tsch_harness(BUILD, nodes=2)


@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_tsch(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD, toplevel="cty_tsch_tb_top")


@pytest.mark.parametrize("seed", [2, 3, 4, 5])
def test_tsch_random_init(harness, seed):
    """Reset and the first cycle after it, from other random initial states."""
    runner.run_case(harness, MODULE, "test_reset_first_cycle", BUILD, toplevel="cty_tsch_tb_top",
                    seed=seed, run_name=f"test_reset_first_cycle_seed{seed}")
