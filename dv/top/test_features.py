# Top-level tests of BF16, sampling, GIN chains, readout and split combination

import random

import cocotb
from cocotb.triggers import ClockCycles

from model import regs

from axi_port import Timing
from env import FEAT_OUT_FILL, Env, cycles_ns
from layers import (bf16_layer, gcn_int8, gin_chain, readout_bf16, readout_int8, sampled_layer)
from port_trace import TileTrace, WriteTrace, expected_spans

LAYER_CYCLES = 60_000


async def _run(dut, seed, build, ctx=2, cycles=LAYER_CYCLES, trace=True, timing=None):
    env = Env(dut, seed=seed)
    await env.start()
    if timing is not None:
        for port in env.ports:
            port.set_timing(timing)
    writes = WriteTrace(env) if trace else None
    context = env.context(ctx, stream=0x900 + ctx, qos=1, weight=2)
    descs = build(env, context)
    await env.open(context)
    env.log.info("posting %d descriptors", len(descs))
    await env.post(context, descs)
    await env.wait_done(context, cycles)

    # Check the write trace first, so its finding is logged even when the bytes differ
    problems = []
    if writes is not None:
        await ClockCycles(dut.clk, 4)
        problems = writes.check_bytes(context, expected_spans(context, descs))
        for problem in problems:
            env.log.error("write trace of context %d: %s", ctx, problem)
    await env.check_context(context)
    assert not problems, f"context {ctx}: " + "; ".join(problems)
    env.finish()


SLOW_PORTS = Timing(read_latency=(20, 150), write_latency=(10, 100), ar_stall=0.2, aw_stall=0.2,
                    w_stall=0.2, r_gap=0.2, b_gap=0.2)


# BF16 layers

@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_bf16_gcn(dut):
    """BF16 SUM_COEF layer with self coefficients and ReLU, flen 128 to 64."""
    await _run(dut, 301, lambda env, ctx: [bf16_layer(env, ctx, 200, 128, 64, 301)])


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_bf16_max_specials(dut):
    """BF16 MAX with NaN, infinities, negative zeros and an all-negative column."""
    await _run(dut, 302, lambda env, ctx: [bf16_layer(env, ctx, 200, 64, 32, 302,
                                                      agg=regs.AGG_MAX, specials=True)])


# GIN chains

@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_gin_chain(dut):
    """INT8 GIN pair: SUM with a 1.1 self weight over flen 602 into a 128 to 64 MLP, no hidden write."""
    await _run(dut, 303, lambda env, ctx: gin_chain(env, ctx, 150, 602, 128, 64, 303))


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_gin_chain_bf16(dut):
    """BF16 GIN pair with random port timing; only the second layer's rows reach the port."""
    await _run(dut, 309, lambda env, ctx: gin_chain(env, ctx, 120, 100, 64, 48, 309,
                                                    fmt=regs.FMT_BF16),
               timing=SLOW_PORTS)


# Readout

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


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_readout_bf16(dut):
    """BF16 SUM, MEAN and MAX readouts of three graphs of a batch, every write byte checked."""
    def build(env, ctx):
        return [readout_bf16(env, ctx, 310, mode, graph_index=index)
                for index, mode in enumerate((regs.RO_SUM, regs.RO_MEAN, regs.RO_MAX))]
    await _run(dut, 310, build, cycles=2 * LAYER_CYCLES, timing=SLOW_PORTS)


# Sampled layers

@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_sampled_mean(dut):
    """GraphSage MEAN over 8 sample slots with empty slots and a vertex with none."""
    await _run(dut, 307, lambda env, ctx: [sampled_layer(env, ctx, 200, 8, 64, 32, 307)])


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_sampled_bf16(dut):
    """BF16 GraphSage MEAN over 10 slots with empty slots, then BF16 sampled MAX."""
    def build(env, ctx):
        return [sampled_layer(env, ctx, 160, 10, 64, 32, 311, fmt=regs.FMT_BF16),
                sampled_layer(env, ctx, 120, 6, 40, 16, 312, fmt=regs.FMT_BF16, agg=regs.AGG_MAX)]
    await _run(dut, 311, build, timing=SLOW_PORTS)


async def _sampled_over_cap(dut, seed, fmt):
    env = Env(dut, seed=seed)
    await env.start()
    await env.write_ok(regs.WU_CAP, 16)
    context = env.context(4, stream=0x904, qos=1, weight=1)
    desc = sampled_layer(env, context, 90, 40, 32, 16, seed, fmt=fmt)
    env.log.info("WU_CAP 16 with %d sample slots and a self edge per vertex", desc.samples)
    await env.open(context)
    await env.post(context, [desc])
    await env.wait_done(context, 30_000)
    await env.check_context(context)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(50_000), timeout_unit="ns")
async def test_sampled_over_cap(dut):
    """INT8 sampled MEAN with 40 slots and a self edge under WU_CAP 16."""
    await _sampled_over_cap(dut, 313, regs.FMT_INT8)


