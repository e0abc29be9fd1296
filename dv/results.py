#!/usr/bin/env python3
"""Bench results summary"""

import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def read_bench(name, folder):
    """Return (passed, failed names, problems) for one bench folder."""
    folder = Path(folder)
    passed = 0
    failed = []
    problems = []

    # Check the simulator exit status, which catches failed assertions and time-outs
    rc_file = folder / "sim.rc"
    if not rc_file.exists():
        problems.append("no exit status, the bench did not run")
    else:
        rc = rc_file.read_text().strip()
        if rc != "0":
            problems.append(f"simulator exit status {rc}")

    results = folder / "results.xml"
    if not results.exists():
        problems.append("no results.xml")
        return passed, failed, problems
    try:
        root = ET.parse(results).getroot()
    except ET.ParseError as error:
        problems.append(f"results.xml unreadable: {error}")
        return passed, failed, problems

    # Count test cases, skips count as failures
    for case in root.iter("testcase"):
        test = case.get("name", "?")
        outcome = None
        for child in case:
            if child.tag in ("failure", "error"):
                outcome = child.get("message") or child.tag
            elif child.tag == "skipped":
                outcome = "skipped: " + (child.get("message") or "")
        if outcome is None:
            passed += 1
        else:
            failed.append((test, outcome.strip()))
    if passed + len(failed) == 0:
        problems.append("no tests ran")
    return passed, failed, problems


def main():
    parser = argparse.ArgumentParser(description="Sum the cocotb results of each bench.")
    parser.add_argument("benches", nargs="*", metavar="NAME=FOLDER")
    parser.add_argument("--known", action="append", default=[], metavar="BENCH.TEST",
                        help="a failing test listed as a known issue")
    args = parser.parse_args()

    known = set(args.known)
    total_passed = 0
    total_failed = 0
    known_seen = []

    if not args.benches:
        print("no benches given")
    for entry in args.benches:
        name, _, folder = entry.partition("=")
        passed, failed, problems = read_bench(name, folder or name)
        counted = [f for f in failed if f"{name}.{f[0]}" not in known]
        known_seen += [f"{name}.{f[0]}" for f in failed if f"{name}.{f[0]}" in known]
        bench_failed = len(counted) + len(problems)
        print(f"{name}: {passed} passed, {bench_failed} failed")
        for test, message in counted:
            print(f"  FAIL {test}: {message.splitlines()[0] if message else ''}")
        for problem in problems:
            print(f"  FAIL {problem} (see {folder}/sim.log)")
        total_passed += passed
        total_failed += bench_failed

    for test in known_seen:
        print(f"known issue, failing: {test}")
    if total_passed + total_failed == 0:
        total_failed = 1
        print("no tests ran")
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
