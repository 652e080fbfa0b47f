"""Mutation runs on copies of the RTL."""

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
TABLE_PATH = TABLE.relative_to(ROOT).as_posix()
ACTIVE = Path(__file__).with_name("active_units.txt")
BUILD = Path(os.environ.get("CTY_BUILD_ROOT", ROOT / "build")) / "mutants"
SEED = "clarity-tsu-mutants"
TOTAL = 30
TIMEOUT = 900

UNITS = ["timebase", "stamp", "rxparse", "txins", "flood", "regress", "regs"]

# TSCH rows: own units, files, seed and 30 rows, half control
TSCH_SEED = "clarity-tsch-mutants"
TSCH_UNITS = {
    "tsch_slot": ["cty_tsch_slot.sv"],
    "tsch_sched": ["cty_tsch_sched.sv"],
    "tsch_txq": ["cty_tsch_txq.sv"],
    "tsch_seq": ["cty_tsch_seq.sv"],
    "tsch_tx": ["cty_tsch_tx.sv"],
    "tsch_rx": ["cty_tsch_rx.sv", "cty_tsch_rx_buf.sv"],
    "tsch_mem": ["cty_tsch_mem.sv", "cty_tsch_ram.sv"],
    "tsch_regs": ["cty_tsch_regs.sv"],
}

# Blocks drawn and linted apart: seed, units, top module
BLOCKS = [
    (SEED, UNITS, "cty_tsu"),
    (TSCH_SEED, list(TSCH_UNITS), "cty_tsch"),
]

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
    if unit in TSCH_UNITS:
        return [ROOT / "rtl" / name for name in TSCH_UNITS[unit]]
    return sorted((ROOT / "rtl").glob(f"cty_{unit}*.sv"))


def block_of(unit):
    return next(block for block in BLOCKS if unit in block[1])


def candidates(units):
    """Return (kind, file, line number, text, old, new) for every mutable line."""
    rows = []
    for unit in units:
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


def shuffled(items, seed):
    """Shuffle with GNU shuf on a fixed random source."""
    lines = "\n".join(f"{i}" for i in range(len(items)))
    seed_stream = subprocess.run(
        ["bash", "-c", f"yes {seed} | head -c 1048576"],
        capture_output=True, check=True).stdout
    seed_file = BUILD / f"{seed}.bin"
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
    fields = ["id", "unit", "kind", "file", "line", "text", "old", "new", "test"]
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
        "tsch_sched": "dv/unit/tsch_sched/test_tsch_sched_unit.py",
        "tsch_txq": "dv/unit/tsch_txq/test_tsch_txq.py",
        "tsch_rx": "dv/unit/tsch_rx/test_tsch_rx.py",
    }
    if unit.startswith("tsch_"):
        return tests.get(unit, "dv/test_tsch.py")
    return tests.get(unit, "dv/test_radio.py")


def draw():
    """Add rows until each block holds TOTAL, half control, taking units in turn."""
    rows = read_table()
    for seed, units, _ in BLOCKS:
        draw_block(rows, seed, units)
    write_table(rows)
    print(f"table holds {len(rows)} rows")


def draw_block(rows, seed, units):
    taken = {(r["file"], r["line"]) for r in rows}
    own = [r for r in rows if r["unit"] in units]
    need = {"control": TOTAL // 2 - sum(r["kind"] == "control" for r in own),
            "data": TOTAL - TOTAL // 2 - sum(r["kind"] == "data" for r in own)}
    pools = {}
    for candidate in shuffled([c for c in candidates(units) if (c[2], str(c[3])) not in taken],
                              seed):
        pools.setdefault((candidate[0], candidate[1]), []).append(candidate)
    next_id = highest_id(rows) + 1
    while any(need.values()):
        added = False
        # Give the units with the fewest rows their turn first
        for unit in sorted(units, key=lambda u: sum(r["unit"] == u for r in rows)):
            for kind in ("control", "data"):
                pool = pools.get((unit, kind))
                if need[kind] <= 0 or not pool:
                    continue
                _, _, path, number, _, old, new = pool.pop(0)
                text = (ROOT / path).read_text().splitlines()[number - 1].strip()
                rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind,
                             "file": path, "line": number, "text": text, "old": old,
                             "new": new, "test": default_test(unit)})
                need[kind] -= 1
                next_id += 1
                added = True
        if not added:
            break