# Split combination

async def _two_context_env(dut, seed):
    env = Env(dut, seed=seed)
    await env.start()
    tiles = TileTrace(env)
    first = env.context(3, stream=0x913, qos=1, weight=1)
    second = env.context(5, stream=0x915, qos=2, weight=1)
    return env, tiles, first, second


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_two_contexts(dut):
    """Two contexts with intervals ready together are combined in overlapping cycles."""
    env, tiles, first, second = await _two_context_env(dut, 320)
    layer_first = gcn_int8(env, first, 256, 256, 128, 320)
    layer_second = gcn_int8(env, second, 256, 256, 128, 321)
    await env.open(first)
    await env.open(second)
    await env.post(first, [layer_first])
    await env.post(second, [layer_second])
    await env.wait_done(first, LAYER_CYCLES)
    await env.wait_done(second, LAYER_CYCLES)
    await env.check_context(first)
    await env.check_context(second)
    env.log.info("tile spans: %s", tiles.summary())
    overlaps = tiles.overlaps()
    env.log.info("%d pairs of intervals of two contexts overlap in combination", len(overlaps))
    assert overlaps, f"no two contexts were in combination at once: {tiles.summary()}"
    env.finish()


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_join_switch(dut):
    """A lone context runs joined, a second one arrives and both run split, then joined again."""
    env, tiles, first, second = await _two_context_env(dut, 322)

    # Give the first context two layers of two intervals each (V_MAX is 128 at flen 1,024), so
    # it still has intervals to combine once the short layer of the second context is done
    second.weight = 4
    long_layers = [gcn_int8(env, first, 256, 1024, 64, 322 + index) for index in (0, 1)]
    short_layer = gcn_int8(env, second, 64, 1024, 64, 324)
    await env.open(first)
    await env.open(second)
    await env.post(first, long_layers)

    # Post the second layer once the first context has tile beats
    deadline = env.cycle + 30_000
    while not tiles.spans and env.cycle < deadline:
        await ClockCycles(dut.clk, 16)
    assert tiles.spans, "the first context never reached combination"
    env.log.info("first tile beat at cycle %d; posting context 5", tiles.spans[0].first)
    await env.post(second, [short_layer])
    await env.wait_done(second, LAYER_CYCLES)
    await env.wait_done(first, LAYER_CYCLES)
    await env.check_context(first)
    await env.check_context(second)

    # Check the order solo, overlapped, solo
    env.log.info("tile spans: %s", tiles.summary())
    second_spans = [span for span in tiles.spans if span.ctx == second.ctx]
    assert second_spans, "context 5 has no tile beat"
    start = min(span.first for span in second_spans)
    end = max(span.last for span in second_spans)
    before = [span for span in tiles.spans if span.ctx == first.ctx and span.last < start]
    after = [span for span in tiles.spans if span.ctx == first.ctx and span.first > end]
    overlaps = tiles.overlaps()
    env.log.info("context 3: %d intervals before context 5, %d after; %d overlapping pairs",
                 len(before), len(after), len(overlaps))
    assert before, "context 3 had no interval in combination alone before context 5"
    assert overlaps, "the two contexts were never in combination at once"
    assert after, "context 3 had no interval in combination alone after context 5"
    env.finish()


# Random mix of every feature

KINDS = ("gcn", "sum", "mean", "max", "min", "sampled", "gin", "readout")


def _random_layers(env, context, rng, seed, kinds, count=2, self_loop=None, dealt=None):
    """Random layers of the given kinds, or exactly the kinds in dealt when it is given."""
    descs = []
    for index in range(count if dealt is None else len(dealt)):
        kind = rng.choice(kinds) if dealt is None else dealt[index]
        fmt = rng.choice((regs.FMT_INT8, regs.FMT_BF16))
        nv = rng.randint(40, 120)
        flen_in = rng.choice((16, 37, 64, 100, 128, 200))
        flen_out = rng.choice((8, 33, 64, 100))
        layer_seed = seed + 17 * index
        loop = rng.randint(0, 1) if self_loop is None else self_loop
        env.log.info("context %d layer %d: %s %s nv %d flen %d->%d self %d", context.ctx, index,
                     kind, "BF16" if fmt else "INT8", nv, flen_in, flen_out, loop)
        if kind == "gin":
            descs += gin_chain(env, context, nv, flen_in, 64, flen_out, layer_seed, fmt=fmt)
            continue
        if kind == "sampled":
            agg = rng.choice((regs.AGG_MEAN, regs.AGG_SUM, regs.AGG_MAX))
            descs.append(sampled_layer(env, context, nv, rng.randint(1, 12), flen_in, flen_out,
                                       layer_seed, fmt=fmt, agg=agg))
            continue
        if kind == "readout":
            build = readout_bf16 if fmt else readout_int8
            descs.append(build(env, context, layer_seed, rng.choice((1, 2, 3))))
            continue
        agg = {"gcn": regs.AGG_SUM_COEF, "sum": regs.AGG_SUM, "mean": regs.AGG_MEAN,
               "max": regs.AGG_MAX, "min": regs.AGG_MIN}[kind]
        if fmt == regs.FMT_BF16:
            descs.append(bf16_layer(env, context, nv, flen_in, flen_out, layer_seed, agg=agg,
                                    self_loop=loop, act=rng.randint(0, 1)))
        else:
            descs.append(gcn_int8(env, context, nv, flen_in, flen_out, layer_seed, agg=agg,
                                  self_loop=loop, act=rng.randint(0, 1)))
    return descs


