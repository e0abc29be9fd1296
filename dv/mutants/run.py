#!/usr/bin/env python3
"""Mutant runner"""

# Every mutant runs the test its row names, in a tree of its own under build/mutants/ID,
# with a copy of rtl/ and links to the rest of the repository. A clean copy of each bench
# first runs every test that the chosen rows name, from the same snapshot of rtl/. A
# mutant is killed when its test, which passed on the clean copy, fails by its own check,
# the cycle watchdog or a bound assertion. A build error, a crash without results or a
# wall-clock time-out is not a kill.

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from results import read_bench  # noqa: E402

TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
WORK = ROOT / "build/mutants"
LINKED = ["Makefile", "dv", "tools", "lint", "syn"]
MAX_WAIVED = 2


def read_tsv(path):
    lines = [l for l in path.read_text().splitlines() if l and not l.startswith("#")]
    columns = lines[0].split("\t")
    return columns, [dict(zip(columns, l.split("\t"))) for l in lines[1:]]


def make_tree(folder, snapshot):
    """Lay out a run folder with its own copy of rtl/."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(snapshot, folder / "rtl")
    for name in LINKED:
        (folder / name).symlink_to(ROOT / name)


def plant(folder, row):
    """Replace the row's line in the copy, found by its text near its line number."""
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    matches = [i for i, line in enumerate(lines) if line.split("//")[0].strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run_bench(folder, bench, tests):
    """Run the named tests of one bench in a run folder and return its results and problems."""
    pattern = "|".join(rf"\.{test}$" for test in sorted(tests))
    subprocess.run(["make", "--no-print-directory", "-C", str(folder), f"bench-{bench}",
                    "BUILD=out", "SIM_THREADS=1"], capture_output=True, text=True,
                   env={**os.environ, "COCOTB_TEST_FILTER": pattern})
    out = folder / "out" / bench
    results, problems = read_bench(bench, out)
    log = (out / "sim.log").read_text(errors="replace") if (out / "sim.log").exists() else ""
    rc = (out / "sim.rc").read_text().strip() if (out / "sim.rc").exists() else "none"
    return results, problems, rc, "cocotb.regression" in log


def judge(base, mutant):
    """Return the result text of one mutant against its clean bench."""
    results, problems, rc, started = mutant
    passed_before = [t for t, outcome in base[0].items() if outcome is None]
    failing = [t for t in passed_before if results.get(t) is not None]
    if failing:
        return "killed by " + " ".join(failing)
    if rc == "124":
        return "timed out"
    if not started:
        return "build error"
    if not results:
        return f"error (status {rc}, no results)"
    return "survived"


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of dv/mutants/mutants.tsv.")
    parser.add_argument("--units", nargs="*", default=[], help="units to run, all by default")
    parser.add_argument("--ids", nargs="*", default=[], help="mutant ids to run")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--record", action="store_true", help="write results into the table")
    args = parser.parse_args()

    columns, rows = read_tsv(TABLE)
    waived = {}
    if WAIVERS.exists():
        waived = {w["id"]: w for w in read_tsv(WAIVERS)[1]}
    chosen = [r for r in rows if (not args.units or r["unit"] in args.units)
              and (not args.ids or r["id"] in args.ids)]
    if not chosen:
        print("mutants: no rows selected")
        return 1
    benches = sorted({r["test"].split(".")[0] for r in chosen})
    named = {bench: {r["test"].split(".")[1] for r in chosen if r["test"].startswith(bench + ".")}
             for bench in benches}
    print(f"mutants: {len(chosen)} rows on benches {' '.join(benches)}, {args.jobs} at a time")

    # Snapshot rtl/ so the clean and the mutated runs see the same files
    snapshot = WORK / "rtl"
    shutil.rmtree(snapshot, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", snapshot)

    # Run each bench on a clean copy
    def clean(bench):
        folder = WORK / f"clean-{bench}"
        make_tree(folder, snapshot)
        outcome = run_bench(folder, bench, named[bench])
        missing = named[bench] - set(outcome[0])
        if missing:
            print(f"mutants: clean {bench} did not run {' '.join(sorted(missing))}")
        passed = sum(o is None for o in outcome[0].values())
        print(f"mutants: clean {bench}: {passed} of {len(outcome[0])} tests pass")
        return bench, outcome

    with ThreadPoolExecutor(args.jobs) as pool:
        base = dict(pool.map(clean, benches))

    # Run each mutant on its bench
    def mutate(row):
        folder = WORK / row["id"]
        make_tree(folder, snapshot)
        bench, test = row["test"].split(".")
        gone = plant(folder, row)
        if gone:
            result = gone
        elif test not in base[bench][0]:
            result = f"not judged: {test} did not run on the clean copy"
        elif base[bench][0][test] is not None:
            result = f"not judged: {test} fails on the clean copy"
        else:
            result = judge(base[bench], run_bench(folder, bench, {test}))
        print(f"mutants: {row['id']} {row['file']}:{row['line']} {result}")
        return row["id"], result

    with ThreadPoolExecutor(args.jobs) as pool:
        results = dict(pool.map(mutate, chosen))

    # Record and sum up
    lines = ["\t".join(["id", "unit", "test", "result"])]
    lines += ["\t".join([r["id"], r["unit"], r["test"], results[r["id"]]]) for r in chosen]
    (WORK / "results.tsv").write_text("\n".join(lines) + "\n")
    if args.record:
        text = TABLE.read_text().splitlines(keepends=True)
        for index, line in enumerate(text):
            fields = line.rstrip("\n").split("\t")
            if fields[0] in results:
                fields[columns.index("result")] = results[fields[0]]
                text[index] = "\t".join(fields) + "\n"
        TABLE.write_text("".join(text))

    killed = [i for i, r in results.items() if r.startswith("killed")]
    survived = [i for i, r in results.items() if r == "survived"]
    unjudged = [i for i, r in results.items() if not r.startswith("killed") and r != "survived"]
    open_survivors = [i for i in survived if i not in waived]
    waivers = [w for w in waived.values() if w.get("kind") == "waived"]
    print(f"mutants: {len(killed)} killed, {len(survived)} survived "
          f"({len(open_survivors)} without a waiver), {len(unjudged)} not judged")
    for index in open_survivors:
        print(f"mutants: {index} survived with no waiver or equivalence note")
    for index in unjudged:
        print(f"mutants: {index} could not be judged: {results[index]}")
    if len(waivers) > MAX_WAIVED:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVED} are allowed")
    failed = open_survivors or unjudged or len(waivers) > MAX_WAIVED
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
