#!/usr/bin/env python3
"""Unit inputs driven from logic"""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from functools import lru_cache
from pathlib import Path

# Reasons for the logic-driven inputs that are left unregistered on purpose, written above
# the unit's list
REASONS = {
    "bw_rob": [
        "s_ar_* comes from bw_marb's choice among its queued reads (m_ar0_* and m_ar1_*), a",
        "priority, aging and bank pick over registered entries. A register at the port would",
        "add a cycle to the two from request to AR that the interface specification states",
        "(Throughput and latency) and would move the places behind AR that it names (Order of",
        "requests at a port), so the choice keeps half of the period and bw_rob the other half.",
    ],
}

REGISTER = re.compile(r"^\$(a|s|al)?(dff|dffe|sdff|sdffe|sdffce|adffe|aldff|aldffe|dffsr|dffsre)$")


def elaborate(file_list, top, json_path):
    """Write the design with its hierarchy kept, processes turned into cells."""
    script = (f"read_slang -f {file_list} --top {top} --keep-hierarchy; hierarchy -top {top}; "
              f"proc; opt_clean; write_json {json_path}")
    env = dict(os.environ, TMPDIR="/tmp")
    print(f"port_drivers: elaborating {top} from {file_list}", flush=True)
    subprocess.run(["yosys", "-q", "-p", script], check=True, env=env)


def main():
    parser = argparse.ArgumentParser(description="List the unit inputs that another unit drives from logic.")
    parser.add_argument("--list", default="syn/bw_gnn_macros.f")
    parser.add_argument("--top", default="bw_gnn")
    parser.add_argument("-o", "--output", type=Path, default=Path("syn/unit_inputs.sdc"))
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as folder:
        json_path = Path(folder) / "design.json"
        elaborate(args.list, args.top, json_path)
        print("port_drivers: reading the netlist", flush=True)
        modules = json.loads(json_path.read_text())["modules"]

    drivers_of = {}

    # Map each net bit of a module to what drives it
    def drivers(name):
        if name in drivers_of:
            return drivers_of[name]
        module = modules[name]
        table = {}
        for cell_name, cell in module["cells"].items():
            kind = cell["type"]
            if kind in modules:
                for port, info in modules[kind]["ports"].items():
                    if info["direction"] == "output":
                        for index, bit in enumerate(cell["connections"].get(port, [])):
                            table[bit] = ("module", kind, port, index, cell_name)
            else:
                for pin, direction in cell.get("port_directions", {}).items():
                    if direction == "output":
                        for index, bit in enumerate(cell["connections"][pin]):
                            table[bit] = ("cell", kind, pin, index, cell_name)
        inputs = {}
        for port, info in module["ports"].items():
            if info["direction"] == "input":
                for bit in info["bits"]:
                    inputs[bit] = port
        drivers_of[name] = (table, inputs)
        return drivers_of[name]

    # Classify an output bit of a module as register, reset, RAM or logic
    @lru_cache(maxsize=None)
    def output_kind(name, port, index):
        bit = modules[name]["ports"][port]["bits"][index]
        if isinstance(bit, str):
            return "register"
        table, inputs = drivers(name)
        if bit in inputs:
            return "reset" if inputs[bit] == "rst_n" else "logic"
        if bit not in table:
            return "logic"
        kind, cell_type, pin, pin_index, _ = table[bit]
        if kind == "module":
            return output_kind(cell_type, pin, pin_index)
        if REGISTER.match(cell_type):
            return "register"
        return "logic"

    # Find the inputs of every unit instance that a unit or the top drives from logic
    top = modules[args.top]
    table, top_inputs = drivers(args.top)
    logic_inputs = {}
    for instance, cell in sorted(top["cells"].items()):
        unit = cell["type"].split("$")[0]
        if cell["type"] not in modules:
            continue
        ports = logic_inputs.setdefault(unit, set())
        for port, info in modules[cell["type"]]["ports"].items():
            if info["direction"] != "input":
                continue
            for bit in cell["connections"].get(port, []):
                if isinstance(bit, str) or bit in top_inputs:
                    continue
                driver = table.get(bit)
                if driver is None or driver[0] == "cell" or \
                        output_kind(driver[1], driver[2], driver[3]) == "logic":
                    ports.add(port)
                    break

    # Write one list per unit
    lines = ["# Unit inputs that another unit drives from logic rather than straight from a flip-flop",
             f"# Generated by syn/port_drivers.py from {args.list}; run it again after a port changes", ""]
    for unit in sorted(logic_inputs):
        names = sorted(logic_inputs[unit])
        lines.extend(f"# {line}" for line in REASONS.get(unit, []))
        lines.append(f"set logic_inputs_{unit} {{")
        lines.extend(f"  {name}" for name in names)
        lines.append("}")
        print(f"port_drivers: {unit} has {len(names)} inputs driven from logic")
    args.output.write_text("\n".join(lines) + "\n")
    print(f"port_drivers: wrote {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
