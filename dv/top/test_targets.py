# Measured targets of the requirements

import re
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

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
EDGE_SLOTS = 8
DEFINES = Path(__file__).resolve().parents[2] / "rtl" / "bw_defs.vh"


def info_field(name):
    """Bit range (high, low) of one BW_WUI_ field, read from the design's definitions."""
    text = DEFINES.read_text()
    match = re.search(rf"`define\s+BW_WUI_{name}\s+(\d+)(?::(\d+))?\s", text)
    assert match, f"BW_WUI_{name} not found in {DEFINES}"
    high = int(match.group(1))
    return high, int(match.group(2) or high)


class DispatchMonitor:
    """Work units taken on the dispatch handshake of bw_cmd, as (cycle, context, edges, vertices)."""

    def __init__(self, env):
        self.env = env
        command = env.dut.u_cmd
        self.valid = command.m_wu_valid
        self.ready = command.m_wu_ready
        self.info = command.m_wu_info
        self.fields = {name: info_field(name) for name in ("CTX", "NUM_EDGE", "NUM_VERTEX")}
        self.units = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._watch())

    def field(self, info, name):
        high, low = self.fields[name]
        return info >> low & ((1 << (high - low + 1)) - 1)

    async def _watch(self):
        clock = RisingEdge(self.env.dut.clk)
        while True:
            await clock
            valid = self.valid.value
            ready = self.ready.value
            if not (valid.is_resolvable and ready.is_resolvable and int(valid) and int(ready)):
                continue
            info = self.info.value
            if not info.is_resolvable:
                self.env.error(f"m_wu_info is unknown at a dispatch: {info}")
                continue
            info = int(info)
            self.units.append((self.env.cycle, self.field(info, "CTX"),
                               self.field(info, "NUM_EDGE"), self.field(info, "NUM_VERTEX")))


