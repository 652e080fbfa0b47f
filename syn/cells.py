"""Print the cell count of every module in a Yosys stat report."""

import re
import sys


def main(path):
    module = None
    counts = {}
    for line in open(path):
        header = re.match(r"^=== (\S+) ===", line)
        if header:
            module = header.group(1)
            continue
        cells = re.match(r"^\s+(\d+)\s+[\d.]+\s+cells$", line) or \
            re.match(r"^\s+Number of cells:\s+(\d+)", line) or \
            re.match(r"^\s+(\d+)\s+cells$", line)
        if cells and module and module not in counts:
            counts[module] = int(cells.group(1))
    total = re.search(r"design hierarchy ===.*?(\d+)\s+(?:[\d.]+\s+)?cells", open(path).read(), re.S)
    if not counts:
        print(f"no cell counts found in {path}")
        return 1
    for name, count in sorted(counts.items(), key=lambda item: -item[1]):
        print(f"CELLS {name} {count}")
    if total:
        print(f"CELLS TOTAL {total.group(1)}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
