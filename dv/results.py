#!/usr/bin/env python3
"""Bench results summary"""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

# Assertion reports of the simulator (time on the next line, in ps) and of Verilator
SIM_ASSERT = re.compile(r"^ERROR: (\S+:\d+): (.*)")
SIM_TIME = re.compile(r"^\s+Time: (\d+)")
VERILATOR_ASSERT = re.compile(r"^\[(\d+)\] %Error: (\S+:\d+): (.*)")
TEST_START = re.compile(r"running (?:\w+\.)?(\w+) \(\d+/\d+\)")


def read_assertions(log):
    """Return (time in ns or None, test running in the log, text) of every failed assertion."""
    found = []
    running = None
    lines = log.read_text(errors="replace").splitlines() if log.exists() else []
    for number, line in enumerate(lines):
        start = TEST_START.search(line)
        if start:
            running = start.group(1)
        match = SIM_ASSERT.match(line)
        if match:
            after = lines[number + 1] if number + 1 < len(lines) else ""
            time = SIM_TIME.match(after)
            found.append((int(time.group(1)) / 1000 if time else None, running,
                          f"{match.group(1)}: {match.group(2)}"))
        match = VERILATOR_ASSERT.match(line)
        if match:
            found.append((None, running, f"{match.group(2)}: {match.group(3)}"))
    return found


def read_bench(name, folder):
    """Return (results by test, problems) for one bench folder.

    A test fails when cocotb says so or when an assertion fires while it runs. An exit
    status of 1 is explained only by assertions that each fall inside one test, so that a
    known failure never hides a second fault of the same bench.
    """
    folder = Path(folder)
    results = {}
    spans = []
    problems = []

    # Read the cocotb results
    xml = folder / "results.xml"
    if not xml.exists():
        problems.append("no results.xml")
    else:
        try:
            root = ET.parse(xml).getroot()
        except ET.ParseError as error:
            root = None
            problems.append(f"results.xml unreadable: {error}")
        for case in root.iter("testcase") if root is not None else []:
            test = case.get("name", "?")
            outcome = None
            for child in case:
                if child.tag in ("failure", "error"):
                    outcome = (child.get("message") or child.tag).strip()
                elif child.tag == "skipped":
                    outcome = "skipped: " + (child.get("message") or "").strip()
            results[test] = outcome
            times = {p.get("name"): p.get("value") for p in case.iter("property")}
            if "sim_time_start" in times and "sim_time_stop" in times:
                spans.append((float(times["sim_time_start"]), float(times["sim_time_stop"]), test))
        if not results:
            problems.append("no tests ran")

    # Charge every failed assertion to the test that was running
    assertions = read_assertions(folder / "sim.log")
    for time, running, text in assertions:
        test = running
        if time is not None:
            test = next((t for start, stop, t in spans if start <= time <= stop), None)
        if test in results:
            if results[test] is None:
                results[test] = f"assertion {text}"
        else:
            problems.append(f"assertion outside any test: {text}")

    # Check the simulator exit status, which catches assertions, crashes and time-outs
    rc_file = folder / "sim.rc"
    if not rc_file.exists():
        problems.append("no exit status, the bench did not run")
    else:
        rc = rc_file.read_text().strip()
        if rc not in ("0", "1") or (rc == "1" and not assertions):
            problems.append(f"simulator exit status {rc}")
    return results, problems


def main():
    parser = argparse.ArgumentParser(description="Sum the cocotb results of each bench.")
    parser.add_argument("benches", nargs="*", metavar="NAME=FOLDER")
    parser.add_argument("--known", action="append", default=[], metavar="BENCH.TEST",
                        help="a failing test listed as a known issue")
    parser.add_argument("--expect", action="append", default=[], metavar="BENCH.TEST",
                        help="a test that a bench run on a list of tests must report")
    args = parser.parse_args()

    known = set(args.known)
    expected = set(args.expect)
    total_passed = 0
    total_failed = 0
    known_seen = []

    if not args.benches:
        print("no benches given")
    for entry in args.benches:
        name, _, folder = entry.partition("=")
        folder = folder or name
        results, problems = read_bench(name, folder)
        passed = [t for t, outcome in results.items() if outcome is None]
        counted = [(t, o) for t, o in results.items() if o is not None and f"{name}.{t}" not in known]
        known_seen += [f"{name}.{t}" for t, o in results.items() if o is not None and f"{name}.{t}" in known]
        stale = [t for t in passed if f"{name}.{t}" in known]
        missing = sorted(k for k in known if k.rpartition(".")[0] == name and k.rpartition(".")[2] not in results)
        absent = sorted(e for e in expected if e.rpartition(".")[0] == name and e.rpartition(".")[2] not in results)
        bench_failed = len(counted) + len(problems) + len(stale) + len(missing) + len(absent)
        print(f"{name}: {len(passed) - len(stale)} passed, {bench_failed} failed")
        for test, message in counted:
            print(f"  FAIL {test}: {message.splitlines()[0] if message else ''}")
        for problem in problems:
            print(f"  FAIL {problem} (see {folder}/sim.log)")
        for test in stale:
            print(f"  FAIL listed as a known issue but passed: {name}.{test}; remove it from _KNOWN_FAIL")
        for test in missing:
            print(f"  FAIL listed as a known issue but did not run: {test}")
        for test in absent:
            print(f"  FAIL named in the bench's test list but did not run: {test}")
        total_passed += len(passed) - len(stale)
        total_failed += bench_failed

    for test in known_seen:
        print(f"known issue, failing: {test}")
    if total_passed + total_failed + len(known_seen) == 0:
        total_failed = 1
        print("no tests ran")
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
