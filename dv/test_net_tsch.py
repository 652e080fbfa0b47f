"""Network tests of cty_tsu and cty_tsch together, one pair per node.

The harness is built once into build/net_tsch/sim, and each cocotb test in
dv/tests/test_net_tsch_cases.py runs in its own simulator process as one
pytest test.
"""

import sys
from pathlib import Path

import cocotb_tools.runner
import pytest

DV = Path(__file__).resolve().parent
sys.path[:0] = [str(DV / "tb"), str(DV / "tests"), str(DV.parent)]

import runner  # noqa: E402

BUILD = DV.parent / "build" / "net_tsch"
MODULE = "test_net_tsch_cases"
NODES = 5

# Keep the C++ compile of this large harness to two jobs on shared machines
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def net_sources():
    """Both designs with their checkers, each file once, then the harness."""
    sources = []
    for source in runner.design_sources() + runner.tsch_design_sources():
        if source not in sources:
            sources.append(source)
    return sources + [runner.ROOT / "dv" / "tb" / "cty_net_tb_top.sv"]


@pytest.fixture(scope="session")
def harness():
    return runner.build("cty_net_tb_top", net_sources(), BUILD / "sim", parameters={"NODES": NODES})


# These runs take over an hour of one core, so they run in make net, not in CI
@pytest.mark.net
@pytest.mark.parametrize("testcase", runner.cocotb_tests(DV / "tests" / f"{MODULE}.py"))
def test_net_tsch(harness, testcase):
    runner.run_case(harness, MODULE, testcase, BUILD, toplevel="cty_net_tb_top")
