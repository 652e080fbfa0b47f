"""Top-level tests of the TSCH schedule, start, scan, TSU frame and reset rules.

The harness is built once into build/tsch_sched_top/sim, and each cocotb
test in dv/tests/test_tsch_sched_cases.py runs in its own simulator process
as one pytest test.
"""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
# The simulator's Python path is this process's sys.path, and the cases
# import dv.* from the repository root
sys.path[:0] = [str(DV / "tb"), str(DV / "tests"), str(DV.parent)]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "tsch_sched_top"
MODULE = "test_tsch_sched_cases"


@pytest.fixture(scope="session")
def harness():
    return runner.build_tsch_harness(BUILD, nodes=2)


@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_tsch_sched(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD, toplevel="cty_tsch_tb_top")


@pytest.mark.parametrize("seed", [21, 22, 23])
def test_tsch_sched_reset_random_init(harness, seed):
    """Reset in mid-traffic from other random initial states."""
    runner.run_case(harness, MODULE, "test_reset_mid_traffic", BUILD, toplevel="cty_tsch_tb_top",
                    seed=seed, run_name=f"test_reset_mid_traffic_seed{seed}")
