# Top-level test from a random initial state

import cocotb

from env import cycles_ns
from test_top import LAYER_CYCLES, _single_layer


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_gcn_int8_random_start(dut):
    """One INT8 GCN layer after reset from a random two-state start."""
    await _single_layer(dut, 111, [(128, 128)])