def apply(row, copy):
    """Copy rtl/ and apply one row; return why it can't be applied, or None."""
    if not row.get("text"):
        return "no line text, run relocate"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    target = copy / row["file"]
    if not target.exists():
        return "file gone, run relocate"
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["text"]:
        return "line moved, run relocate"
    if row["old"] not in lines[index].split("//")[0]:
        return "operator not on its line"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return None


def prove(row, copy):
    """Run the row's proof between rtl/ and the mutated copy: eqy, or an sby miter from reset."""
    tool, _, name = row["test"].partition(":")
    template = ROOT / name
    config = copy / f"{row['id']}.{tool}"
    config.write_text(template.read_text().format(gold=ROOT, gate=copy))
    print(f"{row['id']}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}', {tool} proof",
          flush=True)
    try:
        proof = subprocess.run([tool, "-f", config.name], cwd=copy, capture_output=True,
                               text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row["id"], "proof timeout"
    done = "Successfully proved designs equivalent" if tool == "eqy" else "DONE (PASS, rc=0)"
    proved = proof.returncode == 0 and done in proof.stdout
    return row["id"], "proved equivalent" if proved else "proof failed"


def run_one(row):
    copy = BUILD / row["id"]
    problem = apply(row, copy)
    if problem:
        return row["id"], problem
    if row["test"].startswith(("eqy:", "sby:")):
        return prove(row, copy)
    top = block_of(row["unit"])[2]
    files = [str(copy / f) for f in (copy / f"rtl/{top}.f").read_text().split()]
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
                           "-Wno-style", "--top-module", top, *files],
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


def git(*args):
    return subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout


def table_history():
    """Return the committed versions of the table, oldest first, as (commit, rows)."""
    commits = git("log", "--reverse", "--format=%H", "--", TABLE_PATH).split()
    versions = []
    for commit in commits:
        text = git("show", f"{commit}:{TABLE_PATH}")
        rows = csv.DictReader(line for line in text.splitlines() if not line.startswith("#"))
        versions.append((commit, list(rows)))
    return versions


def highest_id(rows):
    """Highest id in the table or anywhere in its history, so ids are never reused."""
    ids = [r["id"] for r in rows] + [r["id"] for _, old in table_history() for r in old]
    return max((int(i[1:]) for i in ids), default=0)


def drawn_text(row, history):
    """Text of a row's line in the commit that added the row."""
    for commit, rows in history:
        first = next((r for r in rows if r["id"] == row["id"]), None)
        if first is None:
            continue
        lines = git("show", f"{commit}:{first['file']}").splitlines()
        text = lines[int(first["line"]) - 1].strip()
        if first["old"] not in text.split("//")[0]:
            raise SystemExit(f"{row['id']}: '{first['old']}' is not on {first['file']}:"
                             f"{first['line']} in {commit[:10]}")
        return text
    raise SystemExit(f"{row['id']}: not in any committed table and has no text")


def relocate():
    """Find each row's line by its text and update or remove the row."""
    rows = read_table()
    history = None
    kept = []
    for row in rows:
        if not row.get("text"):
            history = history if history is not None else table_history()
            row["text"] = drawn_text(row, history)
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        matches = [n for n, text in enumerate(lines, 1) if text.strip() == row["text"]]
        old = int(row["line"])
        if not matches:
            print(f"MUTANT {row['id']} removed: line gone ({row['file']}:{old} '{row['text']}')")
            continue
        new = min(matches, key=lambda n: (abs(n - old), n))
        note = f", nearest of {len(matches)} matches" if len(matches) > 1 else ""
        if new != old or note:
            print(f"MUTANT {row['id']} {row['file']}:{old} -> {new}{note}")
        row["line"] = new
        kept.append(row)
    write_table(kept)
    print(f"relocate: {len(kept)} rows kept, {len(rows) - len(kept)} removed")
    return 0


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
    # Cap the rows in flight on a shared machine
    workers = min(workers, int(os.environ.get("MUTANT_WORKERS", workers)))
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
    elif command == "relocate":
        sys.exit(relocate())
    elif command == "run":
        sys.exit(run())
    else:
        print("usage: mutants.py draw | relocate | run [id ...]")
        sys.exit(2)
