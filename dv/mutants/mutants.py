"""Mutation runs on copies of the RTL.

draw: pick new lines with shuf on a fixed seed and append rows to
      mutants.csv. Existing rows are never redrawn.
run:  apply each active row to a copy of rtl/ under build/mutants/<id>/ and
      run its catching test there. A row is killed when that test fails.

The mutants are deliberate test bugs. They are applied to copies only and
never to the product RTL.
"""

import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.csv")
ACTIVE = Path(__file__).with_name("active_units.txt")
BUILD = ROOT / "build" / "mutants"
SEED = "clarity-tsu-mutants"
TOTAL = 30
TIMEOUT = 900

UNITS = ["timebase", "stamp", "rxparse", "txins", "flood", "regress", "regs"]

# Operators in fixed order; a line takes the first that applies
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

CONTROL = re.compile(
    r"\bif\b|\bcase\b|==|!=|&&|\|\||\b\w*(state|valid|ready|enable|armed|locked|"
    r"pending|active|done|abort|start|fire|pop|flush|restart|role|last|take)\w*\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|"
                  r"parameter|typedef|assert|assume|cover|bind|`)")


def unit_files(unit):
    return sorted((ROOT / "rtl").glob(f"cty_{unit}*.sv"))


def candidates():
    """Return (kind, file, line number, text, old, new) for every mutable line."""
    rows = []
    for unit in UNITS:
        for path in unit_files(unit):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or "rst_n" in text or "<=" not in text and "=" not in text \
                        and "if" not in text:
                    continue
                code = text.split("//")[0]
                for old, new in OPERATORS:
                    if old in code:
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((unit, kind, path.relative_to(ROOT).as_posix(),
                                     number, code.strip(), old, new))
                        break
    return rows


def shuffled(items):
    """Shuffle with GNU shuf on a fixed random source."""
    lines = "\n".join(f"{i}" for i in range(len(items)))
    seed_stream = subprocess.run(
        ["bash", "-c", f"yes {SEED} | head -c 1048576"],
        capture_output=True, check=True).stdout
    seed_file = BUILD / "seed.bin"
    BUILD.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(seed_stream)
    out = subprocess.run(["shuf", f"--random-source={seed_file}"],
                         input=lines, text=True, capture_output=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(rows):
    fields = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs. Each row is applied to a copy of rtl/ "
                     "and run against its test; the product RTL is never changed.\n")
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        writer.writerows(rows)


def default_test(unit):
    tests = {
        "regress": "dv/unit/regress/test_regress.py",
        "flood": "dv/test_network.py",
    }
    return tests.get(unit, "dv/test_radio.py")


def draw():
    """Add rows until the table holds TOTAL, half control, taking units in turn."""
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    need = {"control": TOTAL // 2 - sum(r["kind"] == "control" for r in rows),
            "data": TOTAL - TOTAL // 2 - sum(r["kind"] == "data" for r in rows)}
    pools = {}
    for candidate in shuffled([c for c in candidates() if (c[2], str(c[3])) not in taken]):
        pools.setdefault((candidate[0], candidate[1]), []).append(candidate)
    next_id = len(rows) + 1
    while any(need.values()):
        added = False
        for unit in UNITS:
            for kind in ("control", "data"):
                pool = pools.get((unit, kind))
                if need[kind] <= 0 or not pool:
                    continue
                _, _, path, number, _, old, new = pool.pop(0)
                rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind,
                             "file": path, "line": number, "old": old, "new": new,
                             "test": default_test(unit)})
                need[kind] -= 1
                next_id += 1
                added = True
        if not added:
            break
    write_table(rows)
    print(f"table holds {len(rows)} rows")


def apply(row, copy):
    """Copy rtl/ and apply one row; False when its line no longer holds the text."""
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index].split("//")[0]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return True


def prove(row, copy):
    """Run the row's eqy proof of equivalence between rtl/ and the mutated copy."""
    template = ROOT / row["test"].split(":", 1)[1]
    config = copy / f"{row['id']}.eqy"
    config.write_text(template.read_text().format(gold=ROOT, gate=copy))
    try:
        proof = subprocess.run(["eqy", "-f", config.name], cwd=copy, capture_output=True,
                               text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row["id"], "proof timeout"
    proved = proof.returncode == 0 and "Successfully proved designs equivalent" in proof.stdout
    return row["id"], "proved equivalent" if proved else "proof failed"


def run_one(row):
    copy = BUILD / row["id"]
    if not apply(row, copy):
        return row["id"], "line gone"
    if row["test"].startswith("eqy:"):
        return prove(row, copy)
    files = [str(copy / f) for f in (copy / "rtl/cty_tsu.f").read_text().split()]
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
                           "-Wno-style", "--top-module", "cty_tsu", *files],
                          capture_output=True, cwd=copy)
    if lint.returncode != 0:
        return row["id"], "does not build"
    env = dict(os.environ, CTY_RTL_ROOT=str(copy), CTY_BUILD_ROOT=str(copy / "build"))
    print(f"{row['id']}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}'",
          flush=True)
    jobs = os.environ.get("MUTANT_TEST_JOBS", "1")
    try:
        test = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-n", jobs,
                               "-p", "no:cacheprovider", "-rf", *row["test"].split()],
                              cwd=ROOT, env=env, capture_output=True, text=True,
                              timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout"
    if test.returncode == 0:
        return row["id"], "survived"
    failed = [line.split()[1] for line in test.stdout.splitlines()
              if line.startswith("FAILED ")]
    return row["id"], "killed by " + (failed[0] if failed else "an error")


def _reasons(path):
    """Read 'NAME reason' lines."""
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                reasons[name] = reason.strip()
    return reasons


def run():
    active = set(ACTIVE.read_text().split()) if ACTIVE.exists() else set()
    only = set(sys.argv[2:])
    waived = _reasons(Path(__file__).with_name("waived.txt"))
    known = _reasons(ROOT / "dv" / "known_issues.txt")
    rows = [r for r in read_table() if r["unit"] in active and (not only or r["id"] in only)]
    for row in rows:
        if row["id"] in waived:
            print(f"MUTANT {row['id']} not run (waived: {waived[row['id']]})")
        elif f"mutant:{row['id']}" in known:
            print(f"MUTANT {row['id']} not run (known issue: {known['mutant:' + row['id']]})")
    rows = [r for r in rows if r["id"] not in waived and f"mutant:{r['id']}" not in known]
    if not rows:
        print("no active mutant rows")
        return 1
    jobs = int(os.environ.get("MUTANT_TEST_JOBS", "1"))
    workers = max(1, (os.cpu_count() or 2) // max(1, jobs))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(run_one, rows))
    bad = 0
    for name, outcome in results:
        note = ""
        killed = outcome.startswith("killed") or outcome == "proved equivalent"
        if not killed and name in waived:
            note = f" (waived: {waived[name]})"
        elif not killed and f"mutant:{name}" in known:
            note = f" (known issue: {known[f'mutant:{name}']})"
        elif not killed:
            bad += 1
        print(f"MUTANT {name} {outcome}{note}")
    print(f"mutants: {sum(o.startswith('killed') for _, o in results)} killed, "
          f"{sum(o == 'proved equivalent' for _, o in results)} proved equivalent, "
          f"of {len(results)}")
    return 1 if bad else 0


if __name__ == "__main__":
    command = sys.argv[1] if len(sys.argv) > 1 else "run"
    if command == "draw":
        draw()
    else:
        sys.exit(run())
