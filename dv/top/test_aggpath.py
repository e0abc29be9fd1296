# Aggregation path at the top level

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, ValueChange

from graphs import to_csc, uniform_degree
from model import regs
from model.desc import Descriptor
from model.layer import Graph, aggregate_int8

from env import Env, cycles_ns
from layers import bf16_layer, out_scale
from port_trace import RequestTrace, TileTrace, WriteTrace, request_class
from test_isolation import SLOWDOWN_LIMIT, token_bucket
from test_split import _check_all, _finish, _post_in_combination, _shared, mode_switches

LAYER_CYCLES = 40_000

# Aggregations of the sweeps, each with its self loop setting
SWEEP_AGGS = ((regs.AGG_SUM, 0), (regs.AGG_SUM_COEF, 1), (regs.AGG_MEAN, 1), (regs.AGG_MAX, 0))
AGG_NAMES = {regs.AGG_SUM: "SUM", regs.AGG_SUM_COEF: "SUM_COEF", regs.AGG_MEAN: "MEAN",
             regs.AGG_MAX: "MAX", regs.AGG_MIN: "MIN"}

# INT8 combination rate of the interface specification, in MACs per cycle
INT8_MACS = 2048


# Graphs

def short_run_graph(nv, seed, empty=0.05):
    """Destinations take one to three in-edges from distinct rows drawn over all of nv.

    A share of empty columns, and one in ten with four to six in-edges, sit between the
    short runs.
    """
    rng = np.random.default_rng(seed)
    degrees = rng.integers(1, 4, nv)
    pick = rng.random(nv)
    degrees[pick < empty] = 0
    degrees[pick > 0.9] = rng.integers(4, 7, int((pick > 0.9).sum()))
    sources = [rng.choice(nv, size=int(degree), replace=False) for degree in degrees]
    destinations = [np.full(int(degree), vertex) for vertex, degree in enumerate(degrees)]
    return to_csc(np.concatenate(sources), np.concatenate(destinations), nv)


def sparse_hub_graph(nv, columns, degree, hub, hub_degree, seed):
    """Columns 0 .. columns - 1 take degree in-edges from rows spread over nv, and vertex hub
    takes hub_degree; every other column is empty."""
    rng = np.random.default_rng(seed)
    sources = [rng.choice(nv, size=degree, replace=False) for _ in range(columns)]
    destinations = [np.full(degree, vertex) for vertex in range(columns)]
    sources.append(rng.choice(nv, size=hub_degree, replace=False))
    destinations.append(np.full(hub_degree, hub))
    return to_csc(np.concatenate(sources), np.concatenate(destinations), nv)


# Layers

def int8_layer(env, context, graph, flen_in, flen_out, seed, agg, self_loop):
    """Place an INT8 layer with random Q1.15 coefficients of both signs."""
    rng = np.random.default_rng(seed)
    colptr, rowidx = graph
    nv = len(colptr) - 1
    coef = rng.integers(-32768, 32768, len(rowidx)).astype(np.int16).view(np.uint16)
    selfcoef = rng.integers(-32768, 32768, nv).astype(np.int16).view(np.uint16)
    features = rng.integers(-128, 128, size=(nv, flen_in)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(flen_in, flen_out)).astype(np.int8)
    bias = rng.integers(-20000, 20000, size=flen_out).astype("<i4")
    shift = 16 if agg in (regs.AGG_SUM, regs.AGG_SUM_COEF) else 15
    desc = Descriptor(agg=agg, self_loop=self_loop, nv=nv, flen_in=flen_in, flen_out=flen_out,
                      agg_mult=1, agg_shift=shift, act=regs.ACT_RELU,
                      self_weight=int(1.25 * (1 << 14)))
    h = aggregate_int8(desc, Graph(nv, colptr, rowidx, coef=coef, selfcoef=selfcoef), features)
    desc.out_mult, desc.out_shift = out_scale(h, weights)
    with_coef = agg == regs.AGG_SUM_COEF
    return env.layer(context, desc, colptr=colptr, rowidx=rowidx,
                     coef=coef if with_coef else None,
                     selfcoef=selfcoef if with_coef and self_loop else None,
                     features=features, weights=weights, bias=bias)