def unrun(context, descs):
    """Expect the fill value where layers posted after a kill would have written."""
    window = context.mirror[regs.WIN_FEAT_OUT]
    for offset, length in expected_spans(context, descs):
        window[offset:offset + length] = bytes([FEAT_OUT_FILL]) * length


async def random_feature_mix(dut, seed):
    rng = random.Random(seed)
    env = Env(dut, seed=seed)
    await env.start()
    for port in env.ports:
        port.set_timing(Timing(read_latency=(10, 120), write_latency=(5, 80), ar_stall=0.1,
                               aw_stall=0.1, w_stall=0.1, r_gap=0.1, b_gap=0.1))
    cap = rng.choice((64, 256, 4096))
    await env.write_ok(regs.WU_CAP, cap)
    env.log.info("WU_CAP %d", cap)
    chosen = rng.sample(range(regs.NUM_CONTEXTS), 4)
    contexts = [env.context(ctx, stream=0xA00 | ctx, qos=rng.randrange(16),
                            weight=rng.choice((1, 2, 4))) for ctx in chosen]
    plain, other, faulty, aborted = contexts

    # Four layers on each of two contexts, a faulting first layer and one large aborted layer
    # Deal every layer kind once over the two contexts that complete
    kinds = list(KINDS)
    rng.shuffle(kinds)
    plans = {plain.ctx: _random_layers(env, plain, rng, seed, KINDS, dealt=kinds[:4]),
             other.ctx: _random_layers(env, other, rng, seed + 100, KINDS, dealt=kinds[4:])}
    bad = _random_layers(env, faulty, rng, seed + 200, ("gcn", "sum", "mean", "max", "gin"),
                         count=1, self_loop=1)
    plans[faulty.ctx] = bad + _random_layers(env, faulty, rng, seed + 300, KINDS, count=1)
    big = gcn_int8(env, aborted, 600, 256, 128, seed + 400)
    plans[aborted.ctx] = [big]

    # Answer SLVERR on the beat holding the first byte of the faulting layer's last row
    first_bad = bad[0]
    row = first_bad.x_in + (first_bad.nv - 1) * first_bad.flen_in * first_bad.esize
    beat = faulty.bus(regs.WIN_FEAT_IN, row)
    beat -= beat % 64
    env.error_ranges.append((beat, beat + 64))

    for context in contexts:
        await env.open(context)
    for context in contexts:
        await env.post(context, plans[context.ctx])
    final = bad[1] if first_bad.mlp_next else first_bad
    faulty.expect_kill(regs.FAULT_RD_ERR, (beat - beat % 128, beat + 64),
                       [(final.x_out, final.nv * final.flen_out * final.esize)])
    unrun(faulty, plans[faulty.ctx][len(bad):])

    # Abort once the large layer has reads in flight
    deadline = env.cycle + 20_000
    while env.cycle < deadline and sum(port.outstanding(aborted.stream) for port in env.ports) < 4:
        await ClockCycles(dut.clk, 8)
    env.log.info("aborting context %d", aborted.ctx)
    await env.write_ok(regs.ctx_reg(aborted.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    aborted.expect_kill(regs.FAULT_ABORT, (0, 1), [(big.x_out, big.nv * big.flen_out)])

    for context in (plain, other):
        await env.wait_done(context, 3 * LAYER_CYCLES)
    await env.wait_done(faulty, LAYER_CYCLES)
    for context in (faulty, aborted):
        taken, status = await env.wait_quiesced(context, regs.QUIESCE_CYCLES + 200)
        assert taken is not None, f"context {context.ctx} not quiesced, STATUS {status:#x}"
    done = await env.read_ok(regs.ctx_reg(aborted.ctx, regs.DONE_COUNT))
    assert done == 0, "the aborted layer completed before the abort"

    # Check every context before failing, so one wrong context does not hide another
    failures = []
    for context in contexts:
        try:
            await env.check_context(context)
        except AssertionError as failure:
            env.log.error("%s", failure)
            failures.append(str(failure).splitlines()[0])
    assert not failures, "; ".join(failures)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_random_feature_mix(dut):
    """Every layer kind and format on four contexts, with a read fault and an abort."""
    await random_feature_mix(dut, 501)
