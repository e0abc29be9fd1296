# Long top-level runs, outside CI

import cocotb

from graphs import citation_like
from model import regs

from env import Env, cycles_ns
from layers import gcn_int8
from test_features import LAYER_CYCLES as FEATURE_CYCLES, random_feature_mix
from test_stress import LAYER_CYCLES, random_mix
from test_release import EXAMPLE_DEPTH, EXAMPLE_RATE, layer_need, other_read_beats
from test_targets import measure_utilization
from test_top import _single_layer

LONG_CYCLES = 2_000_000
EXAMPLE_NV = 19_717
EXAMPLE_CYCLES = 4_000_000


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


@cocotb.test(timeout_time=cycles_ns(EXAMPLE_CYCLES + 50_000), timeout_unit="ns")
async def test_requirements_example(dut):
    """The requirements' own example: ctx_open(3, weight=4, qos=2, stream_id=0x103, rd_rate=8
    beats per 16 cycles, rd_burst=512) and its INT8 SUM_COEF layer of 19,717 vertices on a
    citation-like graph with self loops, flen 500 to 128 and ReLU, checked against the model."""
    env = Env(dut, seed=131)
    await env.start()
    await env.write_ok(regs.WU_CAP, 4096)
    sizes = (4 << 20, EXAMPLE_NV * 500 + (1 << 20), 1 << 20, EXAMPLE_NV * 128 + (1 << 20))
    context = env.context(3, stream=0x103, qos=2, weight=4, sizes=sizes)
    context.rd_tb = EXAMPLE_RATE | EXAMPLE_DEPTH << 16
    env.log.info("building the citation-like graph of %d vertices", EXAMPLE_NV)
    graph = citation_like(EXAMPLE_NV, 4.0, 131)
    env.log.info("graph has %d edges; placing the layer and running the model",
                 int(graph[0][-1]))
    desc = gcn_int8(env, context, EXAMPLE_NV, 500, 128, 131, graph=graph, act=regs.ACT_RELU)
    units, need = layer_need(desc, graph[0], 4096, EXAMPLE_DEPTH)
    beats = need + other_read_beats(desc)
    env.log.info("%d work units, %d beats of need and other reads, %d cycles at the rate",
                 units, beats, beats * 16 // EXAMPLE_RATE)
    await env.open(context)
    start = env.cycle
    await env.post(context, [desc])
    await env.wait_done(context, EXAMPLE_CYCLES)
    env.log.info("requirements example done in %d cycles", env.cycle - start)
    await env.check_context(context)
    env.finish()