def window_height(flen_in, esize=1):
    """Rows per shard window: N / 2 for the input-buffer slot geometry of the row length."""
    length = flen_in * esize
    beats = -(-length // 64)
    stride = beats if length % 64 == 0 else beats + 1
    slots = 1
    while slots * 2 * stride <= 8192 and slots * 2 <= 4096:
        slots *= 2
    return slots // 2


# Environment

async def _start(dut, seed, quantum, wu_cap):
    env = Env(dut, seed=seed)
    await env.start()
    await env.write_ok(regs.QUANTUM, quantum)
    await env.write_ok(regs.WU_CAP, wu_cap)
    env.log.info("QUANTUM %d, WU_CAP %d", quantum, wu_cap)
    return env, TileTrace(env), WriteTrace(env)


async def _wait_clean(env, context, cycles):
    """Wait for the context's layers like Env.wait_done, but stop at the first port check error."""
    deadline = env.cycle + cycles
    base = regs.ctx_reg(context.ctx, 0)
    while True:
        done = await env.read_ok(base + regs.DONE_COUNT)
        fault = await env.read_ok(base + regs.FAULT)
        if done >= context.expected_done or fault:
            env.log.info("context %d: DONE_COUNT %d, FAULT %#x at cycle %d", context.ctx, done,
                         fault, env.cycle)
            return
        assert not env.errors, (f"port check error before context {context.ctx} completed: "
                                f"{env.errors[0]}")
        assert env.cycle < deadline, (f"watchdog: context {context.ctx} has DONE_COUNT {done} "
                                      f"of {context.expected_done} after {cycles} cycles")
        await First(ValueChange(env.dut.irq), ClockCycles(env.dut.clk, 200))


async def _run_rings(env, writes, rings, cycles, fail_fast=False):
    """Open each context, post its ring of layers at once, wait for all, and check them."""
    for context, descs in rings:
        await env.open(context)
    for context, descs in rings:
        await env.post(context, descs)
    for context, descs in rings:
        if fail_fast:
            await _wait_clean(env, context, cycles)
        else:
            await env.wait_done(context, cycles)
    return await _check_all(env, writes, [context for context, _ in rings])


def _describe(desc):
    fmt = "BF16" if desc.fmt == regs.FMT_BF16 else "INT8"
    return (f"{fmt} {AGG_NAMES[desc.agg]} self {desc.self_loop} nv {desc.nv} "
            f"flen {desc.flen_in} to {desc.flen_out}")


def _tile_cycles(tiles, ctx, start=0):
    """First and last tile beat of a context from cycle start on, and the beats between."""
    spans = [span for span in tiles.spans if span.ctx == ctx and span.first >= start]
    if not spans:
        return None, None, 0
    return (min(span.first for span in spans), max(span.last for span in spans),
            sum(span.beats for span in spans))


async def _wait_tiles(env, tiles, context, start, cycles):
    """Wait for the context's first tile beat after cycle start."""
    deadline = env.cycle + cycles
    while _tile_cycles(tiles, context.ctx, start)[0] is None:
        assert env.cycle < deadline, (f"watchdog: context {context.ctx} had no tile beat in "
                                      f"{cycles} cycles")
        await ClockCycles(env.dut.clk, 16)


def per_vertex(first, last, beats, nv):
    """Combination cycles per vertex from the tile beats of a layer.

    The span from the first to the last beat leaves out the computation of the first
    tile, whose 32 beats open it, so it is scaled by beats / (beats - 32).
    """
    return (last - first + 1) * beats / ((beats - 32) * nv)


# Short runs and several destinations per transfer

@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 10_000), timeout_unit="ns")
async def test_short_runs_int8(dut):
    """INT8 flen_in 16, 64, 100 and 128 under SUM, SUM_COEF with self loops, MEAN and MAX,
    on graphs of in-degree 1 to 3 from rows drawn over the whole layer."""
    env, tiles, writes = await _start(dut, 901, quantum=256, wu_cap=256)
    rings = []
    for index, (agg, self_loop) in enumerate(SWEEP_AGGS):
        context = env.context(index, stream=0xA00 | index, qos=index, weight=1 + index % 2)
        descs = []
        for step, flen_in in enumerate((16, 64, 100, 128)):
            seed = 9000 + 16 * index + step
            nv = 192
            descs.append(int8_layer(env, context, short_run_graph(nv, seed), flen_in, 16, seed,
                                    agg, self_loop))
            env.log.info("context %d layer %d: %s", index, step, _describe(descs[-1]))
        rings.append((context, descs))
    problems = await _run_rings(env, writes, rings, LAYER_CYCLES)
    env.log.info("tile spans: %s", tiles.summary())
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 10_000), timeout_unit="ns")
async def test_short_runs_bf16(dut):
    """BF16 flen_in 64 and 128 under SUM, SUM_COEF with self loops, MEAN and MAX, on graphs of
    in-degree 1 to 3."""
    env, tiles, writes = await _start(dut, 911, quantum=256, wu_cap=256)
    rings = []
    for index, (agg, self_loop) in enumerate(SWEEP_AGGS):
        context = env.context(4 + index, stream=0xA10 | index, qos=index, weight=1)
        descs = []
        for step, flen_in in enumerate((64, 128)):
            seed = 9100 + 16 * index + step
            nv = 64
            descs.append(bf16_layer(env, context, nv, flen_in, 32, seed, agg=agg,
                                    graph=short_run_graph(nv, seed), self_loop=self_loop))
            env.log.info("context %d layer %d: %s", context.ctx, step, _describe(descs[-1]))
        rings.append((context, descs))
    problems = await _run_rings(env, writes, rings, LAYER_CYCLES)
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 10_000), timeout_unit="ns")
async def test_short_runs_windows(dut):
    """Sources spread over three shard windows: INT8 flen_in 16 under SUM_COEF beside INT8
    flen_in 100 under MAX, with three in four and one in two destinations empty."""
    env, tiles, writes = await _start(dut, 921, quantum=256, wu_cap=1024)
    rings = []
    for index, (flen_in, agg, empty) in enumerate(((16, regs.AGG_SUM_COEF, 0.75),
                                                   (100, regs.AGG_MAX, 0.5))):
        height = window_height(flen_in)
        nv = 2 * height + height // 4
        context = env.context(2 + index, stream=0xA20 | index, qos=1, weight=1)
        seed = 9200 + index
        desc = int8_layer(env, context, short_run_graph(nv, seed, empty), flen_in, 16, seed,
                          agg, 0)
        env.log.info("context %d: %s, window height %d, so rows span %.2f windows",
                     context.ctx, _describe(desc), height, nv / height)
        rings.append((context, [desc]))
    problems = await _run_rings(env, writes, rings, LAYER_CYCLES)
    _finish(env, problems)


