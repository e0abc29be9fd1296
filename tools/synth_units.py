#!/usr/bin/env python3
"""Unit-by-unit synthesis steps under a memory budget"""

import argparse
import os
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

GIB = 1024 ** 3
POLL = 2.0


def available_bytes():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) * 1024
    raise RuntimeError("/proc/meminfo has no MemAvailable line")


def tree_rss(root):
    """Resident bytes of a process and every process below it."""
    children = {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    total = 0
    stack = [root]
    while stack:
        pid = stack.pop()
        try:
            for line in Path(f"/proc/{pid}/status").read_text().splitlines():
                if line.startswith("VmRSS:"):
                    total += int(line.split()[1]) * 1024
                    break
        except OSError:
            pass
        stack.extend(children.get(pid, []))
    return total


def write_stub(netlist, stub):
    """Write the module header and port declarations of a netlist, with no cells."""
    lines = []
    with open(netlist) as source:
        for line in source:
            if line.startswith("/*"):
                continue
            text = line.strip()
            if lines and not (text.startswith("input ") or text.startswith("output ") or text.startswith("inout ")):
                if lines[-1].rstrip().endswith(";"):
                    break
            lines.append(line)
    if not lines or not lines[0].startswith("module "):
        raise RuntimeError(f"{netlist} does not begin with a module")
    Path(stub).write_text("".join(lines) + "endmodule\n")


class Step:
    def __init__(self, name, command, folder, estimate, then=None):
        self.name = name
        self.commands = [command] + ([then] if then else [])
        self.folder = folder
        self.estimate = estimate
        self.process = None
        self.log = None
        self.start = None
        self.peak = 0
        self.status = None
        self.over = False

    def launch(self):
        self.folder.mkdir(parents=True, exist_ok=True)
        self.log = open(self.folder / "synth.log", "w")
        self.start = time.time()
        self.next_command()
        print(f"synth: {self.name} started (about {self.estimate / GIB:.1f} GB), "
              f"log in {self.folder / 'synth.log'}", flush=True)

    def next_command(self):
        self.log.flush()
        self.process = subprocess.Popen(self.commands.pop(0), stdout=self.log, stderr=subprocess.STDOUT,
                                        start_new_session=True)

    def poll(self, limit):
        self.peak = max(self.peak, tree_rss(self.process.pid))
        if self.peak > limit and not self.over:
            self.over = True
            print(f"synth: {self.name} passed the step limit of {limit / GIB:.1f} GB, stopping it", flush=True)
            os.killpg(self.process.pid, signal.SIGKILL)
        pid, status, usage = os.wait4(self.process.pid, os.WNOHANG)
        if pid == 0:
            return False
        self.status = os.waitstatus_to_exitcode(status)
        self.peak = max(self.peak, usage.ru_maxrss * 1024)
        if self.status == 0 and not self.over and self.commands:
            self.next_command()
            return False
        self.log.close()
        (self.folder / "peak.txt").write_text(f"{self.peak}\n")
        minutes = (time.time() - self.start) / 60
        verdict = "done" if self.status == 0 and not self.over else f"failed (status {self.status})"
        print(f"synth: {self.name} {verdict} after {minutes:.1f} min, peak {self.peak / GIB:.2f} GB", flush=True)
        return True


def run_steps(steps, budget, limit, jobs, wait_limit):
    """Run steps, largest first, while their estimates fit the budget and the free memory."""
    waiting = sorted(steps, key=lambda step: -step.estimate)
    running = []
    failed = []
    since = time.time()
    told = None
    while waiting or running:
        for step in list(running):
            if step.poll(limit):
                running.remove(step)
                if step.status != 0 or step.over:
                    failed.append(step)
        started = False
        for step in list(waiting):
            if len(running) >= jobs:
                break
            committed = sum(item.estimate for item in running)
            unused = sum(max(item.estimate - tree_rss(item.process.pid), 0) for item in running)
            free = available_bytes() - unused
            if (not running or committed + step.estimate <= budget) and step.estimate <= free:
                waiting.remove(step)
                step.launch()
                running.append(step)
                started = True
                since = time.time()
            elif not running and told != step.name:
                told = step.name
                print(f"synth: {step.name} waits for {step.estimate / GIB:.1f} GB, "
                      f"{free / GIB:.1f} GB available", flush=True)
        if waiting and not running and not started and time.time() - since > wait_limit:
            print(f"synth: gave up waiting for memory after {wait_limit / 60:.0f} min", flush=True)
            failed.extend(waiting)
            break
        time.sleep(POLL)
    return failed


def main():
    parser = argparse.ArgumentParser(description="Synthesize the units side by side, then join and time them.")
    parser.add_argument("--out", type=Path, required=True, help="folder of the steps")
    parser.add_argument("--unit-command", required=True, help="command with {top}, {dir} and {threads}")
    parser.add_argument("--top-command", required=True, help="command with {dir}, {threads} and {boxes}")
    parser.add_argument("--join-command", required=True, help="command with {dir}, {threads} and {netlists}")
    parser.add_argument("--estimates", default="", help="unit=GB pairs, the expected peak of each step")
    parser.add_argument("--default-estimate", type=float, default=2.0, help="GB of a step not listed")
    parser.add_argument("--budget", type=float, default=14.0, help="GB that the running steps may expect")
    parser.add_argument("--limit", type=float, default=16.0, help="GB at which a step is stopped")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wait", type=float, default=1800, help="seconds to wait for memory")
    parser.add_argument("--reuse", default="", help="units whose netlists of an earlier run are kept")
    parser.add_argument("--pieces", default="", help="pieces of the join, each the units it holds, by +")
    parser.add_argument("--interface-command", default="", help="command with {netlist} and {output}")
    parser.add_argument("--interface", default="", help="units that the pieces hold as interface netlists")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    estimates = {}
    for pair in args.estimates.split():
        name, value = pair.split("=")
        estimates[name] = float(value) * GIB
    budget = args.budget * GIB
    limit = args.limit * GIB
    reuse = set(args.reuse.split())
    interface = set(args.interface.split())

    def estimate(name):
        return estimates.get(name, args.default_estimate * GIB)

    # Synthesize the units and the top level side by side
    steps = []
    units_dir = args.out / "units"
    for unit in args.units:
        folder = units_dir / unit
        if unit in reuse:
            needed = [folder / f"{unit}.v"] + ([folder / f"{unit}.interface.v"] if unit in interface else [])
            if not all(path.exists() for path in needed):
                print(f"synth: {unit} has no netlist to reuse in {folder}")
                return 1
            print(f"synth: {unit} reuses the netlist of an earlier run", flush=True)
            continue
        command = shlex.split(args.unit_command.format(top=unit, dir=folder, threads=args.threads))
        then = None
        if unit in interface:
            then = shlex.split(args.interface_command.format(netlist=folder / f"{unit}.v",
                                                             output=folder / f"{unit}.interface.v"))
        steps.append(Step(unit, command, folder, estimate(unit), then))
    top_dir = args.out / "top"
    command = shlex.split(args.top_command.format(dir=top_dir, threads=args.threads, boxes=" ".join(args.units)))
    steps.append(Step("bw_gnn top level", command, top_dir, estimate("top")))
    failed = run_steps(steps, budget, limit, args.jobs, args.wait)
    if failed:
        print(f"synth: failed steps: {' '.join(step.name for step in failed)}")
        return 1

    # Join the netlists and time them in pieces. A unit named in a piece is held by its interface
    # netlist or whole, a unit named in no piece is held whole by all, and the others by their ports.
    pieces = [piece.split("+") for piece in args.pieces.split()] or [[]]
    listed = {unit for piece in pieces for unit in piece}
    for unit in listed - set(args.units):
        print(f"synth: piece unit {unit} is not synthesized")
        return 1
    for unit in args.units:
        write_stub(units_dir / unit / f"{unit}.v", units_dir / unit / f"{unit}.stub.v")
    steps = []
    for number, piece in enumerate(pieces):
        whole = [unit for unit in args.units if unit in piece or unit not in listed]
        netlists = [str(top_dir / "bw_gnn.v")]
        for unit in args.units:
            kind = ("interface.v" if unit in interface else "v") if unit in whole else "stub.v"
            netlists.append(str(units_dir / unit / f"{unit}.{kind}"))
        join_dir = args.out / "join" / f"piece{number}"
        (join_dir).mkdir(parents=True, exist_ok=True)
        (join_dir / "whole.txt").write_text(" ".join(whole) + "\n")
        command = shlex.split(args.join_command.format(dir=join_dir, threads=args.threads * args.jobs,
                                                       netlists=" ".join(netlists)))
        steps.append(Step(f"joined piece {number} ({' '.join(piece) or 'every unit'})", command, join_dir,
                          estimate(f"piece{number}")))
    failed = run_steps(steps, budget, limit, 1, args.wait)
    if failed:
        print("synth: the timing of the joined netlist failed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
