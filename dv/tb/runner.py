"""Build and run cocotb benches on Verilator.

build() compiles a bench once per build folder. It holds a file lock while
compiling and skips the compile when the sources, parameters and arguments
are unchanged, so parallel pytest workers share one build.
"""

import ast
import fcntl
import hashlib
import json
import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]


def _rtl_root():
    """Repository copy that holds rtl/; a mutant run points it at its copy."""
    return Path(os.environ.get("CTY_RTL_ROOT", ROOT))


def _build_root(build_dir):
    """Move a build folder, with its bench folder, under CTY_BUILD_ROOT when that is set."""
    root = os.environ.get("CTY_BUILD_ROOT")
    build_dir = Path(build_dir)
    return Path(root) / build_dir.parent.name / build_dir.name if root else build_dir


def read_filelist(name):
    """Return the sources of a .f file, paths relative to the repository."""
    base = _rtl_root()
    lines = (base / name).read_text().split()
    return [base / line for line in lines if not line.startswith("//")]


def design_sources(checkers=True):
    sources = read_filelist("rtl/cty_tsu.f")
    if checkers:
        sources += read_filelist("rtl/chk/cty_chk.f")
    return sources


def tsch_design_sources(checkers=True):
    """Sources of cty_tsch, with its bound checkers unless checkers is False."""
    sources = read_filelist("rtl/cty_tsch.f")
    if checkers:
        sources += read_filelist("rtl/chk/cty_tsch_chk.f")
    return sources


def _fingerprint(toplevel, sources, parameters, args):
    digest = hashlib.sha256()
    digest.update(json.dumps([toplevel, sorted(parameters.items()), args]).encode())
    for source in sources:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    return digest.hexdigest()


def build(toplevel, sources, build_dir, parameters=None, extra_args=()):
    """Compile one bench unless an identical build exists; returns the runner."""
    runner = get_runner("verilator")
    parameters = parameters or {}
    build_dir = _build_root(build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-O2",
        "--output-split",
        "20000",
        *extra_args,
    ]
    # Verilator 5.052 has no branch option: --coverage-line also creates the
    # branch points of every if and conditional operator.
    if os.environ.get("CTY_COVERAGE"):
        args += ["--coverage-line", "--coverage-user"]
    stamp = build_dir / "build.fingerprint"
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        fingerprint = _fingerprint(toplevel, sources, parameters, args)
        cached = stamp.exists() and stamp.read_text() == fingerprint
        # An identical build still goes through runner.build, with its compile
        # step stubbed out, because runner.test needs the state build sets.
        if cached:
            runner._execute = lambda *args, **kwargs: None
        runner.build(
            sources=[str(s) for s in sources],
            hdl_toplevel=toplevel,
            build_dir=str(build_dir),
            build_args=args,
            parameters=parameters,
            timescale=("1ns", "1fs"),
        )
        if cached:
            del runner._execute
        else:
            stamp.write_text(fingerprint)
    return runner


def run(runner, toplevel, test_module, testcase, build_dir, seed=1, test_dir=None,
        extra_env=None):
    """Run one cocotb test and return (passed, failed)."""
    build_dir = _build_root(build_dir)
    # Keep the run's own folder name under CTY_BUILD_ROOT, so runs of one
    # testcase with different seeds or settings do not overwrite each other.
    if not test_dir:
        test_dir = build_dir / f"run_{testcase}"
    elif os.environ.get("CTY_BUILD_ROOT"):
        test_dir = build_dir / Path(test_dir).name
    test_dir = Path(test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {"PYTHONPATH": os.pathsep.join(
        [str(ROOT / "dv"), str(ROOT / "dv" / "tb"), str(ROOT / "dv" / "tests"),
         os.environ.get("PYTHONPATH", "")])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        build_dir=str(build_dir),
        test_dir=str(test_dir),
        seed=seed,
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        timescale=("1ns", "1fs"),
        log_file=str(test_dir / "sim.log"),
    )
    return get_results(results)


def cocotb_tests(path):
    """Names of the functions decorated with cocotb.test, in file order."""
    names = []
    for node in ast.parse(Path(path).read_text()).body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if ast.unparse(target) == "cocotb.test":
                    names.append(node.name)
    return names


def build_harness(build_dir, nodes):
    """Compile the multi-node harness with every checker bound."""
    sources = design_sources() + [ROOT / "dv" / "tb" / "cty_tb_top.sv"]
    return build("cty_tb_top", sources, Path(build_dir) / "sim", parameters={"NODES": nodes})


def build_tsch_harness(build_dir, nodes):
    """Compile the TSCH harness with every checker bound."""
    sources = tsch_design_sources() + [ROOT / "dv" / "tb" / "cty_tsch_tb_top.sv"]
    return build("cty_tsch_tb_top", sources, Path(build_dir) / "sim", parameters={"NODES": nodes})


def run_case(bench, test_module, testcase, build_dir, toplevel="cty_tb_top", seed=1,
             run_name=None, extra_env=None):
    """Run one cocotb test as one pytest test, then merge its coverage."""
    build_dir = Path(build_dir)
    test_dir = build_dir / f"run_{run_name or testcase}"
    total, failed = run(bench, toplevel, test_module, testcase, build_dir / "sim", seed=seed,
                        test_dir=test_dir, extra_env=extra_env)
    merge_coverage(build_dir)
    assert total == 1, f"{testcase} did not run"
    assert failed == 0, f"{testcase} failed with seed {seed}, see {test_dir}"


def merge_coverage(build_dir):
    """Merge the coverage of every finished run; a lock keeps pytest workers apart."""
    from cocotb_coverage.coverage import merge_coverage as merge

    root = _build_root(Path(build_dir) / "sim") if os.environ.get("CTY_BUILD_ROOT") \
        else Path(build_dir)
    files = [str(path) for path in sorted(root.glob("run_*/coverage.yml"))]
    if not files:
        return
    with open(root / "coverage.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        merge(lambda *args: None, str(root / "coverage.yml"), *files)
