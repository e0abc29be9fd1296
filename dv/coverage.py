#!/usr/bin/env python3
"""Coverage summary per unit"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ["host", "mpu", "marb", "rob", "cmd", "edge", "gather", "agg", "pipe", "comb", "post"]
EXCLUSIONS = Path(__file__).resolve().parent / "coverage_exclusions.tsv"


def unit_of(path):
    match = re.match(r"rtl/bw_([a-z]+)", path)
    if not match:
        return None
    return match.group(1) if match.group(1) in UNITS else "leaf"


def read_exclusions():
    """Return {file: [(first, last)]}; every row must give a reason."""
    ranges = defaultdict(list)
    if not EXCLUSIONS.exists():
        return ranges
    for line in EXCLUSIONS.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("file\t"):
            continue
        fields = line.split("\t")
        if len(fields) < 4 or not fields[3].strip():
            sys.exit(f"coverage: exclusion without a reason: {line}")
        ranges[fields[0]].append((int(fields[1]), int(fields[2])))
    return ranges


def main():
    parser = argparse.ArgumentParser(description="Sum merged Verilator coverage per unit.")
    parser.add_argument("data", help="coverage data merged by verilator_coverage --write")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--strict", action="store_true", help="fail below the target")
    args = parser.parse_args()

    excluded = read_exclusions()
    points = {}

    # Read every point, summed over the instances of its module
    for text in Path(args.data).read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        point = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if "\x02" in field)
        source = re.sub(r"^.*?(?=rtl/)", "", point.get("f", ""))
        if unit_of(source) is None or point.get("t") not in ("line", "branch"):
            continue
        number = int(point["l"])
        if any(first <= number <= last for first, last in excluded.get(source, [])):
            continue
        key = (source, number, point.get("n"), point["t"], point.get("o"))
        spans = points.get(key, (point.get("S", str(number)), 0))[0]
        points[key] = (spans, points.get(key, (None, 0))[1] + int(match.group(2)))

    # A line is covered when every point attached to it was hit
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    for (source, number, index, kind, name), (spans, count) in points.items():
        unit = unit_of(source)
        for span in spans.split(","):
            first, _, last = span.partition("-")
            for covered in range(int(first), int(last or first) + 1):
                key = (source, covered)
                lines[unit][key] = min(lines[unit].get(key, count), count)
        if kind == "branch":
            branches[unit][(source, number, index, name)] = count

    # Report each unit against the target
    missed = []
    empty = []
    print(f"{'unit':8} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    for unit in UNITS + ["leaf"]:
        line_hit = sum(1 for count in lines[unit].values() if count)
        branch_hit = sum(1 for count in branches[unit].values() if count)
        line_all, branch_all = len(lines[unit]), len(branches[unit])
        if line_all == 0:
            print(f"{unit:8} no coverage data")
            if unit != "leaf":
                empty.append(unit)
            continue
        line_pct = 100.0 * line_hit / line_all
        branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
        flag = ""
        if unit != "leaf" and min(line_pct, branch_pct) < args.target:
            missed.append(unit)
            flag = f"  below {args.target:g}%"
        print(f"{unit:8} {line_hit:>7}/{line_all:<7} {line_pct:>6.1f}% "
              f"{branch_hit:>7}/{branch_all:<7} {branch_pct:>7.1f}%{flag}")
    if empty:
        print(f"coverage: no data for {' '.join(empty)}")
    if missed:
        print(f"coverage: below the {args.target:g}% target: {' '.join(missed)}")
    elif not empty:
        print(f"coverage: every unit meets {args.target:g}% of lines and branches")
    return 1 if empty or (args.strict and missed) else 0


if __name__ == "__main__":
    sys.exit(main())
