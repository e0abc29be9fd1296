# Interval order in combination, completion after the rows

import cocotb
from cocotb.triggers import ClockCycles

from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import bf16_layer, gcn_int8
from port_trace import ResponseTrace, TileTrace, WriteTrace, expected_spans
from test_reduced import AGGREGATIONS, _seed, _shape

LAYER_CYCLES = 40_000

# One work unit per turn, so that the intervals of the contexts take turns in combination
QUANTUM = 64
WU_CAP = 64

# QUANTUM, port timing, the neighbours' read bucket (rate in beats per 16 cycles, depth) and
# their layers (nv, flen_in, flen_out) in each round of the record test. At WU_CAP 64 context
# 0's 35 vertices take three or four work units, each charged 520 for its group. The
# read-limited neighbours close an interval with every work unit and are served between them,
# so each work unit of context 0 is an interval of its own, and the next can be ready while the
# one before is still in combination.
NEIGHBOUR_ROUNDS = (
    (512, False, (16, 128), ((96, 16, 16), (64, 16, 32))),
    (256, True, (16, 128), ((96, 16, 16), (64, 8, 16))),
    (512, True, (32, 96), ((128, 16, 16),)),
    (256, False, (16, 128), ((96, 4, 8), (48, 16, 16))),
)
RECORD_WU_CAP = 64

RANDOM_PORTS = Timing(read_latency=(20, 170), write_latency=(10, 120), ar_stall=0.2,
                      aw_stall=0.2, w_stall=0.2, r_gap=0.2, b_gap=0.2)


async def _start(dut, seed, timing=None, quantum=QUANTUM, wu_cap=WU_CAP):
    env = Env(dut, seed=seed)
    await env.start()
    await env.write_ok(regs.QUANTUM, quantum)
    await env.write_ok(regs.WU_CAP, wu_cap)
    if timing is not None:
        for port in env.ports:
            port.set_timing(timing)
    env.log.info("seed %d, QUANTUM %d, WU_CAP %d, %s ports", seed, quantum, wu_cap,
                 "random" if timing else "fixed")
    env.traces = (TileTrace(env), WriteTrace(env), ResponseTrace(env))
    return (env,) + env.traces


async def _restart(env, seed, timing=None, quantum=QUANTUM, wu_cap=WU_CAP):
    """Reset block and memory for the next round of a test, with new traces."""
    for trace in env.traces:
        trace.task.cancel()
    await env.reset_all()
    env.contexts.clear()
    env.streams.clear()
    env.rng.seed(seed)
    await env.write_ok(regs.QUANTUM, quantum)
    await env.write_ok(regs.WU_CAP, wu_cap)
    for port in env.ports:
        port.set_timing(timing or Timing())
    env.log.info("seed %d, QUANTUM %d, WU_CAP %d, %s ports", seed, quantum, wu_cap,
                 "random" if timing else "fixed")
    env.traces = (TileTrace(env), WriteTrace(env), ResponseTrace(env))
    return (env,) + env.traces


def _interleaved(tiles, ctx):
    """Pairs of intervals of one context whose tile beats overlap in time."""
    spans = sorted((span for span in tiles.spans if span.ctx == ctx and span.last is not None),
                   key=lambda span: span.first)
    return [(earlier, later) for index, earlier in enumerate(spans) for later in spans[index + 1:]
            if later.first <= earlier.last]


async def _post_all(env, rings):
    for context, descs in rings:
        for desc in descs:
            env.log.info("context %d: %s", context.ctx, _shape(desc))
        await env.post(context, descs)


