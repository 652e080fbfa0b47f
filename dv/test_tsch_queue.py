"""Top-level tests of the TSCH queue, ACK and duplicate rules.

The harness is built once into build/tsch_queue/sim, and each cocotb test
in dv/tests/test_tsch_queue_cases.py runs in its own simulator process as
one pytest test.
"""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
# The simulator's Python path is this process's sys.path, and the cases
# import dv.* from the repository root
sys.path[:0] = [str(DV / "tb"), str(DV / "tests"), str(DV.parent)]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "tsch_queue"
MODULE = "test_tsch_queue_cases"


@pytest.fixture(scope="session")
def harness():
    return runner.build_tsch_harness(BUILD, nodes=2)


@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_tsch_queue(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD, toplevel="cty_tsch_tb_top")


@pytest.mark.parametrize("seed", [2, 3])
def test_tsch_queue_random(harness, seed):
    """Random lossy traffic with other seeds."""
    runner.run_case(harness, MODULE, "test_random_lossy_traffic", BUILD, toplevel="cty_tsch_tb_top",
                    seed=seed, run_name=f"test_random_lossy_traffic_seed{seed}")
