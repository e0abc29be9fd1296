"""Netlist reset check"""

import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

RESET_CYCLES = 16
IDLE_CYCLES = 16
CONTROL_SUFFIXES = ("valid", "ready", "idle", "irq")


def read_ports(netlist, top):
    """Return (inputs, outputs) of the top module of a netlist."""
    text = Path(netlist).read_text()
    start = re.search(rf"^module {re.escape(top)}\b", text, re.M)
    assert start, f"module {top} not found in {netlist}"
    end = text.index("endmodule", start.start())
    body = text[start.start():end]
    inputs, outputs = [], []
    for direction, names in re.findall(r"^\s*(input|output)\s+(?:\[[^\]]*\]\s*)?([^;]+);", body, re.M):
        for name in names.split(","):
            (inputs if direction == "input" else outputs).append(name.strip())
    assert inputs and outputs, f"no ports read from {netlist}"
    return inputs, outputs


def control_outputs(outputs, extra):
    return [name for name in outputs if name.endswith(CONTROL_SUFFIXES) or name in extra]


def unknown_bits(handle):
    value = handle.value
    return sum(1 for bit in str(value) if bit not in "01")


@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output is known once reset has been held and released."""
    top = cocotb.top._name
    netlist = cocotb.plusargs["netlist"]
    extra = cocotb.plusargs.get("control", "").split(",") if "control" in cocotb.plusargs else []
    inputs, outputs = read_ports(netlist, top)
    controls = control_outputs(outputs, extra)
    missing = [name for name in extra if name and name not in outputs]
    assert not missing, f"control outputs named but not ports of {top}: {missing}"
    assert controls, f"no control outputs found on {top}"
    dut._log.info("%s: %d inputs, %d outputs, %d of them control", top, len(inputs), len(outputs),
                  len(controls))

    # Drive every input low and hold reset
    for name in inputs:
        if name != "clk":
            getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)

    # Check control outputs at the end of reset and while idle after it
    failures = {}
    await FallingEdge(dut.clk)
    for cycle in range(IDLE_CYCLES + 1):
        if cycle == 1:
            dut.rst_n.value = 1
        for name in controls:
            count = unknown_bits(getattr(dut, name))
            if count:
                failures.setdefault(name, (cycle, count))
        await FallingEdge(dut.clk)
    data_unknown = [name for name in outputs if name not in controls and unknown_bits(getattr(dut, name))]
    dut._log.info("%s: data outputs still unknown after reset: %s", top, data_unknown or "none")
    for name, (cycle, count) in failures.items():
        dut._log.error("%s: %d unknown bits, first at cycle %d after reset", name, count, cycle)
    assert not failures, f"{len(failures)} control outputs unknown after reset: {sorted(failures)}"
