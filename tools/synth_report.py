#!/usr/bin/env python3
"""Synthesis report summary"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ["host", "mpu", "marb", "rob", "cmd", "edge", "gather", "agg", "pipe", "comb", "post"]
INSTANCES = {"u_rob0": "rob", "u_rob1": "rob"}
INSTANCE_NAMES = ["u_host", "u_mpu", "u_marb", "u_rob0", "u_rob1", "u_cmd", "u_edge", "u_gather",
                  "u_agg", "u_pipe", "u_comb", "u_post"]
FLOP = re.compile(r"^(ASYNC_)?DFF")
MACRO = re.compile(r"^fake(ram|regfile)")
NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"


class ReportError(Exception):
    pass


def read(path):
    if not path.exists():
        raise ReportError(f"report {path.name} is missing")
    text = path.read_text().splitlines()
    if not text:
        raise ReportError(f"report {path.name} is empty")
    return text


def unparsed(path, number, line):
    raise ReportError(f"{path.name}:{number}: unparsed line: {line.strip()}")


def unit_of_module(name):
    base = re.sub(r"(__[0-9a-f]+)?(\$[0-9]+)?$", "", name)
    match = re.match(r"bw_([a-z]+)(_[a-z0-9_]+)?$", base)
    if match and match.group(1) in UNITS:
        return match.group(1)
    if base == "bw_gnn":
        return "top"
    return None


def unit_of_pin(name):
    if "/" not in name:
        return "top"
    instance = name.split("/", 1)[0]
    if instance in INSTANCES:
        return INSTANCES[instance]
    match = re.match(r"u_([a-z]+)$", instance)
    if match and match.group(1) in UNITS:
        return match.group(1)
    return "top"


def parse_results(folder):
    path = folder / "results.rpt"
    values = {}
    patterns = {
        "cells": rf"^cells {NUMBER}$",
        "registers": rf"^registers {NUMBER}$",
        "area": rf"^area {NUMBER}$",
        "worst": rf"^worst slack {NUMBER}$",
        "tns": rf"^total negative slack {NUMBER}$",
        "cpu": rf"^cpu {NUMBER} s$",
        "memory": rf"^peak memory {NUMBER} [MG]B$",
    }
    for number, line in enumerate(read(path), 1):
        if line.startswith("# generated-by") or line.startswith("slacks are by ideal clocks"):
            continue
        for key, pattern in patterns.items():
            match = re.match(pattern, line)
            if match:
                values[key] = float(match.group(1))
                break
        else:
            unparsed(path, number, line)
    for key in ("cells", "registers", "area", "worst", "tns"):
        if key not in values:
            raise ReportError(f"results.rpt has no {key} line")
    return values


def parse_cells(folder, unit_name=None):
    """Return {unit: {cells, area, flops, flop_area, macros, macro_area}}."""
    path = folder / "cells.rpt"
    units = defaultdict(lambda: defaultdict(float))
    section = None
    seen_hierarchy = False
    for number, line in enumerate(read(path), 1):
        text = line.strip()
        if not text or text.startswith("# generated-by"):
            continue
        match = re.match(r"^=== (.+) ===$", text)
        if match:
            section = match.group(1)
            if section == "design hierarchy":
                seen_hierarchy = True
                unit = None
            else:
                unit = unit_name or unit_of_module(section)
                if unit is None:
                    raise ReportError(f"cells.rpt:{number}: module {section} belongs to no unit")
            continue
        if section is None:
            unparsed(path, number, line)
        if re.match(r"^[0-9]+\s+-\s+(ports|port bits|submodules)$", text):
            continue
        if re.match(r"^[0-9]+\s+-\s+\S+$", text):
            continue
        if re.match(rf"^Chip area for (top )?module '.+': {NUMBER}$", text):
            continue
        if re.match(rf"^of which used for sequential elements: {NUMBER} \({NUMBER}%\)$", text):
            continue
        match = re.match(rf"^([0-9]+)\s+{NUMBER}\s+(\S+)$", text)
        if not match:
            unparsed(path, number, line)
        if seen_hierarchy:
            continue
        count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
        if cell == "cells":
            units[unit]["cells"] += count
            units[unit]["area"] += area
        elif FLOP.match(cell):
            units[unit]["flops"] += count
            units[unit]["flop_area"] += area
        elif MACRO.match(cell):
            units[unit]["macros"] += count
            units[unit]["macro_area"] += area
    if not seen_hierarchy and unit_name is None:
        raise ReportError("cells.rpt has no design hierarchy section")
    if not units:
        raise ReportError("cells.rpt lists no module")
    return units


def parse_endpoint_lines(path, allow_empty):
    """Return [(end, slack, start)] of a report in one line per endpoint."""
    rows = []
    for number, line in enumerate(read(path) if not allow_empty or path.stat().st_size else [], 1):
        if not line.strip() or line.startswith("# generated-by"):
            continue
        if allow_empty and line.strip() == "no path is found":
            continue
        match = re.match(rf"^Endpoint (\S+), slack {NUMBER}, from (\S+)$", line)
        if not match:
            unparsed(path, number, line)
        rows.append((match.group(1), float(match.group(2)), match.group(3)))
    return rows


def parse_endpoints(folder, instances=INSTANCE_NAMES):
    """Return the worst endpoint of each unit and the failing endpoints, [(end, slack, start)]."""
    worst = {}
    for instance in instances:
        path = folder / f"worst_{instance}.rpt"
        rows = parse_endpoint_lines(path, allow_empty=False)
        if len(rows) != 1:
            raise ReportError(f"{path.name} should name one endpoint")
        end, slack, start = rows[0]
        unit = unit_of_pin(end)
        if unit != unit_of_pin(instance + "/"):
            raise ReportError(f"{path.name} ends outside {instance}: {end}")
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, start, end)
    rows = parse_endpoint_lines(folder / "worst_ports.rpt", allow_empty=False)
    if len(rows) != 1 or unit_of_pin(rows[0][0]) != "top":
        raise ReportError("worst_ports.rpt should name one output port")
    worst["top"] = (rows[0][1], rows[0][2], rows[0][0])
    path = folder / "violations.rpt"
    if not path.exists():
        raise ReportError("report violations.rpt is missing")
    failing = parse_endpoint_lines(path, allow_empty=True)
    for end, slack, start in failing:
        if slack > 0:
            raise ReportError(f"violations.rpt lists {end} with positive slack")
    return worst, failing


def block_of_pin(name):
    """Name the instance of the unit that holds a pin, or the unit itself."""
    match = re.match(r"^([A-Za-z_][A-Za-z0-9_]*)(\[[0-9]+\])?[./]", name)
    return match.group(1) + (match.group(2) or "") if match else "(unit)"


def parse_unit_endpoints(folder):
    """Return the worst failing endpoint and the failing count of each block of one unit."""
    rows = parse_endpoint_lines(folder / "worst_ports.rpt", allow_empty=False)
    if len(rows) != 1 or "/" in rows[0][0]:
        raise ReportError("worst_ports.rpt should name one output port")
    worst = {"ports": (rows[0][1], rows[0][2], rows[0][0])}
    failing = defaultdict(int)
    path = folder / "violations.rpt"
    if not path.exists():
        raise ReportError("report violations.rpt is missing")
    for end, slack, start in parse_endpoint_lines(path, allow_empty=True):
        if slack > 0:
            raise ReportError(f"violations.rpt lists {end} with positive slack")
        block = block_of_pin(end)
        failing[block] += 1
        if block not in worst or slack < worst[block][0]:
            worst[block] = (slack, start, end)
    return worst, failing


def parse_paths(folder, name="paths.rpt"):
    path = folder / name
    paths = []
    for number, line in enumerate(read(path), 1):
        text = line.strip()
        if not text:
            continue
        match = re.match(rf"^Endpoint (\S+), slack {NUMBER}$", text)
        if match:
            paths.append({"end": match.group(1), "slack": float(match.group(2)), "start": None})
            continue
        match = re.match(r"^Startpoint (\S+), (rising|falling) edge of \S+$", text)
        if match and paths:
            paths[-1]["start"] = match.group(1)
            continue
        if re.match(r"^delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$", text):
            continue
        if re.match(rf"^{NUMBER}\s+{NUMBER}\s+(input delay and latency|clock latency|"
                    r"clock .*|output delay.*)$", text):
            continue
        if re.match(rf"^{NUMBER}\s+{NUMBER}\s+[v^]\s+[0-9]+\s+{NUMBER}\s+{NUMBER}\s+\S.*$", text):
            continue
        if re.match(rf"^{NUMBER}\s+{NUMBER}\s+[v^]\s+\S.*$", text):
            continue
        if re.match(rf"^{NUMBER}\s+(arrival at .+|required|slack \((met|violated)\))$", text):
            continue
        unparsed(path, number, line)
    if not paths:
        raise ReportError(f"{name} holds no path")
    for item in paths:
        if item["start"] is None:
            raise ReportError(f"{name}: path to {item['end']} has no start point")
    return paths


def parse_worst(folder):
    path = folder / "worst_slack.rpt"
    lines = [line for line in read(path) if line.strip() and not line.startswith("#")]
    if len(lines) != 1:
        raise ReportError("worst_slack.rpt should hold one line")
    match = re.match(rf"^worst slack {NUMBER}$", lines[0])
    if not match:
        unparsed(path, 1, lines[0])
    return float(match.group(1))


def parse_peaks(folder):
    """Return the peak memory in GB of each step that left a peak.txt."""
    peaks = {}
    for path in sorted(folder.glob("units/*/peak.txt")) + [folder / "top/peak.txt"] + \
            sorted(folder.glob("join/*/peak.txt")):
        if path.exists():
            peaks[path.parent.name] = int(path.read_text().split()[0]) / 1024 ** 3
    return peaks


def joined_summary(folder, units, reused):
    """Summarize the unit netlists and the timing of the pieces of the netlist joined from them."""
    cells = defaultdict(lambda: defaultdict(float))
    for unit_module in units:
        unit = unit_module[3:]
        for key, value in parse_cells(folder / "units" / unit_module, unit)[unit].items():
            cells[unit][key] += value
    top_cells = parse_cells(folder / "top")
    for unit, figures in top_cells.items():
        for key, value in figures.items():
            cells[unit][key] += value
    copies = {unit: (2 if unit == "rob" else 1) for unit in UNITS}
    instances_of = defaultdict(list)
    for name in INSTANCE_NAMES:
        instances_of[unit_of_pin(name + "/")].append(name)

    # Take the paths between registers of each unit from its own synthesis, under every instance
    worst_by_unit = {}
    failing = {}
    paths = {}
    for unit_module in units:
        unit = unit_module[3:]
        folder_unit = folder / "units" / unit_module
        rows = parse_endpoint_lines(folder_unit / "internal_worst.rpt", allow_empty=False)
        if len(rows) != 1:
            raise ReportError(f"{unit_module}: internal_worst.rpt should name one endpoint")
        internal_paths = parse_paths(folder_unit, "internal_paths.rpt")
        if abs(internal_paths[0]["slack"] - rows[0][1]) > 0.01:
            raise ReportError(f"{unit_module}: internal_paths.rpt does not reach the worst internal slack")
        path = folder_unit / "internal_violations.rpt"
        if not path.exists():
            raise ReportError(f"{unit_module}: report internal_violations.rpt is missing")
        violations = parse_endpoint_lines(path, allow_empty=True)
        for instance in instances_of[unit]:
            end, slack, start = rows[0]
            figure = (slack, f"{instance}/{start}", f"{instance}/{end}")
            if unit not in worst_by_unit or figure[0] < worst_by_unit[unit][0]:
                worst_by_unit[unit] = figure
            for end, slack, start in violations:
                failing[f"{instance}/{end}"] = (slack, f"{instance}/{start}")
            for item in internal_paths:
                name = f"{instance}/{item['end']}"
                if name not in paths or item["slack"] < paths[name]["slack"]:
                    paths[name] = {"end": name, "start": f"{instance}/{item['start']}", "slack": item["slack"]}

    # Time each piece, keeping every unit's figures from the pieces that hold it whole
    pieces = sorted((folder / "join").glob("piece*"))
    if not pieces:
        raise ReportError("the join left no piece")
    worst = min(figure[0] for figure in worst_by_unit.values())
    for piece in pieces:
        whole_text = piece / "whole.txt"
        if not whole_text.exists():
            raise ReportError(f"{piece.name} has no whole.txt")
        whole = [name[3:] for name in whole_text.read_text().split()] + ["host", "top"]
        instances = [name for name in INSTANCE_NAMES if unit_of_pin(name + "/") in whole]
        results = parse_results(piece)
        piece_paths = parse_paths(piece)
        piece_worst_by_unit, piece_failing = parse_endpoints(piece, instances)
        for instance in instances:
            parse_paths(piece, f"path_{instance}.rpt")
        piece_worst = parse_worst(piece)
        if abs(piece_worst - results["worst"]) > 0.01:
            raise ReportError(f"{piece.name}: worst slack {piece_worst} differs from results.rpt {results['worst']}")
        if abs(piece_paths[0]["slack"] - piece_worst) > 0.01:
            raise ReportError(f"{piece.name}: the path reports do not reach the worst slack")
        print(f"synth: {piece.name} of {' '.join('bw_' + unit for unit in whole[:-2])} and bw_host: "
              f"{int(results['cells'])} cells, worst slack {piece_worst:.1f} ps")
        worst = min(worst, piece_worst)
        for unit, figure in piece_worst_by_unit.items():
            if unit not in worst_by_unit or figure[0] < worst_by_unit[unit][0]:
                worst_by_unit[unit] = figure
        for end, slack, start in piece_failing:
            if end not in failing or slack < failing[end][0]:
                failing[end] = (slack, start)
        for item in piece_paths:
            if item["end"] not in paths or item["slack"] < paths[item["end"]]["slack"]:
                paths[item["end"]] = item
    failing_by_unit = defaultdict(int)
    for end in failing:
        failing_by_unit[unit_of_pin(end)] += 1
    worst_paths = sorted(paths.values(), key=lambda item: item["slack"])[:20]

    print(f"synth: joined netlist, {len(failing)} failing endpoints")
    if reused:
        print(f"synth: netlists kept from an earlier run: {' '.join(reused)}")
    print(f"{'unit':8} {'cells':>9} {'flops':>9} {'macros':>7} {'area um2':>11} "
          f"{'flop um2':>10} {'macro um2':>10} {'worst ps':>10} {'failing':>8}")
    total = defaultdict(float)
    for unit in UNITS + ["top"]:
        figures = cells.get(unit, {})
        count = 1 if unit in ("host", "top") else copies[unit]
        slack = worst_by_unit.get(unit, (None,))[0]
        slack_text = f"{slack:10.1f}" if slack is not None else f"{'untimed':>10}"
        for key in ("cells", "flops", "macros", "area", "flop_area", "macro_area"):
            total[key] += count * figures.get(key, 0)
        print(f"{unit:8} {int(count * figures.get('cells', 0)):9d} {int(count * figures.get('flops', 0)):9d} "
              f"{int(count * figures.get('macros', 0)):7d} {count * figures.get('area', 0):11.1f} "
              f"{count * figures.get('flop_area', 0):10.1f} {count * figures.get('macro_area', 0):10.1f} "
              f"{slack_text} {failing_by_unit.get(unit, 0):8d}")
    print(f"{'all':8} {int(total['cells']):9d} {int(total['flops']):9d} {int(total['macros']):7d} "
          f"{total['area']:11.1f} {total['flop_area']:10.1f} {total['macro_area']:10.1f} {worst:10.1f} "
          f"{len(failing):8d}")

    # Worst endpoint of each unit, then the worst paths of the block
    print("synth: worst endpoint of each unit")
    for unit in UNITS + ["top"]:
        if unit not in worst_by_unit:
            raise ReportError(f"no piece times bw_{unit}")
        slack, start, end = worst_by_unit[unit]
        print(f"  {unit:8} {slack:9.1f} ps  {end} from {start}")
    print(f"synth: the {len(worst_paths)} worst paths")
    for item in worst_paths:
        print(f"  {item['slack']:9.1f} ps  {unit_of_pin(item['start']):6} {item['start']}")
        print(f"  {'':12} -> {unit_of_pin(item['end']):6} {item['end']}")

    peaks = parse_peaks(folder)
    if peaks:
        print("synth: peak memory of each step " +
              ", ".join(f"{name} {value:.1f} GB" for name, value in peaks.items()))
    return worst


def main():
    parser = argparse.ArgumentParser(description="Summarize and check the synthesis reports.")
    parser.add_argument("folder", type=Path)
    parser.add_argument("--sdc", type=Path, required=True, help="constraints that set clock_period")
    parser.add_argument("--unit", help="the unit synthesized alone, such as bw_post")
    parser.add_argument("--joined", help="units whose netlists were joined under bw_gnn")
    parser.add_argument("--reused", default="", help="units whose netlists came from an earlier run")
    args = parser.parse_args()

    # Take the period from the constraints
    match = re.search(r"^set clock_period ([0-9.]+)$", args.sdc.read_text(), re.M)
    if not match:
        print(f"synth: {args.sdc} sets no clock_period")
        return 1
    period = float(match.group(1))

    if args.joined:
        try:
            worst = joined_summary(args.folder, args.joined.split(), args.reused.split())
        except ReportError as error:
            print(f"synth: {error}")
            return 1
        return verdict("bw_gnn", worst, period)

    if not args.unit:
        print("synth: name the unit with --unit or the joined units with --joined")
        return 1
    match = re.match(r"^bw_([a-z]+)(_[a-z0-9_]+)?$", args.unit)
    if not match:
        print(f"synth: {args.unit} is not a module of the design")
        return 1
    unit_name = args.unit[3:]
    try:
        results = parse_results(args.folder)
        cells = parse_cells(args.folder, unit_name)
        paths = parse_paths(args.folder)
        worst_by_block, failing = parse_unit_endpoints(args.folder)
        worst = parse_worst(args.folder)
    except ReportError as error:
        print(f"synth: {error}")
        return 1

    if abs(worst - results["worst"]) > 0.01:
        print(f"synth: worst slack {worst} differs from results.rpt {results['worst']}")
        return 1
    if abs(paths[0]["slack"] - worst) > 0.01:
        print("synth: the path reports do not reach the worst slack")
        return 1

    # Cells, flip-flops and area per unit
    print(f"synth: {int(results['cells'])} cells, {int(results['registers'])} registers, "
          f"area {results['area']:.1f} um2, {sum(failing.values())} failing endpoints")
    print(f"{'unit':8} {'cells':>9} {'flops':>9} {'macros':>7} {'area um2':>11} "
          f"{'flop um2':>10} {'macro um2':>10} {'worst ps':>10} {'failing':>8}")
    total = defaultdict(float)
    for unit in [unit_name]:
        figures = cells.get(unit, {})
        for key in ("cells", "flops", "macros", "area", "flop_area", "macro_area"):
            total[key] += figures.get(key, 0)
        print(f"{unit:8} {int(figures.get('cells', 0)):9d} {int(figures.get('flops', 0)):9d} "
              f"{int(figures.get('macros', 0)):7d} {figures.get('area', 0):11.1f} "
              f"{figures.get('flop_area', 0):10.1f} {figures.get('macro_area', 0):10.1f} {worst:10.1f} "
              f"{sum(failing.values()):8d}")
    print(f"{'all':8} {int(total['cells']):9d} {int(total['flops']):9d} {int(total['macros']):7d} "
          f"{total['area']:11.1f} {total['flop_area']:10.1f} {total['macro_area']:10.1f} {worst:10.1f} "
          f"{sum(failing.values()):8d}")
    if abs(total["cells"] - results["cells"]) > 0.5:
        print(f"synth: unit cells sum to {int(total['cells'])}, results.rpt gives {int(results['cells'])}")
        return 1

    # Failing endpoints of each block of the unit
    slack, start, end = worst_by_block.pop("ports")
    print(f"synth: worst output port {end}, slack {slack:.1f} ps, from {start}")
    if worst_by_block:
        print(f"{'block':32} {'worst ps':>10} {'failing':>8}  worst endpoint")
    for block, (slack, start, end) in sorted(worst_by_block.items(), key=lambda item: item[1][0]):
        print(f"{block:32} {slack:10.1f} {failing[block]:8d}  {end} from {start}")

    # Worst paths
    print(f"synth: the {len(paths)} worst paths")
    for item in paths:
        start_unit = block_of_pin(item["start"])
        end_unit = block_of_pin(item["end"])
        print(f"  {item['slack']:9.1f} ps  {start_unit:6} {item['start']}")
        print(f"  {'':12} -> {end_unit:6} {item['end']}")

    return verdict(args.unit, worst, period)


def verdict(name, worst, period):
    """Judge the worst setup slack against the clock."""
    frequency = 1e6 / (period - worst)
    print(f"synth: {name} worst setup slack {worst:.1f} ps at {period:g} ps, "
          f"so the logic closes at {frequency:.0f} MHz at the slow corner before layout")
    if worst < 0:
        print("synth: failed, negative setup slack")
        return 1
    print("synth: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
