# Split combination and isolation of contexts in combination

import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from graphs import to_csc, uniform_degree
from model import arith, regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import (NEGATIVE_ZERO_FP32, bf16_layer, gcn_int8, gin_chain, negative_zero_readouts,
                    readout_int8)
from port_trace import TileTrace, WriteTrace, expected_spans
from test_isolation import SHARED_WAIT, SLOWDOWN_LIMIT, SOLO_CYCLES, VICTIM_VERTICES, token_bucket

LAYER_CYCLES = 40_000

# Small turns and work units, so dispatch moves between contexts often
QUANTUM = 256
WU_CAP = 256

# A context counts as in combination while its last tile beat is this recent
RECENT = 600


# Environment and checks

async def _start(dut, seed, timing=None):
    env = Env(dut, seed=seed)
    await env.start()
    await env.write_ok(regs.QUANTUM, QUANTUM)
    await env.write_ok(regs.WU_CAP, WU_CAP)
    if timing is not None:
        for port in env.ports:
            port.set_timing(timing)
    env.log.info("QUANTUM %d, WU_CAP %d", QUANTUM, WU_CAP)
    return env, TileTrace(env), WriteTrace(env)


async def _check_all(env, writes, contexts, traced=None):
    """Check every context, and the write trace of those in traced, and return the problems."""
    traced = contexts if traced is None else traced
    await ClockCycles(env.dut.clk, 4)
    problems = []
    for context in traced:
        for problem in writes.check_bytes(context, expected_spans(context, context.posted)):
            env.log.error("write trace of context %d: %s", context.ctx, problem)
            problems.append(f"context {context.ctx} write trace: {problem}")
    for context in contexts:
        try:
            await env.check_context(context)
        except AssertionError as failure:
            env.log.error("%s", failure)
            problems.append(str(failure).splitlines()[0])
    return problems


async def _quiesced(env, context, since, report=20_000):
    """Return a problem unless the context shows quiesced within the limit and has nothing outstanding.

    Polling goes on past the limit, up to report cycles, so a late quiesce is measured.
    """
    taken, status = await env.wait_quiesced(context, report)
    taken = None if taken is None else env.cycle - since
    env.log.info("context %d quiesced %s cycles after its kill, STATUS %#x", context.ctx, taken,
                 status)
    if taken is None or taken > regs.QUIESCE_CYCLES:
        seen = f"after {taken} cycles" if taken is not None else f"not within {report} cycles"
        return (f"context {context.ctx} quiesced {seen}, limit {regs.QUIESCE_CYCLES} "
                f"(STATUS {status:#x})")
    outstanding = sum(port.outstanding(context.stream) for port in env.ports)
    if outstanding:
        return f"context {context.ctx} shows quiesced with {outstanding} transactions outstanding"
    return None


async def _post_in_combination(env, tiles, running, context, descs, cycles=30_000):
    """Post descs on context once running has its first tile beat, so its interval is ready
    while the running one is still in combination."""
    deadline = env.cycle + cycles
    while env.cycle < deadline and not any(span.ctx == running.ctx for span in tiles.spans):
        await ClockCycles(env.dut.clk, 16)
    assert env.cycle < deadline, f"watchdog: context {running.ctx} had no tile beat in {cycles} cycles"
    env.log.info("context %d in combination at cycle %d; posting context %d", running.ctx,
                 env.cycle, context.ctx)
    await env.post(context, descs)


async def _open_all(env, contexts):
    for context in contexts:
        await env.open(context)


async def _wait_all(env, contexts, cycles=LAYER_CYCLES):
    for context in contexts:
        await env.wait_done(context, cycles)


async def _start_in_combination(env, tiles, running, descs, joining, joined, order=None):
    """Open both contexts (in order, if given), post descs on running and post joined on
    joining once running has its first tile beat."""
    await _open_all(env, order or [running, joining])
    await env.post(running, descs)
    await _post_in_combination(env, tiles, running, joining, joined)


