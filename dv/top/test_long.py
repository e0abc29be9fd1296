# Long top-level runs, outside CI

import cocotb

from env import cycles_ns
from test_features import LAYER_CYCLES as FEATURE_CYCLES, random_feature_mix
from test_stress import LAYER_CYCLES, random_mix
from test_targets import measure_utilization
from test_top import _single_layer

LONG_CYCLES = 2_000_000


@cocotb.test(timeout_time=cycles_ns(LONG_CYCLES + 50_000), timeout_unit="ns")
async def test_gcn_int8_citation_full(dut):
    """INT8 GCN layer, flen 500 to 128, on a citation-like graph of 2,708 vertices."""
    await _single_layer(dut, 121, [(500, 128)], nv=2708, cycles=LONG_CYCLES)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES + 20_000), timeout_unit="ns")
@cocotb.parametrize(seed=list(range(402, 410)))
async def test_random_mix_seeds(dut, seed):
    """More random mixes of four contexts, one test per seed."""
    await random_mix(dut, seed)


@cocotb.test(timeout_time=cycles_ns(4 * FEATURE_CYCLES), timeout_unit="ns")
@cocotb.parametrize(seed=list(range(502, 506)))
async def test_random_feature_mix_seeds(dut, seed):
    """More random mixes of every layer kind and format, with a fault and an abort."""
    await random_feature_mix(dut, seed)


@cocotb.test(timeout_time=cycles_ns(600_000), timeout_unit="ns")
async def test_port_utilization_flen_500(dut):
    """The read-port utilization measure at 500 INT8 features, reported without a limit."""
    utilization = await measure_utilization(dut, 212, 500, 550_000)
    dut._log.info("read port utilization at flen_in 500: %.3f (reported, no limit)", utilization)
