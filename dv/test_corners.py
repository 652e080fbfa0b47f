"""Corner-case tests of cty_tsu."""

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
NODES = 1
BUILD = ROOT / "build" / "corners"
CASES = DV / "tests" / "test_corner_cases.py"
SEED = 1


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
    sources = runner.design_sources() + [DV / "tb" / "cty_tb_top.sv"]
    return runner.build(TOPLEVEL, sources, BUILD / "sim", parameters={"NODES": NODES})


@pytest.mark.parametrize("testcase", cocotb_tests(CASES))
def test_corners(harness, testcase):
    test_dir = BUILD / f"run_{testcase}"
    total, failed = runner.run(harness, TOPLEVEL, "test_corner_cases", testcase, BUILD / "sim",
                               seed=SEED, test_dir=test_dir)
    assert total == 1, f"{testcase} did not run"
    assert failed == 0, f"{testcase} failed, see {test_dir}"