# Sparse work units

SPARSE_NV = 8192
SPARSE_COLUMNS = 1024
SPARSE_HUB_DEGREE = 2500
SPARSE_WU_CAP = 1024
SPARSE_CYCLES = 60_000


@cocotb.test(timeout_time=cycles_ns(2 * SPARSE_CYCLES + 10_000), timeout_unit="ns")
async def test_sparse_hub_two_contexts(dut):
    """Two contexts interleaved, each with 1,024 destinations of in-degree 4 over 8,192 rows and
    a hub of 2,500 in-edges across three work units; every read lies in its context's windows."""
    env, tiles, writes = await _start(dut, 931, quantum=256, wu_cap=SPARSE_WU_CAP)
    requests = RequestTrace(env)
    rings = []
    for index, agg in enumerate((regs.AGG_SUM_COEF, regs.AGG_MAX)):
        context = env.context(5 + index, stream=0xA30 | index, qos=index, weight=1)
        seed = 9300 + index
        hub = SPARSE_NV // 2 + 1000 * index
        graph = sparse_hub_graph(SPARSE_NV, SPARSE_COLUMNS, 4, hub, SPARSE_HUB_DEGREE, seed)
        desc = int8_layer(env, context, graph, 16, 16, seed, agg, 0)

        # Cut the feat_in window to the rows, so a read past the last row faults
        env.shrink(context, regs.WIN_FEAT_IN)
        footprint = sum(area.used for area in context.windows)
        env.log.info("context %d: %s, hub at %d, footprint %d bytes over four windows",
                     context.ctx, _describe(desc), hub, footprint)
        rings.append((context, [desc]))
    problems = await _run_rings(env, writes, rings, SPARSE_CYCLES, fail_fast=True)

    # Check that each context read its rows, and only inside its own windows
    for context, (desc,) in rings:
        counts = {}
        outside = 0
        for request in requests.requests:
            if request.write or request.user != context.stream:
                continue
            kind = request_class(context, request)
            if kind is None:
                outside += 1
            counts[kind] = counts.get(kind, 0) + request.beats
        env.log.info("context %d read beats by window (graph, feat_in, weights): %s", context.ctx,
                     counts)
        if outside:
            problems.append(f"context {context.ctx}: {outside} reads outside its windows")
        if not counts.get(regs.WIN_FEAT_IN):
            problems.append(f"context {context.ctx}: no feature read was seen")
    _finish(env, problems)


