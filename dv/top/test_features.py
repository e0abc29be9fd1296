# Top-level tests of BF16, sampling, GIN chains and readout

import cocotb

from model import regs

from env import Env, cycles_ns
from layers import bf16_layer, gin_chain_int8, readout_int8, sampled_mean_int8

LAYER_CYCLES = 60_000


async def _run(dut, seed, build, ctx=2, cycles=LAYER_CYCLES):
    env = Env(dut, seed=seed)
    await env.start()
    context = env.context(ctx, stream=0x900 + ctx, qos=1, weight=2)
    descs = build(env, context)
    await env.open(context)
    env.log.info("posting %d descriptors", len(descs))
    await env.post(context, descs)
    await env.wait_done(context, cycles)
    await env.check_context(context)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_bf16_gcn(dut):
    """BF16 SUM_COEF layer with self coefficients and ReLU, flen 128 to 64."""
    await _run(dut, 301, lambda env, ctx: [bf16_layer(env, ctx, 200, 128, 64, 301)])


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_bf16_max_specials(dut):
    """BF16 MAX with NaN, infinities, negative zeros and an all-negative column."""
    await _run(dut, 302, lambda env, ctx: [bf16_layer(env, ctx, 200, 64, 32, 302,
                                                      agg=regs.AGG_MAX, specials=True)])


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_gin_chain(dut):
    """GIN pair: SUM with a 1.1 self weight over flen 602, chained into a 128 to 64 MLP."""
    await _run(dut, 303, lambda env, ctx: gin_chain_int8(env, ctx, 150, 602, 128, 64, 303))


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_readout_sum(dut):
    """INT8 layer over a batch of small graphs with a SUM readout of one graph."""
    await _run(dut, 304, lambda env, ctx: [readout_int8(env, ctx, 304, regs.RO_SUM)])


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_readout_mean_max(dut):
    """MEAN and then MAX readout on one context."""
    def build(env, ctx):
        return [readout_int8(env, ctx, 305, regs.RO_MEAN), readout_int8(env, ctx, 306, regs.RO_MAX)]
    await _run(dut, 305, build, cycles=2 * LAYER_CYCLES)


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_sampled_mean(dut):
    """GraphSage MEAN over 8 sample slots with empty slots and a vertex with none."""
    await _run(dut, 307, lambda env, ctx: [sampled_mean_int8(env, ctx, 200, 8, 64, 32, 307)])
