# Measured targets of the requirements

import cocotb

from graphs import uniform_degree
from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import gcn_int8, powerlaw_int8

FAIRNESS_WEIGHTS = (1, 1, 1, 1, 2, 2, 4, 4)
FAIRNESS_SPAN = 40_000
FAIRNESS_VERTICES = 8192
FAIRNESS_WU_CAP = 64
FAIRNESS_QUANTUM = 64
SHARE_TOLERANCE = 0.05
UTILIZATION_TARGET = 0.85
SLOWDOWN_LIMIT = 2.2


def _edges_fetched(env, context, desc, edges, first_cycle, last_cycle):
    """Edges whose rowidx entries a context first read between two cycles.

    A context fetches its rowidx array in ascending order, so an edge counts once, when
    the first read that covers it is issued. Beats shared by two work units count once.
    """
    start = context.bus(regs.WIN_GRAPH, desc.rowidx)
    end = start + 4 * edges
    covered = 0
    counted = 0
    for cycle, _, user, address, beats in env.requests:
        if user != context.stream or not start <= address < end:
            continue
        high = min(edges, (address + 64 * beats - start + 3) // 4)
        if high > covered:
            if first_cycle <= cycle < last_cycle:
                counted += high - max(covered, (address - start) // 4)
            covered = high
    return counted


@cocotb.test(timeout_time=cycles_ns(FAIRNESS_SPAN + 80_000), timeout_unit="ns")
async def test_fairness_share(dut):
    """Eight backlogged contexts weighted 1,1,1,1,2,2,4,4: edge shares within 5% over 40,000 cycles.

    QUANTUM is 64, so one round of credit is 1,024 cycles against the window.

    The share is measured at the ports as the edges whose rowidx entries each context
    fetches, which stands in for dispatched edges.
    """
    env = Env(dut, seed=201)
    await env.start()
    await env.write_ok(regs.QUANTUM, FAIRNESS_QUANTUM)

    # Keep each work unit's charge small against WEIGHT * QUANTUM, as the share bound needs
    await env.write_ok(regs.WU_CAP, FAIRNESS_WU_CAP)
    contexts = []
    layers = []
    for ctx, weight in enumerate(FAIRNESS_WEIGHTS):
        context = env.context(ctx, stream=0x700 + ctx, qos=0, weight=weight,
                              sizes=(1 << 20, 1 << 18, 1 << 16, 1 << 18))
        graph = uniform_degree(FAIRNESS_VERTICES, 8, seed=201 + ctx)
        # Align the graph arrays to 128 bytes so no read of coef also covers rowidx
        layers.append(gcn_int8(env, context, FAIRNESS_VERTICES, 16, 16, 201 + ctx, graph=graph,
                               graph_align=128))
        contexts.append(context)
    for context, layer in zip(contexts, layers):
        await env.open(context)
    env.recording = True
    for context, layer in zip(contexts, layers):
        await env.post(context, [layer])
    start = env.cycle + 5_000
    await cocotb.triggers.ClockCycles(dut.clk, 5_000 + FAIRNESS_SPAN)
    env.recording = False

    reads = [_edges_fetched(env, context, layer, FAIRNESS_VERTICES * 8, start,
                            start + FAIRNESS_SPAN)
             for context, layer in zip(contexts, layers)]
    total = sum(reads)
    env.log.info("edges fetched per context over %d cycles: %s", FAIRNESS_SPAN, reads)
    assert total > 0, "no edge reads in the measured span"
    problems = []
    worst_relative = 0.0
    worst_absolute = 0.0
    for ctx, (weight, amount) in enumerate(zip(FAIRNESS_WEIGHTS, reads)):
        share = amount / total
        target = weight / sum(FAIRNESS_WEIGHTS)
        worst_relative = max(worst_relative, abs(share - target) / target)
        worst_absolute = max(worst_absolute, abs(share - target))
        env.log.info("context %d weight %d share %.4f target %.4f", ctx, weight, share, target)
        if abs(share - target) > SHARE_TOLERANCE * target:
            problems.append(f"context {ctx} share {share:.4f}, target {target:.4f}")
    env.log.info("worst share error %.1f%% of the weight share, %.2f%% of the total",
                 100 * worst_relative, 100 * worst_absolute)
    env.finish()
    assert not problems, "; ".join(problems)


@cocotb.test(timeout_time=cycles_ns(400_000), timeout_unit="ns")
async def test_port_utilization(dut):
    """2,048 vertices of degree 8, 128 INT8 features, 170-cycle memory: read ports busy 85%.

    Aggregation cycles are taken as the span from the first to the last feature read.
    """
    env = Env(dut, seed=211)
    await env.start()
    for port in env.ports:
        port.set_timing(Timing(read_latency=(170, 170), write_latency=(170, 170)))
    context = env.context(0, stream=0x100, qos=0, weight=1)
    graph = uniform_degree(2048, 8, seed=211)
    layer = gcn_int8(env, context, 2048, 128, 128, 211, graph=graph)
    await env.open(context)
    env.recording = True
    await env.post(context, [layer])
    await env.wait_done(context, 350_000)
    env.recording = False
    await env.check_context(context)

    feat_in = context.windows[regs.WIN_FEAT_IN]
    feature_cycles = [cycle for cycle, _, _, address in env.beats
                      if feat_in.base <= address < feat_in.end()]
    assert feature_cycles, "no feature reads seen"
    first, last = min(feature_cycles), max(feature_cycles)
    span = last - first + 1
    beats = sum(1 for cycle, _, _, _ in env.beats if first <= cycle <= last)
    utilization = beats / (2 * span)
    env.log.info("read beats %d over %d aggregation cycles on two ports: %.3f (target %.2f)",
                 beats, span, utilization, UTILIZATION_TARGET)
    env.finish()
    assert utilization >= UTILIZATION_TARGET, (
        f"read port utilization {utilization:.3f} below {UTILIZATION_TARGET}")


@cocotb.test(timeout_time=cycles_ns(600_000), timeout_unit="ns")
async def test_victim_slowdown(dut):
    """A victim with half the weight finishes within 2.2 times its solo time next to a hub aggressor."""
    env = Env(dut, seed=221)
    await env.start()
    victim = env.context(1, stream=0x801, qos=0, weight=4)
    aggressor = env.context(2, stream=0x802, qos=0, weight=4)
    solo = gcn_int8(env, victim, 400, 128, 64, 221)
    again = gcn_int8(env, victim, 400, 128, 64, 222)
    attack = powerlaw_int8(env, aggressor, 2000, 128, 64, 223, hubs=4, hub_degree=6000)
    await env.open(victim)
    await env.open(aggressor)

    # Time the victim alone
    start = env.cycle
    await env.post(victim, [solo])
    await env.wait_done(victim, 200_000)
    solo_cycles = env.cycle - start

    # Time the victim with the aggressor started first
    await env.post(aggressor, [attack])
    await cocotb.triggers.ClockCycles(dut.clk, 500)
    start = env.cycle
    await env.post(victim, [again])
    await env.wait_done(victim, 300_000)
    shared_cycles = env.cycle - start
    ratio = shared_cycles / solo_cycles
    env.log.info("victim solo %d cycles, with aggressor %d cycles, ratio %.2f (limit %.1f)",
                 solo_cycles, shared_cycles, ratio, SLOWDOWN_LIMIT)
    await env.check_context(victim)
    env.finish()
    assert ratio <= SLOWDOWN_LIMIT, f"victim slowed {ratio:.2f} times"