# Write-throttled context beside a victim (design review, case S2)

S2_VICTIM_VERTICES = 200


@cocotb.test(timeout_time=cycles_ns(100_000), timeout_unit="ns")
async def test_write_throttled_interval(dut):
    """A context write-throttled to 2 beats per 16 cycles with depth 64, whose two intervals of
    1,024 rows of 64 bytes each hold 1,024 output beats, beside a victim of twice its weight: the
    victim within 2.2 times its solo time and both outputs exact."""
    env, tiles, writes = await _start(dut, 941, quantum=1024, wu_cap=4096)
    victim = env.context(1, stream=0xA41, qos=0, weight=4)
    throttled = env.context(2, stream=0xA42, qos=0, weight=2)
    throttled.wr_tb = token_bucket(2, 64)
    graph = uniform_degree(S2_VICTIM_VERTICES, 8, seed=941)
    solo = int8_layer(env, victim, graph, 128, 64, 941, regs.AGG_SUM_COEF, 1)
    again = int8_layer(env, victim, graph, 128, 64, 942, regs.AGG_SUM_COEF, 1)
    heavy = int8_layer(env, throttled, uniform_degree(2048, 1, seed=943), 16, 64, 943,
                       regs.AGG_SUM_COEF, 0)
    for context in (victim, throttled):
        await env.open(context)

    # Time the victim alone
    start = env.cycle
    await env.post(victim, [solo])
    await env.wait_done(victim, LAYER_CYCLES)
    solo_cycles = env.cycle - start
    env.log.info("victim alone took %d cycles", solo_cycles)

    # Time it again with the throttled context started first
    await env.post(throttled, [heavy])
    await ClockCycles(dut.clk, 500)
    start = env.cycle
    await env.post(victim, [again])
    problems = []
    await env.wait_done(victim, 2 * LAYER_CYCLES)
    shared_cycles = env.cycle - start
    ratio = shared_cycles / solo_cycles
    env.log.info("victim beside the throttled context took %d cycles, %.2f times solo (limit %.1f)",
                 shared_cycles, ratio, SLOWDOWN_LIMIT)
    if ratio > SLOWDOWN_LIMIT:
        problems.append(f"victim slowed {ratio:.2f} times ({shared_cycles} cycles against "
                        f"{solo_cycles} alone), limit {SLOWDOWN_LIMIT}")

    # Let the throttled context finish, then check both outputs
    await env.wait_done(throttled, 2 * LAYER_CYCLES)
    env.log.info("throttled context done at cycle %d; tile spans %s", env.cycle, tiles.summary())
    problems += await _check_all(env, writes, [victim, throttled])
    _finish(env, problems)


# Joined and split combination (design review, cases S5 and S6)

