# Weighted shares and victim slowdown on a fixed memory

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from graphs import uniform_degree
from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import gcn_int8
from test_top import _quiesce_within
from test_targets import (FAIRNESS_QUANTUM, FAIRNESS_SPAN, FAIRNESS_WEIGHTS, FAIRNESS_WU_CAP,
                          SHARE_TOLERANCE, SLOWDOWN_LIMIT, _edges_fetched)

MEMORY_LATENCY = 170
SHARE_VERTICES = 1500
SHARE_DEGREE = 8
SHARE_LAYERS = 2
SHARE_LEAD = 4_000
SHARE_SWEEP = 8_000
SHARE_STEP = 250
DRIVER_READ_RATE = 8
DRIVER_READ_DEPTH = 512
VICTIM_VERTICES = 512
AGGRESSOR_VERTICES = 256
AGGRESSOR_LEAD = 3_000
SHARED_WAIT = 3.0
LATE_ABORT = 1_000


def fixed_memory(env, latency):
    for port in env.ports:
        port.set_timing(Timing(read_latency=(latency, latency), write_latency=(latency, latency)))


def first_beat_reads(env, context, desc, edges):
    """Cycle and edge count of the first read of each rowidx beat of a layer, in cycle order."""
    start = context.bus(regs.WIN_GRAPH, desc.rowidx)
    end = start + 4 * edges
    first = {}
    for cycle, _, user, address, beats in env.requests:
        if user != context.stream:
            continue
        for beat in range(beats):
            beat_address = address - address % 64 + 64 * beat
            if beat_address + 64 <= start or beat_address >= end:
                continue
            if beat_address not in first or cycle < first[beat_address]:
                first[beat_address] = cycle
    reads = sorted((cycle, (min(end, beat_address + 64) - max(start, beat_address)) // 4)
                   for beat_address, cycle in first.items())
    cycles = np.array([cycle for cycle, _ in reads], dtype=np.int64)
    counts = np.array([count for _, count in reads], dtype=np.int64)
    return cycles, counts


def window_edges(reads, start, end):
    cycles, counts = reads
    first = np.searchsorted(cycles, start, side="left")
    last = np.searchsorted(cycles, end, side="left")
    return int(counts[first:last].sum())


async def measure_shares(dut, seed, read_tb):
    """Post two layers on each of eight weighted contexts and record their reads at the ports.

    An edge counts at the first read of its rowidx beat. Every window of FAIRNESS_SPAN cycles
    that starts SHARE_LEAD to SHARE_LEAD + SHARE_SWEEP cycles after the doorbells, in steps of
    SHARE_STEP, is evaluated from the one recording. Returns, for each window, its start in cycles
    after the doorbells and the edges of each context.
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

    # Ring every doorbell, then record until the last window ends
    env.recording = True
    for context, pair in zip(contexts, layers):
        await env.post(context, pair)
    first_start = env.cycle + SHARE_LEAD
    starts = list(range(first_start, first_start + SHARE_SWEEP + 1, SHARE_STEP))
    last_end = starts[-1] + FAIRNESS_SPAN
    env.log.info("RD_TB %#010x: recording rowidx reads to cycle %d for %d windows of %d cycles "
                 "from cycle %d", read_tb, last_end, len(starts), FAIRNESS_SPAN, first_start)
    await ClockCycles(dut.clk, last_end - env.cycle)
    env.recording = False

    # Every context must still have posted work when the last window ends
    done = [await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT)) for context in contexts]
    env.log.info("DONE_COUNT at cycle %d: %s", last_end, done)
    idle = [ctx for ctx, count in enumerate(done) if count >= SHARE_LAYERS]
    assert not idle, f"contexts {idle} ran out of work before the last window ended"

    # Merge the first beat reads of both layers of each context
    reads = []
    for context, pair in zip(contexts, layers):
        parts = [first_beat_reads(env, context, desc, SHARE_VERTICES * SHARE_DEGREE)
                 for desc in pair]
        cycles = np.concatenate([part[0] for part in parts])
        counts = np.concatenate([part[1] for part in parts])
        order = np.argsort(cycles, kind="stable")
        reads.append((cycles[order], counts[order]))

    # Compare the first window with the watermark count of the fairness target
    watermark = [sum(_edges_fetched(env, context, desc, SHARE_VERTICES * SHARE_DEGREE, first_start,
                                    first_start + FAIRNESS_SPAN) for desc in pair)
                 for context, pair in zip(contexts, layers)]
    first_window = [window_edges(read, first_start, first_start + FAIRNESS_SPAN) for read in reads]
    env.log.info("first window, edges per context by first beat read %s, by the watermark count %s",
                 first_window, watermark)

    windows = []
    for start in starts:
        edges = [window_edges(read, start, start + FAIRNESS_SPAN) for read in reads]
        assert sum(edges) > 0, f"no rowidx read in the window from cycle {start}"
        windows.append((start - first_start + SHARE_LEAD, edges))
    env.finish()
    return windows


def share_errors(edges):
    total = sum(edges)
    weight_sum = sum(FAIRNESS_WEIGHTS)
    return [(amount / total - weight / weight_sum) / (weight / weight_sum)
            for weight, amount in zip(FAIRNESS_WEIGHTS, edges)]


def check_windows(log, windows):
    """Log every window's worst context and fail if any share lies outside SHARE_TOLERANCE."""
    weight_sum = sum(FAIRNESS_WEIGHTS)
    worst = None
    failing = 0
    for lead, edges in windows:
        errors = share_errors(edges)
        ctx = max(range(len(errors)), key=lambda index: abs(errors[index]))
        log.info("window from %d cycles after the doorbells: %d edges, worst context %d at %+.1f%%",
                 lead, sum(edges), ctx, 100 * errors[ctx])
        if abs(errors[ctx]) > SHARE_TOLERANCE:
            failing += 1
        if worst is None or abs(errors[ctx]) > abs(worst[2]):
            worst = (lead, edges, errors[ctx], ctx)

    # Report the worst window in full
    lead, edges, error, ctx = worst
    total = sum(edges)
    log.info("worst window from %d to %d cycles after the doorbells, %d edges: %s", lead,
             lead + FAIRNESS_SPAN, total, edges)
    for index, (weight, amount) in enumerate(zip(FAIRNESS_WEIGHTS, edges)):
        log.info("context %d weight %d share %.4f target %.4f (%+.1f%%)", index, weight,
                 amount / total, weight / weight_sum,
                 100 * (amount / total * weight_sum / weight - 1))
    log.info("%d of %d windows outside %.0f%%, worst %.1f%%", failing, len(windows),
             100 * SHARE_TOLERANCE, 100 * abs(error))
    assert not failing, (
        f"{failing} of {len(windows)} windows have a share outside {100 * SHARE_TOLERANCE:.0f}% of "
        f"its weight share; worst context {ctx} at {100 * error:+.1f}% ({edges[ctx]} of {total} "
        f"edges) in the window from {lead} to {lead + FAIRNESS_SPAN} cycles after the doorbells")


WINDOWS_TIMEOUT = cycles_ns(SHARE_LEAD + SHARE_SWEEP + FAIRNESS_SPAN + 20_000)


@cocotb.test(timeout_time=WINDOWS_TIMEOUT, timeout_unit="ns")
async def test_shares_read_limited(dut):
    """Eight contexts read-limited as the driver opens them: shares within 5% in every window."""
    windows = await measure_shares(dut, 401, DRIVER_READ_RATE | DRIVER_READ_DEPTH << 16)
    check_windows(dut._log, windows)


@cocotb.test(timeout_time=WINDOWS_TIMEOUT, timeout_unit="ns")
async def test_shares_unlimited(dut):
    """Eight contexts with unlimited read buckets: shares within 5% in every window."""
    windows = await measure_shares(dut, 421, 0x02000000)
    check_windows(dut._log, windows)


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


async def enable(env, context):
    await env.write_ok(regs.ctx_reg(context.ctx, regs.CTRL), regs.CTRL_ENABLE)
    context.tail = 0
    context.expected_done = 0
    context.expected_fault = regs.FAULT_NONE


def late_victim_layers(env):
    """Victim on context 2 and wide aggressor on context 0, both of weight 4, and their layers."""
    victim = env.context(2, stream=0xC02, qos=0, weight=4)
    aggressor = env.context(0, stream=0xC00, qos=0, weight=4,
                            sizes=(1 << 16, 1 << 19, 3 << 20, 3 << 19))
    graph = uniform_degree(VICTIM_VERTICES, 8, seed=461)
    victim_layers = [gcn_int8(env, victim, VICTIM_VERTICES, 64, 64, 461 + layer, graph=graph)
                     for layer in range(3)]
    wide = [gcn_int8(env, aggressor, AGGRESSOR_VERTICES, 1024, 1024, 465 + layer,
                     graph=uniform_degree(AGGRESSOR_VERTICES, 2, seed=465 + layer))
            for layer in range(2)]
    return victim, aggressor, victim_layers, wide


async def time_solo(env, victim, layer):
    start = env.cycle
    await env.post(victim, [layer])
    await env.wait_done(victim, 50_000)
    solo_cycles = env.cycle - start
    env.log.info("victim alone took %d cycles", solo_cycles)
    await env.check_context(victim)
    return solo_cycles


async def time_beside(env, victim, aggressor, layer, solo_cycles, completions=2):
    """Post the victim's layer, wait for it up to SLOWDOWN_LIMIT times its solo time and check it.

    The aggressor must stay busy all the while.
    """
    start = env.cycle
    await env.post(victim, [layer])
    limit = int(SLOWDOWN_LIMIT * solo_cycles) + 1
    shared_cycles = None
    try:
        await env.wait_done(victim, limit)
        shared_cycles = env.cycle - start
    except AssertionError as error:
        env.log.info("victim not done within %d cycles: %s", limit, error)
    env.recording = False

    # Show how far each context got while the victim waited
    victim_beats = sum(beats for cycle, _, user, _, beats in env.requests
                       if user == victim.stream and cycle >= start)
    aggressor_beats = sum(beats for cycle, _, user, _, beats in env.requests
                          if user == aggressor.stream and cycle >= start)
    aggressor_done = await env.read_ok(regs.ctx_reg(aggressor.ctx, regs.DONE_COUNT))
    env.log.info("from the victim's doorbell: victim %d read beats, aggressor %d read beats and "
                 "DONE_COUNT %d of %d", victim_beats, aggressor_beats, aggressor_done, completions)
    assert aggressor_beats and aggressor_done < completions, \
        "the aggressor was not running beside the victim"
    assert shared_cycles is not None, (
        f"victim not done within {SLOWDOWN_LIMIT} times its solo time of {solo_cycles} cycles")
    ratio = shared_cycles / solo_cycles
    env.log.info("victim beside the aggressor %d cycles, %.2f times solo (limit %.1f)",
                 shared_cycles, ratio, SLOWDOWN_LIMIT)
    await env.check_context(victim)
    env.finish()
    assert ratio <= SLOWDOWN_LIMIT, f"victim slowed {ratio:.2f} times, limit {SLOWDOWN_LIMIT}"


@cocotb.test(timeout_time=cycles_ns(40_000), timeout_unit="ns")
async def test_victim_opened_late(dut):
    """A victim opened 3,000 cycles after wide layers started alone: within 2.2 times solo."""
    env = Env(dut, seed=461)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    victim, aggressor, victim_layers, wide = late_victim_layers(env)

    # Time the victim alone, then reset so that no context was ever opened
    await env.open(victim)
    solo_cycles = await time_solo(env, victim, victim_layers[0])
    await env.reset_all()

    # Configure the victim closed and start the aggressor alone
    await env.open(victim, enable=False)
    await env.open(aggressor)
    env.recording = True
    await env.post(aggressor, wide)
    await ClockCycles(dut.clk, AGGRESSOR_LEAD)

    # Open the victim and time its layer
    await enable(env, victim)
    await time_beside(env, victim, aggressor, victim_layers[1], solo_cycles)


async def kill_victim(env, victim, close, stale=None):
    """Close or abort the victim, check that it quiesces and expect its stale rows to be partial."""
    base = regs.ctx_reg(victim.ctx, 0)
    await env.write_ok(base + regs.CTRL, 0 if close else regs.CTRL_ENABLE | regs.CTRL_ABORT)
    await _quiesce_within(env, victim)
    if stale is not None:
        done = await env.read_ok(base + regs.DONE_COUNT)
        assert done == 1, "the killed layer completed before the kill"
        victim.expect_kill(regs.FAULT_NONE if close else regs.FAULT_ABORT, (0, 1),
                           [(stale.x_out, stale.nv * stale.flen_out)])


async def reopen(env, victim, close):
    if not close:
        await env.write_ok(regs.ctx_reg(victim.ctx, regs.CTRL), 0)
    await enable(env, victim)


async def reopen_after_alone(dut, seed, close):
    """Kill the victim after its solo layer, start the wide layers alone and reopen the victim
    AGGRESSOR_LEAD cycles later.

    With close set the victim is closed while idle. Otherwise a layer of it is aborted, and the
    victim stays enabled and killed until the reopen.
    """
    env = Env(dut, seed=seed)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    victim, aggressor, victim_layers, wide = late_victim_layers(env)

    # Time the victim alone, then kill it
    await env.open(victim)
    solo_cycles = await time_solo(env, victim, victim_layers[0])
    stale = None
    if not close:
        stale = victim_layers[1]
        await env.post(victim, [stale])
        await ClockCycles(dut.clk, 300)
    await kill_victim(env, victim, close, stale)

    # Start the aggressor alone
    await env.open(aggressor)
    env.recording = True
    await env.post(aggressor, wide)
    await ClockCycles(dut.clk, AGGRESSOR_LEAD)

    # Reopen the victim and time a fresh layer
    await reopen(env, victim, close)
    await time_beside(env, victim, aggressor, victim_layers[2], solo_cycles)


@cocotb.test(timeout_time=cycles_ns(40_000), timeout_unit="ns")
async def test_victim_reopened_late(dut):
    """A victim closed, then opened 3,000 cycles after wide layers started alone: 2.2 times solo."""
    await reopen_after_alone(dut, 471, close=True)


@cocotb.test(timeout_time=cycles_ns(40_000), timeout_unit="ns")
async def test_victim_aborted_reopened_late(dut):
    """A victim aborted, then reopened 3,000 cycles after wide layers started: 2.2 times solo."""
    await reopen_after_alone(dut, 481, close=False)


@cocotb.test(timeout_time=cycles_ns(40_000), timeout_unit="ns")
async def test_victim_reopened_beside_wide_layers(dut):
    """A victim aborted beside wide layers and reopened 3,000 cycles after them: 2.2 times solo."""
    env = Env(dut, seed=491)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    victim, aggressor, victim_layers, wide = late_victim_layers(env)

    # Time the victim alone
    await env.open(victim)
    solo_cycles = await time_solo(env, victim, victim_layers[0])

    # Start both, then abort the victim
    await env.open(aggressor)
    env.recording = True
    started = env.cycle
    await env.post(victim, [victim_layers[1]])
    await env.post(aggressor, wide)
    await ClockCycles(dut.clk, LATE_ABORT)
    await kill_victim(env, victim, False, victim_layers[1])

    # Reopen the victim and time a fresh layer
    await ClockCycles(dut.clk, max(0, started + AGGRESSOR_LEAD - env.cycle))
    await reopen(env, victim, False)
    await time_beside(env, victim, aggressor, victim_layers[2], solo_cycles)
