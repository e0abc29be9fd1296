#!/usr/bin/env python3
"""Interface netlist of a synthesized unit"""

import argparse
import gzip
import re
import sys
from collections import defaultdict

CELL = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def read_libraries(paths):
    """Return the output pins of each library cell and the cells that take a clock."""
    outputs = defaultdict(set)
    clocked = set()
    for path in paths:
        cell = None
        pin = None
        depth = 0
        with open_text(path) as source:
            for line in source:
                text = line.strip()
                match = re.match(r"^cell\s*\(\s*\"?([^\")]+)\"?\s*\)", text)
                if match and depth == 1:
                    cell = match.group(1)
                match = re.match(r"^(pin|bus)\s*\(\s*\"?([^\")]+)\"?\s*\)", text)
                if match and cell and depth == 2:
                    pin = match.group(2)
                if cell and pin and re.match(r"^direction\s*:\s*\"?output\"?\s*;", text):
                    outputs[cell].add(pin)
                if cell and re.match(r"^clock\s*:\s*\"?true\"?\s*;", text):
                    clocked.add(cell)
                depth += text.count("{") - text.count("}")
                if depth < 3:
                    pin = None
                if depth < 2:
                    cell = None
    return outputs, clocked


def split_nets(expression):
    text = expression.strip()
    if text.startswith("{"):
        return [net.strip() for net in text[1:-1].split(",")]
    return [text] if text else []


def base_name(net):
    """Name of the declared wire or port that holds a net bit."""
    if net.startswith("\\"):
        return net
    return net.split("[")[0]


def net_text(net):
    """A net as it is written in a connection; an escaped name ends with a space."""
    return net + " " if net.startswith("\\") else net


def main():
    parser = argparse.ArgumentParser(description="Keep the logic between the ports and the first registers.")
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--lib", action="append", required=True, help="Liberty file, once each")
    parser.add_argument("--skip", action="append", default=[], help="input not followed, such as the clock")
    args = parser.parse_args()

    outputs, clocked = read_libraries(args.lib)
    print(f"interface: {len(outputs)} library cells, {len(clocked)} with a clock", flush=True)

    # Read the header, the port declarations and the cells
    header = []
    inputs = []
    output_ports = []
    cells = []
    wire_lines = {}
    with open(args.netlist) as source:
        lines = iter(source)
        for line in lines:
            if line.startswith("/*"):
                continue
            header.append(line)
            if line.rstrip().endswith(");"):
                break
        for line in lines:
            text = line.strip()
            match = re.match(r"^(input|output|inout) (?:\[(\d+):(\d+)\] )?(\S+);$", text)
            if match:
                header.append(line)
                kind, high, low, name = match.groups()
                bits = [name] if high is None else \
                    [f"{name}[{index}]" for index in range(min(int(high), int(low)), max(int(high), int(low)) + 1)]
                (inputs if kind == "input" else output_ports).extend(bits)
                continue
            if text.startswith("wire "):
                match = re.match(r"^wire (?:\[\d+:\d+\] )?(\S+)\s*;$", text)
                if not match:
                    raise SystemExit(f"interface: unparsed wire in {args.netlist}: {text[:120]}")
                wire_lines[match.group(1)] = line
                continue
            if not text:
                continue
            if text == "endmodule":
                break
            match = CELL.match(line.rstrip("\n"))
            if not match:
                raise SystemExit(f"interface: unparsed line in {args.netlist}: {text[:120]}")
            kind, name = match.group(1), match.group(2)
            pins = []
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                pin_match = PIN.match(pin_line.rstrip("\n"))
                if not pin_match:
                    raise SystemExit(f"interface: unparsed pin in {args.netlist}: {pin_line.strip()[:120]}")
                pins.append((pin_match.group(1), split_nets(pin_match.group(2))))
            cells.append((kind, name, pins))
    print(f"interface: {len(cells)} cells, {len(inputs)} input and {len(output_ports)} output bits", flush=True)

    # Index the drivers and readers of every net
    driver = {}
    readers = defaultdict(list)
    for index, (kind, _, pins) in enumerate(cells):
        if kind not in outputs:
            raise SystemExit(f"interface: no library describes the cell {kind}")
        for pin, nets in pins:
            for net in nets:
                if pin in outputs[kind]:
                    driver[net] = index
                else:
                    readers[net].append(index)

    # Follow the inputs forward and the outputs backward, up to and including the registers
    kept = set()
    stack = [net for net in inputs if net.split("[")[0] not in args.skip]
    seen = set(stack)
    while stack:
        net = stack.pop()
        for index in readers.get(net, ()):
            if index in kept:
                continue
            kept.add(index)
            kind, _, pins = cells[index]
            if kind in clocked:
                continue
            for pin, nets in pins:
                if pin in outputs[kind]:
                    for out in nets:
                        if out not in seen:
                            seen.add(out)
                            stack.append(out)
    stack = list(output_ports)
    seen = set(stack)
    while stack:
        net = stack.pop()
        index = driver.get(net)
        if index is None:
            continue
        if index in kept and cells[index][0] in clocked:
            continue
        kept.add(index)
        kind, _, pins = cells[index]
        if kind in clocked:
            continue
        for pin, nets in pins:
            if pin not in outputs[kind]:
                for source_net in nets:
                    if source_net not in seen:
                        seen.add(source_net)
                        stack.append(source_net)

    # Keep every reader of a net that the kept cells drive, so that each such net keeps its load
    driven = set(net for net in inputs)
    for index in kept:
        kind, _, pins = cells[index]
        for pin, nets in pins:
            if pin in outputs[kind]:
                driven.update(nets)
    loads = set()
    for net in driven:
        for index in readers.get(net, ()):
            if index not in kept:
                loads.add(index)
    print(f"interface: {len(kept)} cells on paths to or from ports, {len(loads)} more as loads", flush=True)

    # Write the cells kept, the loads with their outputs open
    wires = set()
    body = []
    for index in sorted(kept | loads):
        kind, name, pins = cells[index]
        load_only = index in loads
        body.append(f"  {kind} {name} (\n")
        parts = []
        for pin, nets in pins:
            if load_only and pin in outputs[kind]:
                parts.append(f"    .{pin}()")
                continue
            wires.update(base_name(net) for net in nets if "'" not in net)
            text = net_text(nets[0]) if len(nets) == 1 else "{ " + ", ".join(net_text(net) for net in nets) + " }"
            parts.append(f"    .{pin}({text})")
        body.append(",\n".join(parts) + "\n  );\n")
    ports = {base_name(net) for net in inputs + output_ports}
    with open(args.output, "w") as sink:
        sink.write("".join(header))
        for base in sorted(wires - ports):
            if base not in wire_lines:
                raise SystemExit(f"interface: {base} is connected but not declared")
            sink.write(wire_lines[base])
        sink.write("".join(body))
        sink.write("endmodule\n")
    print(f"interface: wrote {args.output}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