async def _wait_all(env, contexts, cycles, responses=None, idle=None):
    """Wait until every context has completed its layers, under two cycle watchdogs.

    cycles bounds the whole wait. With responses given, the wait also fails once neither port
    has taken a write burst or given a response for idle cycles while a layer is left.
    """
    start = env.cycle
    while True:
        left = []
        for context in contexts:
            done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
            fault = await env.read_ok(regs.ctx_reg(context.ctx, regs.FAULT))
            if done < context.expected_done and not fault:
                left.append(f"context {context.ctx} at {done} of {context.expected_done}")
        if not left:
            env.log.info("every context done at cycle %d", env.cycle)
            return
        if env.cycle - start > cycles:
            if responses is not None:
                for context in contexts:
                    mine = [burst.accepted for burst in responses.bursts
                            if burst.user == context.stream]
                    env.log.info("context %d: %d write bursts, last taken at cycle %s",
                                 context.ctx, len(mine), max(mine, default=None))
            raise AssertionError(f"watchdog: {', '.join(left)} after {cycles} cycles")
        if responses is not None and idle is not None:
            moves = [burst.accepted for burst in responses.bursts]
            moves += [burst.answered for burst in responses.bursts if burst.answered]
            last = max(moves + [start])
            if env.cycle - last > idle:
                raise AssertionError(f"watchdog: no write burst taken or answered at either "
                                     f"port since cycle {last}, {env.cycle - last} cycles, with "
                                     f"{', '.join(left)}")
        await ClockCycles(env.dut.clk, 200)


async def _check_all(env, tiles, writes, responses, rings):
    """Check order, completion and every output byte of each context; return the problems."""
    await ClockCycles(env.dut.clk, 8)
    problems = []
    for context, descs in rings:
        for earlier, later in _interleaved(tiles, context.ctx):
            problems.append(f"context {context.ctx}: interval combined at cycles {later.first}.."
                            f"{later.last} while its earlier interval ran {earlier.first}.."
                            f"{earlier.last}")
        problems += responses.check_records(context, descs)
        for problem in writes.check_bytes(context, expected_spans(context, descs)):
            problems.append(f"context {context.ctx} write trace: {problem}")
        try:
            await env.check_context(context)
        except AssertionError as failure:
            problems.append(str(failure).splitlines()[0])
    env.log.info("intervals taken by bw_comb (context/half@cycle): %s", " ".join(
        f"{ctx}/{half}@{cycle}" for cycle, ctx, half in tiles.intervals_taken))
    env.log.info("tile spans: %s", tiles.summary())
    for problem in problems:
        env.log.error("%s", problem)
    if env.errors:
        problems.append(f"{len(env.errors)} port check errors, first: {env.errors[0]}")
    return problems


def _bf16_ring(env, context, seed, count, nv_range, lengths):
    """BF16 layers of every aggregation in turn, each with its own rows and outputs."""
    rng = env.rng
    descs = []
    for index in range(count):
        agg = AGGREGATIONS[(context.ctx + index) % len(AGGREGATIONS)]
        flen_in, flen_out = rng.choice(lengths), rng.choice(lengths)
        readout = regs.RO_SUM if index == 1 else regs.RO_NONE
        descs.append(bf16_layer(env, context, rng.randint(*nv_range), flen_in, flen_out,
                                seed + 10 * index, agg=agg, self_loop=index % 2,
                                act=regs.ACT_NONE, readout=readout))
    return descs


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_order_four_contexts_bf16(dut):
    """Four contexts of small BF16 layers of every aggregation on random port timing: the
    intervals of each context are combined one after the other and every record follows the
    OKAY of its layer's writes."""
    seed = _seed(3701)
    env, tiles, writes, responses = await _start(dut, seed, RANDOM_PORTS)
    contexts = [env.context(ctx) for ctx in range(4)]
    # Draw four layers per context and run the first three, to keep the run short
    rings = [(context, _bf16_ring(env, context, seed + 100 * context.ctx, 4, (40, 90),
                                  (16, 32, 48, 65, 96))[:3])
             for context in contexts]
    for context in contexts:
        await env.open(context)

    # Post every ring at once, so the turns of the contexts interleave from the start
    start = env.cycle
    await _post_all(env, rings)
    await _wait_all(env, contexts, LAYER_CYCLES, responses, idle=6000)
    env.log.info("all layers done in %d cycles", env.cycle - start)
    problems = await _check_all(env, tiles, writes, responses, rings)
    assert not problems, "; ".join(problems[:6])


