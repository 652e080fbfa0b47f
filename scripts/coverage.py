"""RTL line, branch and cover point coverage."""

import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[1]
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
UNITS = ("timebase", "stamp", "rxparse", "txins", "flood", "regress", "regs")
TARGET = 90.0
POINT = re.compile(r"C '(.+)' (\d+)")
SUMMARY = re.compile(r"  (line|branch) +: +[\d.]+% \( *(\d+)/ *(\d+)\)")
KINDS = "block|case|if|else|elsif|cond_then|cond_else"
ENTRY = re.compile(rf"([^|]+?) *\| *(.+?) *\| *({KINDS}) *\| *(.+)")
failures = []


def stop(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "no points"


def unit_of(path):
    name = path.stem.removeprefix("cty_")
    return next((unit for unit in UNITS if name == unit or name.startswith(unit + "_")), "shared")


def read_points(merged, rtl):
    """Sum the RTL's line and branch points over instances; drop checkers and testbench."""
    points = defaultdict(int)
    for text in merged.read_text().splitlines():
        if text.startswith("#"):
            continue
        match = POINT.fullmatch(text)
        if not match:
            stop(f"unparsed line in {merged}: {text!r}")
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
        path = Path(fields["f"]).resolve()
        if fields["t"] not in ("line", "branch") or path not in rtl:
            continue
        fields["h"] = path.stem
        fields["page"] = f"v_{fields['t']}/{path.stem}"
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
        place = (path, int(fields["l"]), int(fields["n"]), fields["o"], fields["t"])
        points[key, *place] += int(match[2])
    return points


def exclude(points):
    """Drop the points named in the exclusion list; a stale entry fails."""
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        entry = ENTRY.fullmatch(text.strip())
        if not entry:
            stop(f"{EXCLUSIONS.name}:{number}: want file | line text | point | reason")
        name, line_text, kind, reason = entry.groups()
        source = (ROOT / name).read_text().splitlines()
        lines = [index for index, line in enumerate(source, 1) if line.strip() == line_text]
        matched = [key for key in points if key[1] == (ROOT / name).resolve()
                   and key[2] in lines and key[4] == kind]
        if len(lines) != 1 or not matched:
            failures.append(f"exclusion {name} '{line_text}' {kind} matches {len(lines)} lines "
                            f"and {len(matched)} points")
            continue
        hit = sum(points.pop(key) for key in matched)
        print(f"excluded {name}:{lines[0]} {kind}: {reason}")
        if hit:
            failures.append(f"excluded {name}:{lines[0]} {kind} was hit {hit} times")


def summarize(name, points, folder):
    """Write one group's points and read verilator_coverage's own summary of them."""
    data = folder / f"{name}.dat"
    data.write_text("# SystemC::Coverage-3\n" + "".join(
        f"C '{key[0]}' {count}\n" for key, count in points.items()))
    report = subprocess.run(["verilator_coverage", "--report", "summary", str(data)],
                            capture_output=True, text=True, check=True).stdout
    counts = {match[1]: (int(match[2]), int(match[3])) for match in SUMMARY.finditer(report)}
    if set(counts) != {"line", "branch"}:
        stop(f"no line and branch summary for {name}:\n{report}")
    return counts


def cover_points(build):
    """Merge every bench's cover point bins and list the test plan's points that miss one."""
    files = sorted(build.glob("*/sim/coverage.yml"))
    if not files:
        stop(f"no coverage.yml under {build}")
    hits, least = defaultdict(lambda: defaultdict(int)), {}
    for path in files:
        for name, item in (yaml.safe_load(path.read_text()) or {}).items():
            if "bins:_hits" in item:
                least[name] = item["at_least"]
                for label, count in item["bins:_hits"].items():
                    hits[name][label] += count
    plan = re.search(r"\nCover points\n-+\n(.*?)(\n\S[^\n]*\n-+\n|$)",
                     (ROOT / "doc" / "test_plan.rst").read_text(), re.S)
    names = re.findall(r"^   \* - (\w+\.\w+)$", plan[1] if plan else "", re.M)
    if not names:
        stop("no cover points in the test plan")
    for name in names:
        missed = [str(label) for label, count in hits[name].items() if count < least.get(name, 1)]
        print(f"cover {name:28} {len(hits[name]) - len(missed)}/{len(hits[name])} bins"
              + (f", missed: {', '.join(missed)}" if missed else ""))
        if name not in least or missed:
            failures.append(f"cover point {name} " + ("never sampled" if name not in least
                                                        else "misses " + ", ".join(missed)))


def main(build):
    # Merge every run
    runs = sorted(build.glob("*/sim/run_*"))
    missing = [str(run) for run in runs if not (run / "coverage.dat").exists()]
    if not runs or missing:
        stop(f"no runs under {build}" if not runs else f"no coverage.dat in {missing}")
    print(f"coverage: merging {len(runs)} runs")
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged),
                    *[str(run / "coverage.dat") for run in runs]], check=True)

    # Keep the shipped RTL and apply the exclusion list, the only place for exclusions
    rtl = {(ROOT / line).resolve() for line in (ROOT / "rtl" / "cty_tsu.f").read_text().split()}
    pragmas = [str(path) for path in (ROOT / "rtl").rglob("*.*")
               if re.search(r"coverage_(block_)?off", path.read_text())]
    if pragmas:
        failures.append(f"coverage pragma in {pragmas}; list exclusions in {EXCLUSIONS.name}")
    points = read_points(merged, rtl)
    exclude(points)

    # Count each unit and the block
    folder = build / "report"
    folder.mkdir(exist_ok=True)
    groups = defaultdict(dict)
    for key, count in points.items():
        groups[unit_of(key[1])][key] = count
    print(f"{'unit':10} {'lines':22} branches")
    for name in [*UNITS, "shared", "block"]:
        counts = summarize(name, points if name == "block" else groups[name], folder)
        print(f"{name:10} {percent(*counts['line']):22} {percent(*counts['branch'])}")
    for kind in ("line", "branch"):
        hit, total = counts[kind]
        if not total or 100.0 * hit < TARGET * total:
            failures.append(f"block {kind} coverage {percent(hit, total)} is under {TARGET}%")

    # Annotate the sources and list what no run reached
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotate"), "--annotate-all",
                    "--annotate-min", "1", str(folder / "block.dat")], check=True,
                   capture_output=True)
    print(f"coverage: annotated sources in {build / 'annotate'}")
    for key, count in sorted(points.items(), key=lambda item: item[0][1:]):
        if not count:
            print(f"uncovered {key[1].relative_to(ROOT)}:{key[2]}:{key[3]} {key[5]} {key[4]}")
    cover_points(build)

    for failure in failures:
        print(f"coverage: FAIL {failure}")
    print("coverage: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(Path(sys.argv[1]).resolve()))