async def _abort(env, context, layer, kill=None):
    """Abort context, which must not have completed layer; return the quiesce problems.

    kill is the cycle the quiesce time counts from, the cycle of the abort by default.
    """
    kill = env.cycle if kill is None else kill
    await env.write_ok(regs.ctx_reg(context.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    env.log.info("aborted context %d at cycle %d", context.ctx, kill)
    problem = await _quiesced(env, context, kill)
    done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
    assert done == 0, "the aborted layer completed before the abort; make it larger"
    context.expect_kill(regs.FAULT_ABORT, (0, 1), [(layer.x_out, layer.nv * layer.flen_out)])
    return [problem] if problem else []


async def _reopen(env, context, descs):
    """Close a quiesced context, open it again and post descs on it."""
    await env.write_ok(regs.ctx_reg(context.ctx, regs.CTRL), 0)
    await env.open(context)
    await env.post(context, descs)


def _require_shared(env, tiles, first, second, label, required=True):
    """Log the intervals of the two contexts combined at once; a problem if required and none."""
    shared = _shared(tiles, first, second)
    env.log.info("tile spans: %s", tiles.summary())
    env.log.info("%d pairs of intervals of %s combined at once", len(shared), label)
    if required and not shared:
        return [f"{label} were never in combination at once"]
    return []


def _finish(env, problems):
    """Fail on the test's own problems and on every port check error, listed together."""
    if env.errors:
        problems = problems + [f"{len(env.errors)} port check errors, first: {env.errors[0]}"]
    assert not problems, "; ".join(problems[:6])


def _shared(tiles, first, second):
    """Pairs of intervals of the two contexts whose tile beats interleave."""
    wanted = {first.ctx, second.ctx}
    return [pair for pair in tiles.overlaps() if {pair[0].ctx, pair[1].ctx} == wanted]


def _beats_of(tiles, ctx):
    return sum(span.beats for span in tiles.spans if span.ctx == ctx)


def _beats(tiles, context):
    return _beats_of(tiles, context.ctx)


async def _wait_beats(env, tiles, counts, cycles=30_000):
    """Wait until some context of counts has at least its count of tile beats."""
    deadline = env.cycle + cycles
    while env.cycle < deadline:
        if any(_beats_of(tiles, ctx) >= count for ctx, count in counts.items()):
            return
        await ClockCycles(env.dut.clk, 8)
    raise AssertionError(f"watchdog: no tile beat counts of {counts} after {cycles} cycles")


async def _wait_shared(env, tiles, short, long, beats, cycles=30_000):
    """Wait until intervals of the two contexts have been combined at once, or long has beats."""
    deadline = env.cycle + cycles
    while env.cycle < deadline:
        if _shared_before(tiles, short, long, env.cycle) or _beats(tiles, long) >= beats:
            return
        await ClockCycles(env.dut.clk, 8)
    raise AssertionError(f"watchdog: contexts {short.ctx} and {long.ctx} not in combination "
                         f"together after {cycles} cycles")


def _active(tiles, ctx, now):
    return any(span.ctx == ctx and span.last is not None and now - span.last <= RECENT
               for span in tiles.spans[-12:])


async def _wait_in_combination(env, tiles, contexts, cycles):
    """Wait until every context has a recent tile beat; return the cycle, or None at the deadline."""
    deadline = env.cycle + cycles
    while env.cycle < deadline:
        if all(_active(tiles, context.ctx, env.cycle) for context in contexts):
            return env.cycle
        await ClockCycles(env.dut.clk, 8)
    return None


def _shared_before(tiles, first, second, cycle):
    """Pairs of intervals of the two contexts combined at once that started before cycle."""
    return [pair for pair in _shared(tiles, first, second)
            if pair[0].first < cycle and pair[1].first < cycle]


def _split_before(tiles, survivor, other, cycle):
    """A problem unless the two were combined at once before cycle and survivor went on after it."""
    if not _shared_before(tiles, survivor, other, cycle):
        return (f"contexts {survivor.ctx} and {other.ctx} were never in combination at once "
                f"before cycle {cycle}; tile spans {tiles.summary()}")
    if not any(span.ctx == survivor.ctx and span.last > cycle for span in tiles.spans):
        return f"context {survivor.ctx} had no tile beat after cycle {cycle}; tile spans {tiles.summary()}"
    return None


async def _wait_killed(env, context, cycles):
    """Poll STATUS until the context shows killed; return the cycle, or None after cycles."""
    deadline = env.cycle + cycles
    address = regs.ctx_reg(context.ctx, regs.STATUS)
    while env.cycle < deadline:
        if await env.read_ok(address) & regs.STATUS_KILLED:
            return env.cycle
    return None


def local_graph(nv, degree, reach, seed):
    """In-edges of v from up to degree distinct rows in [v - reach, v], so row r is read only near r."""
    rng = np.random.default_rng(seed)
    sources = []
    destinations = []
    for vertex in range(nv):
        low = max(0, vertex - reach)
        count = min(degree, vertex - low)
        if count:
            sources.append(rng.choice(np.arange(low, vertex), size=count, replace=False))
            destinations.append(np.full(count, vertex))
    return to_csc(np.concatenate(sources), np.concatenate(destinations), nv)


# Two shapes and two formats

@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_two_shapes(dut):
    """INT8 128 to 64 and 500 to 128 on two contexts: both bit-exact and combined at once."""
    env, tiles, writes = await _start(dut, 801)
    light = env.context(2, stream=0xD02, qos=1, weight=1)
    heavy = env.context(6, stream=0xD06, qos=2, weight=1)
    light_layer = gcn_int8(env, light, 150, 128, 64, 801)
    heavy_layer = gcn_int8(env, heavy, 128, 500, 128, 802)
    await _start_in_combination(env, tiles, heavy, [heavy_layer], light, [light_layer],
                                order=[light, heavy])
    await _wait_all(env, [light, heavy])
    problems = await _check_all(env, writes, [light, heavy])
    problems += _require_shared(env, tiles, light, heavy, "the two contexts")
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_int8_bf16(dut):
    """INT8 on one context and BF16 on the other at the same time, both bit-exact."""
    env, tiles, writes = await _start(dut, 811)
    int8_context = env.context(1, stream=0xD11, qos=0, weight=1)
    bf16_context = env.context(4, stream=0xD14, qos=3, weight=1)
    int8_layer = gcn_int8(env, int8_context, 150, 128, 64, 811)
    bf16_desc = bf16_layer(env, bf16_context, 96, 128, 128, 812)
    await _start_in_combination(env, tiles, bf16_context, [bf16_desc], int8_context, [int8_layer],
                                order=[int8_context, bf16_context])
    await _wait_all(env, [int8_context, bf16_context])
    problems = await _check_all(env, writes, [int8_context, bf16_context])

    # Report overlap only, since a BF16 interval never shares the combination engine
    problems += _require_shared(env, tiles, int8_context, bf16_context, "INT8 and BF16",
                                required=False)
    _finish(env, problems)


# Abort, faults and reset in split combination

@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_abort_one(dut):
    """Abort one of two contexts in combination; the other stays exact and the reopened one runs."""
    env, tiles, writes = await _start(dut, 821)
    survivor = env.context(3, stream=0xD23, qos=1, weight=1)
    aborted = env.context(5, stream=0xD25, qos=2, weight=1)
    steady = [gcn_int8(env, survivor, 150, 128, 64, 821), gcn_int8(env, survivor, 80, 128, 64, 822)]
    stale = gcn_int8(env, aborted, 192, 128, 512, 823)
    fresh = gcn_int8(env, aborted, 48, 128, 64, 824)
    await _start_in_combination(env, tiles, aborted, [stale], survivor, steady,
                                order=[survivor, aborted])

    # Abort at the survivor's first tile beat, or halfway through the large interval
    await _wait_beats(env, tiles, {survivor.ctx: 1, aborted.ctx: 96 * 8})
    kill = env.cycle
    env.log.info("context %d has %d tile beats, context %d has %d", aborted.ctx,
                 _beats(tiles, aborted), survivor.ctx, _beats(tiles, survivor))
    problems = await _abort(env, aborted, stale)

    # Reopen the aborted context while the survivor still runs
    await _reopen(env, aborted, [fresh])
    await _wait_all(env, [aborted, survivor])
    problems += await _check_all(env, writes, [survivor, aborted], traced=[survivor])
    # Count the beat that the poll at the kill cycle saw, because the abort is written after it
    problem = _split_before(tiles, survivor, aborted, kill + 1)
    if problem:
        problems.append(problem)
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_abort_waiting_interval(dut):
    """Abort a context whose aggregated interval is ready while another context's long interval
    is in combination; it quiesces within 1,500 cycles and the other stays exact."""
    env, tiles, writes = await _start(dut, 826)
    survivor = env.context(4, stream=0xD24, qos=1, weight=1)
    aborted = env.context(6, stream=0xD26, qos=2, weight=1)
    long_layer = gcn_int8(env, survivor, 128, 128, 512, 826)
    stale = gcn_int8(env, aborted, 100, 128, 256, 827)
    fresh = gcn_int8(env, aborted, 48, 128, 64, 828)
    env.recording = True
    await _start_in_combination(env, tiles, survivor, [long_layer], aborted, [stale])

    # Abort once the aborted context's reads have been quiet for 200 cycles
    deadline = env.cycle + 10_000
    while env.cycle < deadline:
        last = max((cycle for cycle, _, user, _, _ in env.requests if user == aborted.stream),
                   default=None)
        if last is not None and env.cycle - last > 200:
            break
        await ClockCycles(dut.clk, 16)
    env.recording = False
    env.log.info("aborting context %d at cycle %d with %d tile beats; context %d has %d",
                 aborted.ctx, env.cycle, _beats(tiles, aborted), survivor.ctx,
                 _beats(tiles, survivor))
    problems = await _abort(env, aborted, stale)

    # Reopen the aborted context and run a layer
    await _reopen(env, aborted, [fresh])
    await _wait_all(env, [aborted, survivor])
    problems += await _check_all(env, writes, [survivor, aborted], traced=[survivor])
    _finish(env, problems)


async def _fault_in_split(dut, seed, inject):
    """Combine a short layer of one context beside a long interval of another, then fault the
    short context in its next layer while the long interval is still in combination."""
    env, tiles, writes = await _start(dut, seed)
    survivor = env.context(2, stream=0xD32, qos=1, weight=1)
    faulty = env.context(7, stream=0xD37, qos=2, weight=1)
    long_layer = gcn_int8(env, survivor, 160, 128, 512, seed)
    short = gcn_int8(env, faulty, 100, 128, 64, seed + 1)
    nv = 60
    bad = gcn_int8(env, faulty, nv, 128, 64, seed + 2, graph=local_graph(nv, 4, 24, seed + 2))
    injected = inject(env, faulty, bad)
    await _start_in_combination(env, tiles, survivor, [long_layer], faulty, [short])

    # Expect the injected fault by hand, since the model cannot see an error response
    if injected is not None:
        faulty.expected_fault, faulty.fault_addresses = injected
        faulty.dirty_ranges.append((bad.x_out, bad.nv * bad.flen_out))
    await env.post(faulty, [bad])
    if faulty.expected_fault == regs.FAULT_NONE:
        raise AssertionError("the model saw no fault in the spoiled layer")
    env.log.info("context %d expects %s at %#x", faulty.ctx,
                 regs.FAULT_NAMES[faulty.expected_fault], faulty.fault_addresses[0])

    killed = await _wait_killed(env, faulty, LAYER_CYCLES)
    assert killed is not None, f"watchdog: context {faulty.ctx} did not fault"
    env.log.info("context %d faulted at cycle %d", faulty.ctx, killed)
    problems = []
    problem = await _quiesced(env, faulty, killed)
    if problem:
        problems.append(problem)
    await env.wait_done(survivor, LAYER_CYCLES)
    problems += await _check_all(env, writes, [survivor, faulty], traced=[survivor])
    problem = _split_before(tiles, survivor, faulty, killed)
    if problem:
        problems.append(problem)
    _finish(env, problems)


def _row_out_of_range(env, context, desc):
    """Put a row index of nv in the last edge of the layer; the model finds the fault."""
    graph = context.mirror[regs.WIN_GRAPH]
    colptr = np.frombuffer(bytes(graph[desc.colptr:desc.colptr + 4 * (desc.nv + 1)]), dtype="<u4")
    edge = int(colptr[-1]) - 1
    env.put(context, regs.WIN_GRAPH, desc.rowidx + 4 * edge, int(desc.nv).to_bytes(4, "little"))
    return None


def _slverr_last_row(env, context, desc):
    """Answer SLVERR on the first beat of the last vertex's feature row, read only at the end."""
    row = context.bus(regs.WIN_FEAT_IN, desc.x_in + (desc.nv - 1) * desc.flen_in)
    beat = row - row % 64
    env.error_ranges.append((beat, beat + 64))
    return regs.FAULT_RD_ERR, (beat - beat % 128, beat + 64)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_fault_row_range(dut):
    """A row index at nv faults one context late in its layer while the other is in split combination."""
    await _fault_in_split(dut, 831, _row_out_of_range)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_fault_slverr(dut):
    """SLVERR on the last feature row of one context while the other is in split combination."""
    await _fault_in_split(dut, 841, _slverr_last_row)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_reset(dut):
    """Reset with two contexts in combination, a read in the first cycle after it, then a layer on each."""
    env, tiles, writes = await _start(dut, 851)
    first = env.context(1, stream=0xD51, qos=1, weight=1)
    second = env.context(6, stream=0xD56, qos=2, weight=1)
    cut = {first.ctx: gcn_int8(env, first, 150, 128, 64, 851),
           second.ctx: gcn_int8(env, second, 160, 128, 512, 852)}
    await _start_in_combination(env, tiles, second, [cut[second.ctx]], first, [cut[first.ctx]],
                                order=[first, second])

    # Reset the block and the memory once the short layer's tile beats interleave with the
    # long interval's, or halfway through the long interval. A single beat of the short layer
    # does not yet overlap, because an overlap needs both intervals to span cycles.
    await _wait_shared(env, tiles, first, second, 80 * 8)
    reset_at = env.cycle
    env.log.info("reset at cycle %d: context %d has %d tile beats, context %d has %d", reset_at,
                 second.ctx, _beats(tiles, second), first.ctx, _beats(tiles, first))
    problems = []
    if not _shared_before(tiles, first, second, reset_at):
        problems.append(f"the two contexts were never in combination at once before the reset; "
                        f"tile spans {tiles.summary()}")
    await env.reset_all()

    # Check the reset values of both contexts and of the global registers
    for address, (_, reset) in regs.GLOBAL_REGS.items():
        value = await env.read_ok(address)
        if value != reset:
            problems.append(f"global register {address:#06x} reads {value:#x} after reset, expected {reset:#x}")
    for context in (first, second):
        for offset, (_, reset) in regs.CONTEXT_REGS.items():
            value = await env.read_ok(regs.ctx_reg(context.ctx, offset))
            if value != reset:
                problems.append(f"context {context.ctx} register {offset:#04x} reads {value:#x} "
                                f"after reset, expected {reset:#x}")

    # Run a new layer on each context; the cut layers may have left partial rows
    fresh = {first.ctx: gcn_int8(env, first, 64, 128, 64, 853),
             second.ctx: gcn_int8(env, second, 64, 128, 256, 854)}
    for context in (first, second):
        old = cut[context.ctx]
        context.dirty_ranges.append((old.x_out, old.nv * old.flen_out))
        await env.open(context)
        await env.post(context, [fresh[context.ctx]])
    await _wait_all(env, [first, second])
    problems += await _check_all(env, writes, [first, second], traced=[])
    env.log.info("%d pairs of intervals combined at once after the reset",
                 len(_shared(tiles, first, second)) - len(_shared_before(tiles, first, second, reset_at)))
    _finish(env, problems)


# Chained layers beside a plain layer

async def _gin_beside_gcn(dut, seed, fmt):
    env, tiles, writes = await _start(dut, seed)
    chain_context = env.context(0, stream=0xD60, qos=1, weight=1)
    plain = env.context(4, stream=0xD64, qos=2, weight=1)
    if fmt == regs.FMT_BF16:
        chain = gin_chain(env, chain_context, 64, 128, 128, 64, seed, fmt=fmt)
        other = bf16_layer(env, plain, 96, 128, 128, seed + 1)
    else:
        chain = gin_chain(env, chain_context, 100, 128, 128, 64, seed, fmt=fmt)
        other = gcn_int8(env, plain, 128, 128, 512, seed + 1)
    await _start_in_combination(env, tiles, plain, [other], chain_context, chain,
                                order=[chain_context, plain])
    await _wait_all(env, [chain_context, plain])
    problems = await _check_all(env, writes, [chain_context, plain])

    # Report BF16 overlap only, since a BF16 interval never shares the combination engine
    problems += _require_shared(env, tiles, chain_context, plain, "the chain and the plain layer",
                                required=fmt == regs.FMT_INT8)
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_gin_beside_gcn(dut):
    """INT8 GIN chain (128, hidden 128, 64) beside an INT8 GCN layer of 128 to 512."""
    await _gin_beside_gcn(dut, 861, regs.FMT_INT8)


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_split_gin_beside_gcn_bf16(dut):
    """BF16 GIN chain (128, hidden 128, 64) beside a BF16 GCN layer of 128 to 128."""
    await _gin_beside_gcn(dut, 866, regs.FMT_BF16)


# Random mixes with joined and split combination

MIX_PORTS = Timing(read_latency=(10, 120), write_latency=(5, 80), ar_stall=0.1, aw_stall=0.1,
                   w_stall=0.1, r_gap=0.1, b_gap=0.1)
INT8_SHAPES = ((64, 32), (128, 64), (200, 64), (128, 256), (100, 128))
BF16_SHAPES = ((64, 32), (128, 64), (100, 48))


def _random_layer(env, context, rng, seed, int8_only=False):
    nv = rng.randint(40, 120)
    loop = rng.randint(0, 1)
    if not int8_only and rng.random() < 0.3:
        flen_in, flen_out = rng.choice(BF16_SHAPES)
        agg = rng.choice((regs.AGG_SUM_COEF, regs.AGG_MEAN, regs.AGG_MAX))
        env.log.info("context %d: BF16 agg %d nv %d flen %d to %d self %d", context.ctx, agg, nv,
                     flen_in, flen_out, loop)
        return bf16_layer(env, context, nv, flen_in, flen_out, seed, agg=agg, self_loop=loop)
    flen_in, flen_out = rng.choice(INT8_SHAPES)
    agg = rng.choice((regs.AGG_SUM_COEF, regs.AGG_SUM, regs.AGG_MEAN))
    env.log.info("context %d: INT8 agg %d nv %d flen %d to %d self %d", context.ctx, agg, nv,
                 flen_in, flen_out, loop)
    return gcn_int8(env, context, nv, flen_in, flen_out, seed, agg=agg, self_loop=loop)


async def _feed(env, context, layers, delays):
    for layer, delay in zip(layers, delays):
        await ClockCycles(env.dut.clk, delay)
        env.log.info("posting a layer on context %d", context.ctx)
        await env.post(context, [layer])


def mode_switches(tiles):
    """Return (switches, shared, alone): changes in start order between intervals combined
    beside another context's and alone, and the count of each."""
    spans = sorted((span for span in tiles.spans if span.last is not None), key=lambda span: span.first)
    modes = [any(other.ctx != span.ctx and other.first < span.last and span.first < other.last
                 for other in spans) for span in spans]
    switches = sum(1 for before, after in zip(modes, modes[1:]) if before != after)
    return switches, modes.count(True), modes.count(False)


async def random_split_mix(dut, seed):
    rng = random.Random(seed)
    env, tiles, writes = await _start(dut, seed, MIX_PORTS)
    total = rng.randint(2, 4)
    chosen = rng.sample(range(regs.NUM_CONTEXTS), total)
    contexts = [env.context(ctx, stream=0xE00 | ctx, qos=rng.randrange(16),
                            weight=rng.choice((1, 2, 4))) for ctx in chosen]
    doomed = contexts[-1]
    live = contexts[:-1]
    env.log.info("%d contexts %s, context %d aborted", total, chosen, doomed.ctx)

    # Give the first live context a layer to run alone, an INT8 layer to run beside the large
    # one, and a last layer to run alone again; the others get two layers each
    lead = live[0]
    opening = _random_layer(env, lead, rng, seed + 1)
    beside = _random_layer(env, lead, rng, seed + 2, int8_only=True)
    closing = _random_layer(env, lead, rng, seed + 3)
    plans = [[_random_layer(env, context, rng, seed + 31 * index + 7 * layer)
              for layer in range(2)] for index, context in enumerate(live[1:], 1)]
    stale = gcn_int8(env, doomed, 160, 128, 512, seed + 500)
    await _open_all(env, contexts)

    # Run the opening layer alone
    await env.post(lead, [opening])
    await env.wait_done(lead, LAYER_CYCLES)

    # Post the other layers once the large layer is in combination, the others staggered
    await env.post(doomed, [stale])
    assert await _wait_in_combination(env, tiles, [doomed], 30_000) is not None, \
        f"watchdog: context {doomed.ctx} had no tile beat in 30,000 cycles"
    await env.post(lead, [beside])
    feeds = [cocotb.start_soon(_feed(env, context, layers,
                                     [rng.randint(0, 3000) for _ in layers]))
             for context, layers in zip(live[1:], plans)]

    # Abort the large layer once the lead's INT8 layer has been combined beside it
    deadline = env.cycle + 30_000
    while env.cycle < deadline and not _shared(tiles, lead, doomed):
        await ClockCycles(dut.clk, 8)
    problems = await _abort(env, doomed, stale)

    # Run the closing layer alone once every other layer is done
    for feed in feeds:
        await feed
    await _wait_all(env, live, 3 * LAYER_CYCLES)
    await env.post(lead, [closing])
    await env.wait_done(lead, LAYER_CYCLES)
    problems += await _check_all(env, writes, contexts, traced=live)

    # Check that intervals ran both alone and beside another context's, more than once
    switches, shared, alone = mode_switches(tiles)
    env.log.info("tile spans: %s", tiles.summary())
    env.log.info("%d intervals beside another context's, %d alone, %d switches", shared, alone,
                 switches)
    if switches < 2:
        problems.append(f"{switches} switches between joined and split combination, expected "
                        f"at least 2 ({shared} intervals shared, {alone} alone)")
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_split_random_mix(dut):
    """Random layers on two to four contexts, staggered so combination switches, with an abort."""
    await random_split_mix(dut, 871)


# BF16 readout start value beside an INT8 readout

def _readout_rows(context, desc):
    """The model's output rows of the readout range and its readout row, as raw bits."""
    image = context.mirror[regs.WIN_FEAT_OUT]
    size = desc.nv * desc.flen_out * desc.esize
    rows = np.frombuffer(bytes(image[desc.x_out:desc.x_out + size]), dtype="<u2")
    rows = rows.reshape(desc.nv, desc.flen_out)[desc.ro_first:desc.ro_last + 1]
    readout = np.frombuffer(bytes(image[desc.ro_ptr:desc.ro_ptr + 4 * desc.flen_out]), dtype="<u4")
    return rows, readout


def _sum_from_positive_zero(rows, mode):
    """A BF16 readout SUM or MEAN whose sum starts from +0 instead of the first row."""
    total = np.zeros(rows.shape[1], dtype=np.float32)
    for row in arith.bf16_to_f32(rows):
        total = arith.fadd(total, row)
    if mode == regs.RO_MEAN:
        total = arith.fmul(total, arith.fp32_recip(len(rows)))
    return arith.f32_bits(total)


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_readout_negative_zero(dut):
    """BF16 readouts over output rows that are all -0 give -0, beside an INT8 readout.

    A BF16 readout SUM, and the sum of a MEAN, starts from the first vertex's row of the
    range, so SUM and MEAN over a graph of -0 rows and SUM over one -0 row give -0, where a
    sum started from +0 would give +0. The model's readout rows are checked to tell the two
    apart before the design's are compared with them.
    """
    env, tiles, writes = await _start(dut, 891)
    zeros = env.context(5, stream=0xD95, qos=1, weight=1)
    other = env.context(2, stream=0xD92, qos=2, weight=1)
    descs, (first, last) = negative_zero_readouts(env, zeros, 891)
    beside = readout_int8(env, other, 892)
    env.log.info("readouts of vertices %d..%d (SUM, MEAN) and %d alone (SUM), all rows -0",
                 first, last, first)
    await _open_all(env, [zeros, other])
    await env.post(other, [beside])
    await env.post(zeros, descs)

    # Check that the model's readouts are -0 and differ from sums started at +0
    problems = []
    for desc in descs:
        rows, readout = _readout_rows(zeros, desc)
        plus = _sum_from_positive_zero(rows, desc.readout)
        env.log.info("readout %d over %d..%d: rows %s, model %s, from +0 %s", desc.readout,
                     desc.ro_first, desc.ro_last, sorted({int(bits) for bits in rows.flat}),
                     sorted({int(bits) for bits in readout}), sorted({int(bits) for bits in plus}))
        if (rows != NEGATIVE_ZERO_FP32 >> 16).any() or (readout != NEGATIVE_ZERO_FP32).any():
            problems.append(f"stimulus: readout {desc.readout} over {desc.ro_first}..{desc.ro_last} "
                            f"is not all -0 in the model")
        if (plus == readout).any():
            problems.append(f"stimulus: readout {desc.readout} over {desc.ro_first}.."
                            f"{desc.ro_last} does not tell a start from +0 apart")

    await env.wait_done(other, LAYER_CYCLES)
    await env.wait_done(zeros, LAYER_CYCLES)
    problems += await _check_all(env, writes, [zeros, other])
    _finish(env, problems)


# Isolation from two aggressors at once

@cocotb.test(timeout_time=cycles_ns(4 * SOLO_CYCLES), timeout_unit="ns")
async def test_victim_two_aggressors(dut):
    """A victim with half the weight within 2.2 times solo next to a wide and a write-throttled aggressor."""
    env = Env(dut, seed=881)
    await env.start()
    victim = env.context(1, stream=0xD81, qos=0, weight=4)
    wide = env.context(2, stream=0xD82, qos=0, weight=2, sizes=(1 << 20, 1 << 20, 2 << 20, 1 << 20))
    throttled = env.context(3, stream=0xD83, qos=0, weight=2,
                            sizes=(1 << 20, 1 << 20, 1 << 20, 2 << 20))
    throttled.wr_tb = token_bucket(1, 64)
    graph = uniform_degree(VICTIM_VERTICES, 8, seed=881)
    solo = gcn_int8(env, victim, VICTIM_VERTICES, 128, 64, 881, graph=graph)
    again = gcn_int8(env, victim, VICTIM_VERTICES, 128, 64, 882, graph=graph)
    wide_layer = gcn_int8(env, wide, 512, 1024, 1024, 883, graph=uniform_degree(512, 1, seed=883))
    throttled_layer = gcn_int8(env, throttled, 1024, 128, 1024, 884,
                               graph=uniform_degree(1024, 4, seed=884))
    await _open_all(env, [victim, wide, throttled])

    # Time the victim alone
    start = env.cycle
    await env.post(victim, [solo])
    await env.wait_done(victim, SOLO_CYCLES)
    solo_cycles = env.cycle - start
    env.log.info("victim alone took %d cycles", solo_cycles)

    # Time it again with both aggressors started first
    await env.post(wide, [wide_layer])
    await env.post(throttled, [throttled_layer])
    await ClockCycles(dut.clk, 500)
    start = env.cycle
    await env.post(victim, [again])
    limit = int(SHARED_WAIT * solo_cycles)
    shared_cycles = None
    try:
        await env.wait_done(victim, limit)
        shared_cycles = env.cycle - start
    except AssertionError as error:
        env.log.info("victim not done after %d cycles: %s", limit, error)
    for context in (wide, throttled):
        done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
        env.log.info("aggressor %d DONE_COUNT %d when the victim was measured", context.ctx, done)
    assert shared_cycles is not None, (
        f"victim not done within {SHARED_WAIT} times its solo time of {solo_cycles} cycles")
    ratio = shared_cycles / solo_cycles
    env.log.info("victim beside both aggressors took %d cycles, %.2f times solo (limit %.1f)",
                 shared_cycles, ratio, SLOWDOWN_LIMIT)
    await env.check_context(victim)
    assert ratio <= SLOWDOWN_LIMIT, f"victim slowed {ratio:.2f} times, limit {SLOWDOWN_LIMIT}"
    env.finish()
