# Weighted shares and victim slowdown on a fixed memory

import cocotb
from cocotb.triggers import ClockCycles

from graphs import uniform_degree
from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import gcn_int8
from test_targets import (FAIRNESS_QUANTUM, FAIRNESS_SPAN, FAIRNESS_WEIGHTS, FAIRNESS_WU_CAP,
                          SHARE_TOLERANCE, SLOWDOWN_LIMIT, _edges_fetched)

MEMORY_LATENCY = 170
SHARE_VERTICES = 1500
SHARE_DEGREE = 8
SHARE_LAYERS = 2
SHARE_LEAD = 4_000
DRIVER_READ_RATE = 8
DRIVER_READ_DEPTH = 512
VICTIM_VERTICES = 512
AGGRESSOR_VERTICES = 256
AGGRESSOR_LEAD = 3_000
SHARED_WAIT = 3.0


def fixed_memory(env, latency):
    for port in env.ports:
        port.set_timing(Timing(read_latency=(latency, latency), write_latency=(latency, latency)))


async def measure_shares(dut, seed, read_tb):
    """Post two layers on each of eight weighted contexts and count their rowidx fetched at the ports.

    A work unit's edges reach the ports as the first reads of its rowidx beats, so an edge
    counts when the first read that covers it is accepted. Returns (shares, targets).
    """
    env = Env(dut, seed=seed)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    await env.write_ok(regs.QUANTUM, FAIRNESS_QUANTUM)
    await env.write_ok(regs.WU_CAP, FAIRNESS_WU_CAP)

    # Lay out two layers per context
    contexts = []
    layers = []
    for ctx, weight in enumerate(FAIRNESS_WEIGHTS):
        context = env.context(ctx, stream=0xA00 + ctx, qos=0, weight=weight,
                              sizes=(1 << 18, 1 << 16, 1 << 16, 1 << 16))
        context.rd_tb = read_tb
        pair = []
        for layer in range(SHARE_LAYERS):
            layer_seed = seed + 16 * ctx + layer
            graph = uniform_degree(SHARE_VERTICES, SHARE_DEGREE, seed=layer_seed)
            pair.append(gcn_int8(env, context, SHARE_VERTICES, 16, 16, layer_seed, graph=graph,
                                 graph_align=128))
        contexts.append(context)
        layers.append(pair)
    for context in contexts:
        await env.open(context)

    # Ring every doorbell, then count over a fixed span
    env.recording = True
    for context, pair in zip(contexts, layers):
        await env.post(context, pair)
    start = env.cycle + SHARE_LEAD
    end = start + FAIRNESS_SPAN
    env.log.info("RD_TB %#010x: counting rowidx fetched from cycle %d to %d", read_tb, start, end)
    await ClockCycles(dut.clk, end - env.cycle)
    env.recording = False

    # Sum each context's edges over both layers
    edges = []
    for context, pair in zip(contexts, layers):
        edges.append(sum(_edges_fetched(env, context, desc, SHARE_VERTICES * SHARE_DEGREE,
                                        start, end) for desc in pair))
    done = [await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT)) for context in contexts]
    env.log.info("edges fetched per context: %s, DONE_COUNT %s", edges, done)
    total = sum(edges)
    assert total > 0, "no rowidx read in the counted span"
    weight_sum = sum(FAIRNESS_WEIGHTS)
    shares = [amount / total for amount in edges]
    targets = [weight / weight_sum for weight in FAIRNESS_WEIGHTS]
    for ctx, (share, target) in enumerate(zip(shares, targets)):
        env.log.info("context %d weight %d share %.4f target %.4f (%+.1f%%)", ctx,
                     FAIRNESS_WEIGHTS[ctx], share, target, 100 * (share - target) / target)

    # Every context must stay backlogged over the span
    idle = [ctx for ctx, count in enumerate(done) if count >= SHARE_LAYERS]
    assert not idle, f"contexts {idle} ran out of work before the span ended"
    env.finish()
    return shares, targets


