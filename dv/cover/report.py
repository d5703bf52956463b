#!/usr/bin/env python3
"""Coverage report over the merged Verilator coverage data."""

import argparse
import collections
import re
import sys
from pathlib import Path

LIMIT = 90.0

# Checkers may declare cover points of unit internals beside their assertions
CHECKER_DIR = Path(__file__).resolve().parents[2] / "rtl" / "chk"

# Verilator records else-if chains and case items as line points only, so
# those arms count as branches along with its branch points
BRANCH_ARMS = ("elsif", "case")

# Units of the block by source path, for the per-unit figures
UNITS = [
    (r"rtl/arb/|rtl/hgm_fair_arb\.sv", "fair_arb"),
    (r"rtl/csr/|rtl/hgm_csr_stream\.sv", "csr_stream"),
    (r"rtl/out/|rtl/hgm_out_writer\.sv", "out_writer"),
    (r"rtl/dp/hgm_(fma32|lzc)\.sv", "fma32"),
    (r"rtl/dp/hgm_dequant", "dequant"),
    (r"rtl/dp/|rtl/hgm_align_conv\.sv", "align_conv"),
    (r"rtl/prim/", "prim"),
    (r"rtl/if/|rtl/hgm_pkg\.sv", "shared"),
    (r"rtl/hgm_(\w+)\.sv", None),
]


def unit_of(path):
    for pattern, name in UNITS:
        match = re.search(pattern, path)
        if match:
            return name or match.group(1)
    return "other"


def read_points(path):
    """Yield (keys, count) for every point of a Verilator coverage file."""
    for line in Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        keys = dict(field.split("\x02", 1) for field in body.split("\x01") if "\x02" in field)
        yield keys, int(count)


def expand(span):
    """Line numbers of a Verilator span such as 12-14,20."""
    numbers = set()
    for part in span.split(","):
        if "-" in part:
            low, high = part.split("-")
            numbers.update(range(int(low), int(high) + 1))
        elif part:
            numbers.add(int(part))
    return numbers


def read_lines(path):
    """Lines and branches per RTL file, each point summed over instances and runs."""
    points = collections.Counter()
    spans = {}
    for keys, count in read_points(path):
        if keys.get("t") not in ("line", "branch") or not is_rtl(keys.get("f", "")):
            continue
        key = (keys["f"], keys.get("l"), keys.get("n"), keys.get("t"), keys.get("o"))
        points[key] += count
        spans[key] = keys.get("S") or keys.get("l", "")
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for key, count in points.items():
        source, _, _, kind, arm = key
        for number in expand(spans[key]):
            lines[source][number] = lines[source].get(number, 0) + count
        if kind == "branch" or arm in BRANCH_ARMS:
            branches[source][key] = count
    return lines, branches


def is_rtl(path):
    path = path.replace("\\", "/")
    return "rtl/" in path and "rtl/chk/" not in path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data file")
    parser.add_argument("--points", nargs="+", required=True, help="files declaring cover points")
    args = parser.parse_args()

    # Line and branch figures per unit
    lines, branches = read_lines(args.data)
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    per_file = {}
    for source in sorted(set(lines) | set(branches)):
        if not is_rtl(source):
            continue
        name = source[source.index("rtl/"):]
        line_hit = sum(1 for hits in lines[source].values() if hits)
        branch_hit = sum(1 for hits in branches[source].values() if hits)
        figures = (line_hit, len(lines[source]), branch_hit, len(branches[source]))
        per_file[name] = figures
        for index, value in enumerate(figures):
            per_unit[unit_of(name)][index] += value

    if not per_file:
        print("coverage: no RTL line data in the merged file")
        print("FAIL: coverage_lines no data")
        print("FAIL: coverage_branches no data")
        return 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"coverage: {'unit':<12} {'lines':>16} {'branches':>16}")
    for unit, (lh, lt, bh, bt) in sorted(per_unit.items()):
        print(f"coverage: {unit:<12} {lh:>6}/{lt:<6} {percent(lh, lt):5.1f}% "
              f"{bh:>6}/{bt:<6} {percent(bh, bt):5.1f}%")
    totals = [sum(figures[index] for figures in per_unit.values()) for index in range(4)]
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"coverage: {'total':<12} {totals[0]:>6}/{totals[1]:<6} {line_percent:5.1f}% "
          f"{totals[2]:>6}/{totals[3]:<6} {branch_percent:5.1f}%")

    # Files with the most missed lines and branches
    print("coverage: lowest-hit files (missed lines, missed branches)")
    missed = sorted(per_file.items(), key=lambda item: -((item[1][1] - item[1][0])
                                                          + (item[1][3] - item[1][2])))
    for name, (lh, lt, bh, bt) in missed[:10]:
        if lt - lh + bt - bh == 0:
            break
        print(f"coverage:   {name:<40} {lt - lh:>5} {bt - bh:>5}")

    # Cover points, summed over every instance and test
    declared = []
    for path in list(args.points) + sorted(CHECKER_DIR.glob("*.sv")):
        declared += re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", Path(path).read_text(), re.M)
    hits = collections.Counter()
    for keys, count in read_points(args.data):
        if keys.get("t") == "user":
            hits[keys.get("o", "")] += count
    print("coverage: cover points (hits)")
    for name in declared:
        print(f"coverage:   {name:<28} {hits[name]}")

    # Results
    for label, value in (("lines", line_percent), ("branches", branch_percent)):
        if value >= LIMIT:
            print(f"PASS: coverage_{label} {value:.1f}%")
        else:
            print(f"FAIL: coverage_{label} {value:.1f}% below {LIMIT:.0f}%")
    never = [name for name in declared if hits[name] == 0]
    for name in never:
        print(f"FAIL: cover_{name} never hit")
    print(f"coverage: {len(declared) - len(never)} of {len(declared)} cover points hit")
    if declared and not never:
        print("PASS: cover_points")
    elif not declared:
        print("FAIL: cover_points none declared")
    return 0


if __name__ == "__main__":
    sys.exit(main())
