"""Radio-side tests of cty_tsu on the multi-node harness.

The harness is built once into build/radio/sim, and each cocotb test in
dv/tests/test_radio_cases.py runs in its own simulator process as one
pytest test. Coverage of every run is written next to it and merged at the
end of the session into build/radio/coverage.yml.
"""

import ast
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
ROOT = DV.parent
for path in (ROOT, DV / "tb", DV / "tests"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import runner  # noqa: E402

TOPLEVEL = "cty_tb_top"
NODES = 2
BUILD = ROOT / "build" / "radio"
CASES = DV / "tests" / "test_radio_cases.py"


def cocotb_tests(path):
    """Names of the functions decorated with cocotb.test, in file order."""
    names = []
    for node in ast.parse(path.read_text()).body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if ast.unparse(target) == "cocotb.test":
                    names.append(node.name)
    return names


@pytest.fixture(scope="session")
def harness():
    BUILD.mkdir(parents=True, exist_ok=True)
    sources = runner.design_sources() + [DV / "tb" / "cty_tb_top.sv"]
    # search rtl/ too, so that a unit missing from the file list still builds
    built = runner.build(TOPLEVEL, sources, BUILD / "sim", parameters={"NODES": NODES},
                         extra_args=["-y", str(ROOT / "rtl")])
    yield built
    merge_run_coverage()


def merge_run_coverage():
    from cocotb_coverage.coverage import merge_coverage

    files = [str(path) for path in sorted(BUILD.glob("run_*/coverage.yml"))]
    if files:
        merge_coverage(print, str(BUILD / "coverage.yml"), *files)


@pytest.mark.parametrize("testcase", cocotb_tests(CASES))
def test_radio(harness, testcase):
    test_dir = BUILD / f"run_{testcase}"
    total, failed = runner.run(harness, TOPLEVEL, "test_radio_cases", testcase, BUILD / "sim",
                               seed=1, test_dir=test_dir)
    assert total == 1, f"{testcase} did not run"
    assert failed == 0, f"{testcase} failed, see {test_dir}"


@pytest.mark.parametrize("seed", [2, 3, 4, 5])
def test_radio_random_init(harness, seed):
    """Reset and the first cycle after it, from other random initial states."""
    testcase = "test_reset_first_cycle"
    test_dir = BUILD / f"run_{testcase}_seed{seed}"
    total, failed = runner.run(harness, TOPLEVEL, "test_radio_cases", testcase, BUILD / "sim",
                               seed=seed, test_dir=test_dir)
    assert total == 1, f"{testcase} did not run with seed {seed}"
    assert failed == 0, f"{testcase} failed with seed {seed}, see {test_dir}"