@cocotb.test(timeout_time=cycles_ns(8 * LAYER_CYCLES), timeout_unit="ns")
async def test_record_after_rows_mean_readout(dut):
    """BF16 MEAN of 35 vertices, 65 to 65, read out by SUM over every vertex beside three other
    contexts: the record is written after every row has its OKAY, and the readout sums all rows.

    Context 0's two intervals can be in bw_comb at once, with intervals of the others between
    them."""
    problems = []
    env = None
    rounds = int(cocotb.plusargs.get("rounds", 2))
    for round_index in range(rounds):
        quantum, random_ports, (rate, depth), shapes = NEIGHBOUR_ROUNDS[
            round_index % len(NEIGHBOUR_ROUNDS)]
        timing = RANDOM_PORTS if random_ports else None
        seed = _seed(3711 + 10 * round_index)
        if env is None:
            env, tiles, writes, responses = await _start(dut, seed, timing, quantum=quantum,
                                                         wu_cap=RECORD_WU_CAP)
        else:
            env, tiles, writes, responses = await _restart(env, seed, timing, quantum=quantum,
                                                           wu_cap=RECORD_WU_CAP)
        contexts = [env.context(ctx) for ctx in range(4)]
        for context in contexts[1:]:
            context.rd_tb = rate | depth << 16
        target = bf16_layer(env, contexts[0], 35, 65, 65, seed, agg=regs.AGG_MEAN, self_loop=1,
                            act=regs.ACT_NONE, readout=regs.RO_SUM)
        assert (target.ro_first, target.ro_last) == (0, 34)
        rings = [(contexts[0], [target])]
        for context in contexts[1:]:
            descs = []
            for index, (nv, flen_in, flen_out) in enumerate(shapes):
                descs.append(bf16_layer(env, context, nv, flen_in, flen_out,
                                        seed + 10 * index + context.ctx,
                                        agg=AGGREGATIONS[(context.ctx + index) % 5]))
            rings.append((context, descs))
        for context in contexts:
            await env.open(context)

        # Post context 0 once the others are being served, so that its turn ends
        start = env.cycle
        await _post_all(env, rings[1:])
        while len(tiles.intervals_taken) < 3 and env.cycle - start < LAYER_CYCLES:
            await ClockCycles(dut.clk, 16)
        await _post_all(env, rings[:1])
        await _wait_all(env, contexts, LAYER_CYCLES, responses, idle=6000)
        env.log.info("round %d: all layers done in %d cycles", round_index, env.cycle - start)
        problems += await _check_all(env, tiles, writes, responses, rings)
        if problems:
            break
    assert not problems, "; ".join(problems[:6])


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_under_aw_hold(dut):
    """Three contexts of 150 to 300 vertices; context 1 is aborted while AW is held low on both
    ports. Context 1 quiesces, and the other two complete with exact outputs once AW is released."""
    seed = _seed(3721)

    # Cut every layer into many short intervals, which pile up on both sides in the hold
    env, tiles, writes, responses = await _start(dut, seed, quantum=QUANTUM, wu_cap=WU_CAP)
    contexts = [env.context(ctx) for ctx in range(3)]

    # Give contexts 0 and 1 alike BF16 layers, so that their intervals take turns on the two
    # sides, and context 2 a short INT8 layer
    rings = [
        (contexts[0], [bf16_layer(env, contexts[0], 300, 64, 64, seed, agg=regs.AGG_SUM_COEF)]),
        (contexts[1], [bf16_layer(env, contexts[1], 250, 64, 64, seed + 1, agg=regs.AGG_MEAN)]),
        (contexts[2], [gcn_int8(env, contexts[2], 150, 16, 16, seed + 2)]),
    ]
    for context in contexts:
        await env.open(context)
    await _post_all(env, rings)

    # Hold AW once contexts 0 and 1 have written rows, so their intervals pile up on both sides
    deadline = env.cycle + LAYER_CYCLES
    while env.cycle < deadline and not all(
            any(burst.user == context.stream for burst in responses.bursts)
            for context in contexts[:2]):
        await ClockCycles(dut.clk, 16)
    assert env.cycle < deadline, "watchdog: contexts 0 and 1 wrote no rows"
    release = env.hold_aw(3000)
    await ClockCycles(dut.clk, 1200)
    victim, layer = contexts[1], rings[1][1][0]
    kill = env.cycle
    await env.write_ok(regs.ctx_reg(victim.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    env.log.info("aborted context 1 at cycle %d, AW released at %d", kill, release)
    taken, status = await env.wait_quiesced(victim, 6000)
    problems = []
    env.log.info("context 1 quiesced %s cycles after the abort, STATUS %#x", taken, status)
    if taken is None:
        problems.append(f"context 1 not quiesced (STATUS {status:#x})")
    done = await env.read_ok(regs.ctx_reg(victim.ctx, regs.DONE_COUNT))
    assert done == 0, "context 1 completed before the abort; make its layer larger"
    victim.expect_kill(regs.FAULT_ABORT, (0, 1),
                       [(layer.x_out, layer.nv * layer.flen_out * layer.esize)])

    # Release and let the others finish, failing once no write moves for 6,000 cycles
    await ClockCycles(dut.clk, max(release - env.cycle, 0))
    try:
        await _wait_all(env, [contexts[0], contexts[2]], 40_000, responses, idle=6000)
    except AssertionError as failure:
        problems.append(str(failure).splitlines()[0])
        env.log.error("%s", failure)
    if problems:
        env.log.info("intervals taken by bw_comb (context/half@cycle): %s", " ".join(
            f"{ctx}/{half}@{cycle}" for cycle, ctx, half in tiles.intervals_taken))
        assert not problems, "; ".join(problems)
    problems = await _check_all(env, tiles, writes, responses, [rings[0], rings[2]])
    await env.check_context(victim)
    assert not problems, "; ".join(problems[:6])


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_wide_bf16_groups_write_limited(dut):
    """BF16 layers whose groups of 32 rows exceed an output-buffer half on three contexts, one of
    them write-limited, each followed by a second layer of the same kind: every layer completes."""
    seed = _seed(3731)
    env, tiles, writes, responses = await _start(dut, seed, quantum=1024, wu_cap=4096)
    sizes = (1 << 20, 1 << 20, 1 << 20, 1 << 20)
    contexts = [env.context(ctx, sizes=sizes) for ctx in range(3)]
    contexts[1].wr_tb = 4 | 512 << 16

    def pair(context, nv, flen_in, flen_out, agg, self_loop, readout):
        descs = []
        for index in range(2):
            desc = bf16_layer(env, context, nv, flen_in, flen_out, seed + 10 * context.ctx + index,
                              agg=agg, self_loop=self_loop, act=regs.ACT_NONE, readout=readout)
            if readout:
                desc = desc.copy(ro_first=nv // 2, ro_last=nv // 2)
            descs.append(desc)
        return descs

    rings = [
        (contexts[0], pair(contexts[0], 57, 17, 881, regs.AGG_SUM, 0, regs.RO_NONE)),
        (contexts[1], pair(contexts[1], 77, 2, 591, regs.AGG_SUM_COEF, 0, regs.RO_SUM)),
        (contexts[2], pair(contexts[2], 62, 4, 992, regs.AGG_SUM, 1, regs.RO_NONE)),
    ]
    for context in contexts:
        await env.open(context)
    start = env.cycle
    await _post_all(env, rings)
    # Context 1 writes about 2,930 beats at 4 per 16 cycles, about 11,700 cycles of its bucket
    # alone, while it shares the engines, so the watchdog allows five times that
    await _wait_all(env, contexts, 60_000, responses, idle=6000)
    env.log.info("all layers done in %d cycles", env.cycle - start)
    problems = await _check_all(env, tiles, writes, responses, rings)
    assert not problems, "; ".join(problems[:6])