def check_shares(shares, targets):
    worst = max(abs(share - target) / target for share, target in zip(shares, targets))
    problems = [f"context {ctx} share {share:.4f}, target {target:.4f} "
                f"({100 * (share - target) / target:+.1f}%)"
                for ctx, (share, target) in enumerate(zip(shares, targets))
                if abs(share - target) > SHARE_TOLERANCE * target]
    assert not problems, f"worst share error {100 * worst:.1f}%: " + "; ".join(problems)


@cocotb.test(timeout_time=cycles_ns(FAIRNESS_SPAN + 30_000), timeout_unit="ns")
async def test_shares_read_limited(dut):
    """Eight contexts read-limited as the driver opens them: edge shares within 5% of the weights."""
    shares, targets = await measure_shares(
        dut, 401, DRIVER_READ_RATE | DRIVER_READ_DEPTH << 16)
    check_shares(shares, targets)


@cocotb.test(timeout_time=cycles_ns(FAIRNESS_SPAN + 30_000), timeout_unit="ns")
async def test_shares_unlimited(dut):
    """Eight contexts with unlimited read buckets: edge shares within 5% of the weights."""
    shares, targets = await measure_shares(dut, 421, 0x02000000)
    check_shares(shares, targets)


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_victim_beside_wide_layers(dut):
    """A victim of weight 4 within 2.2 times its solo time beside two 1,024 to 1,024 layers."""
    env = Env(dut, seed=441)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    victim = env.context(1, stream=0xB01, qos=0, weight=4)
    aggressor = env.context(2, stream=0xB02, qos=0, weight=4,
                            sizes=(1 << 16, 1 << 19, 3 << 20, 3 << 19))
    graph = uniform_degree(VICTIM_VERTICES, 8, seed=441)
    solo = gcn_int8(env, victim, VICTIM_VERTICES, 64, 64, 441, graph=graph)
    again = gcn_int8(env, victim, VICTIM_VERTICES, 64, 64, 442, graph=graph)
    wide = [gcn_int8(env, aggressor, AGGRESSOR_VERTICES, 1024, 1024, 443 + layer,
                     graph=uniform_degree(AGGRESSOR_VERTICES, 2, seed=443 + layer))
            for layer in range(2)]
    await env.open(victim)
    await env.open(aggressor)

    # Time the victim alone
    start = env.cycle
    await env.post(victim, [solo])
    await env.wait_done(victim, 50_000)
    solo_cycles = env.cycle - start
    env.log.info("victim alone took %d cycles", solo_cycles)

    # Time it again with the aggressor posted first
    env.recording = True
    await env.post(aggressor, wide)
    await ClockCycles(dut.clk, AGGRESSOR_LEAD)
    start = env.cycle
    await env.post(victim, [again])
    limit = int(SHARED_WAIT * solo_cycles)
    shared_cycles = None
    try:
        await env.wait_done(victim, limit)
        shared_cycles = env.cycle - start
    except AssertionError as error:
        env.log.info("victim not done within %d cycles: %s", limit, error)
    env.recording = False
    aggressor_done = await env.read_ok(regs.ctx_reg(aggressor.ctx, regs.DONE_COUNT))
    aggressor_beats = sum(beats for cycle, _, user, _, beats in env.requests
                          if user == aggressor.stream and cycle >= start)
    env.log.info("aggressor DONE_COUNT %d and %d read beats while the victim ran",
                 aggressor_done, aggressor_beats)

    # The measure needs the aggressor busy, because its matrix streams all through its layers
    assert aggressor_beats and aggressor_done < 2, "the aggressor was not running beside the victim"
    assert shared_cycles is not None, (
        f"victim not done within {SHARED_WAIT} times its solo time of {solo_cycles} cycles")
    ratio = shared_cycles / solo_cycles
    env.log.info("victim beside the aggressor %d cycles, %.2f times solo (limit %.1f)",
                 shared_cycles, ratio, SLOWDOWN_LIMIT)
    await env.check_context(victim)
    env.finish()
    assert ratio <= SLOWDOWN_LIMIT, f"victim slowed {ratio:.2f} times, limit {SLOWDOWN_LIMIT}"