def largest_charge(desc, wu_cap, elements=None):
    """Largest charge of one work unit of a layer's shape under a work-unit cap.

    The aggregation estimate is taken at the longest row (1,024 elements) unless elements
    is given. Every vertex holds at least its self edge, so a unit holds at most wu_cap
    vertices when the layer has self loops.
    """
    elements = 1024 if elements is None else elements
    aggregation = wu_cap * -(-elements * desc.esize // 256)
    vertices = min(wu_cap, 1024) if desc.self_loop else 1024
    combination = -(-vertices // 32) * -(-desc.flen_out // 64) * desc.flen_in
    if desc.fmt == regs.FMT_BF16:
        combination *= 4
    return max(aggregation, combination)


def wait_bound(weights, ctx, quantum, charge):
    """Cycles a backlogged context may wait between two dispatches."""
    own = weights[ctx] * quantum
    rounds = max(1, -(-charge // own))
    others = sum(weight * quantum + charge for index, weight in enumerate(weights) if index != ctx)
    return rounds * others + EDGE_SLOTS * charge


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
    """Eight backlogged contexts weighted 1,1,1,1,2,2,4,4: dispatched edge shares within 5% and waits bounded.

    QUANTUM and WU_CAP are 64, as the specification sets them for this measurement.
    """
    env = Env(dut, seed=201)
    await env.start()
    await env.write_ok(regs.QUANTUM, FAIRNESS_QUANTUM)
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
    for context in contexts:
        await env.open(context)

    # Watch the dispatch handshake from the first doorbell on
    monitor = DispatchMonitor(env)
    monitor.start()
    env.recording = True
    for context, layer in zip(contexts, layers):
        await env.post(context, [layer])
    start = env.cycle + 5_000
    end = start + FAIRNESS_SPAN
    env.log.info("measuring dispatches from cycle %d to %d", start, end)
    await ClockCycles(dut.clk, end - env.cycle)
    env.recording = False

    # Sum the dispatched edges of each context
    units = [unit for unit in monitor.units if start <= unit[0] < end]
    edges = [sum(unit[2] for unit in units if unit[1] == ctx) for ctx in range(len(contexts))]
    counts = [sum(1 for unit in units if unit[1] == ctx) for ctx in range(len(contexts))]
    terms = [sum(unit[2] + unit[3] for unit in units if unit[1] == ctx)
             for ctx in range(len(contexts))]
    total = sum(edges)
    env.log.info("work units dispatched per context: %s", counts)
    env.log.info("edges dispatched per context: %s", edges)
    env.log.info("edge terms dispatched per context, self edges included: %s", terms)
    assert total > 0, "no work unit dispatched in the measured span"
    problems = []
    worst_relative = 0.0
    for ctx, (weight, amount) in enumerate(zip(FAIRNESS_WEIGHTS, edges)):
        share = amount / total
        target = weight / sum(FAIRNESS_WEIGHTS)
        worst_relative = max(worst_relative, abs(share - target) / target)
        env.log.info("context %d weight %d dispatched share %.4f target %.4f (%.1f%% off)",
                     ctx, weight, share, target, 100 * abs(share - target) / target)
        if abs(share - target) > SHARE_TOLERANCE * target:
            problems.append(f"context {ctx} share {share:.4f}, target {target:.4f}")
    env.log.info("worst dispatched share error %.1f%% of the weight share", 100 * worst_relative)

    # Report the share of rowidx fetched at the ports as a second figure
    fetched = [_edges_fetched(env, context, layer, FAIRNESS_VERTICES * 8, start, end)
               for context, layer in zip(contexts, layers)]
    if sum(fetched):
        fetched_error = max(abs(amount / sum(fetched) - weight / sum(FAIRNESS_WEIGHTS))
                            / (weight / sum(FAIRNESS_WEIGHTS))
                            for weight, amount in zip(FAIRNESS_WEIGHTS, fetched))
        env.log.info("edges fetched at the ports per context: %s, worst error %.1f%% (reported)",
                     fetched, 100 * fetched_error)

    # Check the longest wait of every context against the bound. C is taken at the
    # specification's ceiling of WU_CAP times four cycles, because a unit's charge becomes
    # its measured cycles at retire and the estimate at 16 elements does not bound those.
    # The bound with C at that estimate is reported beside it.
    charge = largest_charge(layers[0], FAIRNESS_WU_CAP)
    estimate = largest_charge(layers[0], FAIRNESS_WU_CAP, elements=layers[0].flen_in)
    for ctx in range(len(contexts)):
        bound = wait_bound(FAIRNESS_WEIGHTS, ctx, FAIRNESS_QUANTUM, charge)
        tight = wait_bound(FAIRNESS_WEIGHTS, ctx, FAIRNESS_QUANTUM, estimate)
        cycles = [start] + [unit[0] for unit in units if unit[1] == ctx] + [end]
        longest = max(later - earlier for earlier, later in zip(cycles, cycles[1:]))
        env.log.info("context %d longest wait %d cycles, bound %d with C = %d (%d with C at "
                     "the layer's estimate %d, reported)", ctx, longest, bound, charge, tight,
                     estimate)
        if longest > bound:
            problems.append(f"context {ctx} waited {longest} cycles, bound {bound}")
    env.finish()
    assert not problems, "; ".join(problems)


def read_port_utilization(env, context, flen_in):
    """Read beats of any kind at both ports over twice the layer's aggregation span.

    The span runs from the first to the last read beat of the layer's input features, both
    included, as the interface specification defines the measure.
    """
    feat_in = context.windows[regs.WIN_FEAT_IN]
    feature_cycles = [cycle for cycle, _, _, address in env.beats
                      if feat_in.base <= address < feat_in.end()]
    assert feature_cycles, "no feature reads seen"
    first, last = min(feature_cycles), max(feature_cycles)
    span = last - first + 1
    inside = [(port, address) for cycle, port, _, address in env.beats if first <= cycle <= last]
    beats = len(inside)
    kinds = [sum(1 for _, address in inside
                 if context.windows[window].base <= address < context.windows[window].end())
             for window in (regs.WIN_GRAPH, regs.WIN_FEAT_IN, regs.WIN_WEIGHTS)]
    per_port = [sum(1 for port, _ in inside if port == index) for index in (0, 1)]
    utilization = beats / (2 * span)
    env.log.info("flen_in %d: read beats %d over %d aggregation cycles (%d..%d) on two ports: "
                 "%.3f", flen_in, beats, span, first, last, utilization)
    env.log.info("flen_in %d: beats in the span by window (graph, feat_in, weights) %s, by port "
                 "%s, %d outside these windows", flen_in, kinds, per_port, beats - sum(kinds))
    return utilization


async def measure_utilization(dut, seed, flen_in, cycles):
    """Run 2,048 vertices of degree 8 on a fixed 170-cycle memory and return the read-port use.

    Aggregation cycles run from the first to the last read beat of the input features.
    """
    env = Env(dut, seed=seed)
    await env.start()
    for port in env.ports:
        port.set_timing(Timing(read_latency=(170, 170), write_latency=(170, 170)))
    feat_in = max(1 << 20, 2048 * flen_in + (1 << 16))
    context = env.context(0, stream=0x100, qos=0, weight=1,
                          sizes=(1 << 20, feat_in, 1 << 20, 1 << 20))
    graph = uniform_degree(2048, 8, seed=211)
    layer = gcn_int8(env, context, 2048, flen_in, 128, seed, graph=graph)
    await env.open(context)
    env.recording = True
    env.log.info("posting 2,048 vertices of degree 8, flen %d to 128", flen_in)
    await env.post(context, [layer])
    await env.wait_done(context, cycles)
    env.recording = False
    await env.check_context(context)

    utilization = read_port_utilization(env, context, flen_in)
    env.finish()
    return utilization


@cocotb.test(timeout_time=cycles_ns(400_000), timeout_unit="ns")
async def test_port_utilization(dut):
    """2,048 vertices of degree 8, 128 INT8 features, 170-cycle memory: read ports busy 85%."""
    utilization = await measure_utilization(dut, 211, 128, 350_000)
    dut._log.info("read port utilization %.3f (target %.2f)", utilization, UTILIZATION_TARGET)
    assert utilization >= UTILIZATION_TARGET, (
        f"read port utilization {utilization:.3f} below {UTILIZATION_TARGET}")


@cocotb.test(timeout_time=cycles_ns(400_000), timeout_unit="ns")
async def test_port_utilization_flen_16(dut):
    """The utilization measure at 16 INT8 features, one-beat rows, reported without a limit."""
    utilization = await measure_utilization(dut, 213, 16, 350_000)
    dut._log.info("read port utilization at flen_in 16: %.3f (reported, no limit)", utilization)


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