async def _episodes(env, context, layers, period):
    """Post one short layer per period cycles, each after the previous one completed."""
    for count, layer in enumerate(layers, 1):
        start = env.cycle
        await env.post(context, [layer])
        await env.wait_done(context, LAYER_CYCLES, count)
        await ClockCycles(env.dut.clk, max(1, period - (env.cycle - start)))


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES), timeout_unit="ns")
async def test_mode_change_cost(dut):
    """A 500 to 128 layer beside one short interval of another context per 800 cycles; reports
    the long layer's combination cycles per vertex against the specification's rate."""
    env, tiles, writes = await _start(dut, 951, quantum=1024, wu_cap=4096)
    long_context = env.context(3, stream=0xA53, qos=1, weight=1)
    short_context = env.context(6, stream=0xA56, qos=2, weight=1, ring_size=16, cq_size=16)
    nv = 192
    layer = int8_layer(env, long_context, uniform_degree(nv, 4, seed=951), 500, 128, 951,
                       regs.AGG_SUM_COEF, 1)
    shorts = [int8_layer(env, short_context, uniform_degree(32, 3, seed=960 + index), 64, 32,
                         960 + index, regs.AGG_SUM, 0) for index in range(8)]
    await env.open(long_context)
    await env.open(short_context)
    figure = 500 * 128 / INT8_MACS

    # Start the short intervals at the long layer's first tile beat
    start = env.cycle
    await env.post(long_context, [layer])
    await _wait_tiles(env, tiles, long_context, start, LAYER_CYCLES)
    episodes = cocotb.start_soon(_episodes(env, short_context, shorts, 800))
    await env.wait_done(long_context, LAYER_CYCLES)
    await episodes
    first, last, beats = _tile_cycles(tiles, long_context.ctx, start)
    measured = per_vertex(first, last, beats, nv)
    met = [span for span in tiles.spans if span.ctx == short_context.ctx
           and first <= span.first <= last]
    switches, together, single = mode_switches(tiles)
    env.log.info("500 to 128 beside %d short intervals: tile beats over cycles %d..%d, %.2f "
                 "cycles per vertex against %.2f at the specification rate; %d changes between "
                 "intervals shared and alone", len(met), first, last, measured, figure, switches)
    if met:
        env.log.info("cycles above the specification rate per short interval: %.0f",
                     (measured - figure) * nv / len(met))
    problems = await _check_all(env, writes, [long_context, short_context])
    if not _shared(tiles, long_context, short_context):
        problems.append("no short interval was combined beside the long layer")
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_split_two_pass_matrix(dut):
    """INT8 300 to 600, a matrix of two weight passes, combined beside a 128 to 512 layer of
    another context; reports its combination cycles per vertex."""
    env, tiles, writes = await _start(dut, 961, quantum=1024, wu_cap=4096)
    partner = env.context(0, stream=0xA60, qos=1, weight=1)
    wide = env.context(7, stream=0xA67, qos=2, weight=1)
    nv = 64
    partner_layer = int8_layer(env, partner, uniform_degree(256, 4, seed=961), 128, 512, 961,
                               regs.AGG_SUM_COEF, 1)
    wide_layer = int8_layer(env, wide, uniform_degree(nv, 4, seed=962), 300, 600, 962,
                            regs.AGG_SUM, 0)
    await env.open(partner)
    await env.open(wide)
    await env.post(partner, [partner_layer])
    await _post_in_combination(env, tiles, partner, wide, [wide_layer])
    await env.wait_done(wide, 2 * LAYER_CYCLES)
    await env.wait_done(partner, LAYER_CYCLES)
    first, last, beats = _tile_cycles(tiles, wide.ctx)
    partner_first, partner_last, _ = _tile_cycles(tiles, partner.ctx)
    figure = 300 * 600 / INT8_MACS
    measured = per_vertex(first, last, beats, nv)
    overlap = max(0, min(last, partner_last) - max(first, partner_first) + 1)
    env.log.info("300 to 600: %d tile beats over cycles %d..%d, %.1f cycles per vertex against "
                 "%.1f at the specification rate, %d of its cycles beside the partner",
                 beats, first, last, measured, figure, overlap)
    problems = await _check_all(env, writes, [partner, wide])
    if not _shared(tiles, partner, wide):
        problems.append("the two-pass matrix was never combined beside the partner")
    _finish(env, problems)
