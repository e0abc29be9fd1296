#!/usr/bin/env python3
"""Unit layout results"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ENDPOINT = re.compile(r"^(\S+)(?: \(\S+\))?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
HEADER = re.compile(r"^(max_delay/setup|min_delay/hold) group \S+$|^\s*Required\s+Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$")
WARNING = re.compile(r"^\[WARNING [A-Z]+-\d+\] ")


class Fault(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Fault(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


def read_slack(path, warnings):
    """Return (slack in ps, endpoint) of a one-endpoint timing report."""
    found = []
    for line in read_text(path):
        if not line.strip() or HEADER.match(line):
            continue
        if WARNING.match(line):
            warnings.add(line.split("]")[0] + "]")
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise Fault(f"unparsed line in {path.name}: {line!r}")
        slack = float(match.group(4))
        if (slack < 0) != (match.group(5) == "VIOLATED"):
            raise Fault(f"slack and verdict disagree in {path.name}: {line!r}")
        found.append((slack, match.group(1)))
    if len(found) != 1:
        raise Fault(f"{path.name} holds {len(found)} endpoints, not one")
    return found[0]


def read_nets(path):
    figures = {}
    for line in read_text(path):
        match = re.match(r"^(signal nets|unrouted nets) (\d+)$", line)
        if match:
            figures[match.group(1)] = int(match.group(2))
        elif not line.startswith("unrouted "):
            raise Fault(f"unparsed line in {path.name}: {line!r}")
    if set(figures) != {"signal nets", "unrouted nets"} or figures["signal nets"] == 0:
        raise Fault(f"{path.name} lacks the net counts")
    return figures["signal nets"], figures["unrouted nets"]


def read_drc(path):
    count = 0
    for line in read_text(path):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"^\s*(srcs|bbox|layer|comment|type)\b", line):
            raise Fault(f"unparsed line in {path.name}: {line!r}")
    return count


def read_metrics(path):
    if not path.is_file():
        raise Fault(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics, key):
    if key not in metrics or not isinstance(metrics[key], (int, float)):
        raise Fault(f"metric {key} is missing")
    return metrics[key]


def check_unit(build, unit):
    """Return (passed, summary line) of one unit."""
    flow = build / unit / "flow"
    logs = flow / "logs" / "asap7" / unit / "base"
    reports = flow / "reports" / "asap7" / unit / "base"
    results = flow / "results" / "asap7" / unit / "base"
    problems = []
    warnings = set()

    if not (results / "6_final.v").is_file():
        raise Fault("no routed netlist, the layout did not finish")
    final = read_metrics(logs / "6_report.json")
    route = read_metrics(logs / "5_2_route.json")
    cells = (metric(final, "finish__design__instance__count")
             - metric(final, "finish__design__instance__count__class:fill_cell")
             - metric(final, "finish__design__instance__count__class:tap_cell"))
    area = metric(final, "finish__design__instance__area__stdcell")
    macros = metric(final, "finish__design__instance__count__macros")

    # Routing
    nets, unrouted = read_nets(reports / "signoff_nets.rpt")
    drc = read_drc(reports / "5_route_drc.rpt")
    drc_metric = metric(route, "detailedroute__route__drc_errors")
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if drc or drc_metric:
        problems.append(f"{max(drc, drc_metric)} router DRC violations")

    # Timing at each corner
    slacks = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack, endpoint = read_slack(reports / f"signoff_{check}_{corner}.rpt", warnings)
            slacks.append(f"{check} {corner} {slack:.1f}")
            if slack < 0:
                problems.append(f"{check} slack {slack:.1f} ps at {corner} on {endpoint}")

    # Equivalence
    rc_file = build / unit / "equiv" / "equiv.rc"
    if not rc_file.is_file():
        problems.append("equivalence not run")
        equiv = "equivalence not run"
    else:
        rc = rc_file.read_text().strip()
        if not re.fullmatch(r"\d+", rc):
            raise Fault(f"unparsed proof status {rc!r} in {rc_file.name}")
        equiv = "equivalent" if rc == "0" else f"equivalence status {rc}"
        if rc != "0":
            problems.append(equiv)

    line = (f"{cells} cells, {macros} macros, {area:.1f} um2, {nets} nets, {unrouted} unrouted, "
            f"{max(drc, drc_metric)} DRC, slack (ps) {', '.join(slacks)}, {equiv}")
    if warnings:
        line += f", timing warnings {' '.join(sorted(warnings))}"
    if problems:
        line += "; fails: " + "; ".join(problems)
    return not problems, line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    failed = 0
    for unit in args.units:
        try:
            passed, line = check_unit(args.build, unit)
        except (Fault, ValueError) as error:
            passed, line = False, f"fails: {error}"
        failed += not passed
        print(f"pnr: {unit} {'passed' if passed else 'FAILED'}: {line}")
    print(f"pnr: {len(args.units) - failed} of {len(args.units)} units passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
