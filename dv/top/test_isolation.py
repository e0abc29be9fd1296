# Isolation of contexts from each other

import cocotb
from cocotb.triggers import ClockCycles
import numpy as np

from graphs import to_csc, uniform_degree
from graphs.generators import spread_columns
from model import regs

from env import ADDRESS_SPACE, Env, Window, cycles_ns
from layers import gcn_int8, powerlaw_int8
from test_top import _quiesce_within

SLOWDOWN_LIMIT = 2.2
SHARED_WAIT = 3.0
SOLO_CYCLES = 100_000
VICTIM_VERTICES = 400
LAYER_CYCLES = 40_000
REOPEN_CYCLES = 15_000


def token_bucket(rate, depth):
    return rate | depth << 16


def bucket_excess(requests, rate, depth):
    """Largest amount by which read beats in one span of T cycles exceed depth + rate * ceil(T / 16).

    requests holds (cycle, beats) in cycle order. Returns (excess, first cycle, last cycle)
    of the worst span, with an excess of zero or less when every span is within the bound.
    """
    worst = (float("-inf"), 0, 0)
    lowest = None
    total = 0
    for cycle, beats in requests:
        # A span that starts at this request counts from the beats before it
        start = total - rate * cycle / 16
        if lowest is None or start < lowest[0]:
            lowest = (start, cycle)
        total += beats
        # Allow the refills of a whole number of 16-cycle steps, because the bound holds for
        # spans of a multiple of 16 cycles and a shorter span lies inside one of those
        excess = (total - rate * cycle / 16) - lowest[0] - depth - rate
        if excess > worst[0]:
            worst = (excess, lowest[1], cycle)
    return worst


async def time_victim_against(dut, seed, make_aggressor, sizes=None, lead=500):
    """Time a victim layer alone and then next to an aggressor of the same weight.

    Returns (env, victim, aggressor, solo cycles, shared cycles or None). The shared
    run is given SHARED_WAIT times the solo time, so None means a slowdown above that.
    """
    env = Env(dut, seed=seed)
    await env.start()
    victim = env.context(1, stream=0x901, qos=0, weight=4)
    aggressor = env.context(2, stream=0x902, qos=0, weight=4,
                            **({"sizes": sizes} if sizes else {}))
    graph = uniform_degree(VICTIM_VERTICES, 8, seed=seed)
    solo = gcn_int8(env, victim, VICTIM_VERTICES, 128, 64, seed, graph=graph)
    again = gcn_int8(env, victim, VICTIM_VERTICES, 128, 64, seed + 1, graph=graph)
    attack = make_aggressor(env, aggressor)
    await env.open(victim)
    await env.open(aggressor)

    # Time the victim alone
    start = env.cycle
    await env.post(victim, [solo])
    await env.wait_done(victim, SOLO_CYCLES)
    solo_cycles = env.cycle - start
    env.log.info("victim alone took %d cycles", solo_cycles)

    # Time the victim with the aggressor started first
    env.recording = True
    env.log.info("starting the aggressor: nv %d, flen %d to %d", attack.nv, attack.flen_in,
                 attack.flen_out)
    await env.post(aggressor, [attack])
    await ClockCycles(dut.clk, lead)
    start = env.cycle
    await env.post(victim, [again])
    limit = int(SHARED_WAIT * solo_cycles)
    shared_cycles = None
    try:
        await env.wait_done(victim, limit)
        shared_cycles = env.cycle - start
    except AssertionError as error:
        env.log.info("victim not done after %d cycles: %s", limit, error)
    env.recording = False
    if shared_cycles is None:
        env.log.info("victim with aggressor: more than %d cycles, ratio above %.1f (limit %.1f)",
                     limit, SHARED_WAIT, SLOWDOWN_LIMIT)
    else:
        env.log.info("victim with aggressor %d cycles, ratio %.2f (limit %.1f)", shared_cycles,
                     shared_cycles / solo_cycles, SLOWDOWN_LIMIT)
        await env.check_context(victim)
    aggressor_done = await env.read_ok(regs.ctx_reg(aggressor.ctx, regs.DONE_COUNT))
    env.log.info("aggressor DONE_COUNT %d when the victim was measured", aggressor_done)
    return env, victim, aggressor, solo_cycles, shared_cycles


def check_slowdown(solo_cycles, shared_cycles):
    assert shared_cycles is not None, (
        f"victim not done within {SHARED_WAIT} times its solo time of {solo_cycles} cycles")
    ratio = shared_cycles / solo_cycles
    assert ratio <= SLOWDOWN_LIMIT, f"victim slowed {ratio:.2f} times, limit {SLOWDOWN_LIMIT}"


@cocotb.test(timeout_time=cycles_ns(500_000), timeout_unit="ns")
async def test_victim_wide_aggressor(dut):
    """A victim of degree 8 (128 to 64) within 2.2 times solo next to a 1,024 to 1,024 layer of degree 1."""
    def wide(env, context):
        graph = uniform_degree(512, 1, seed=302)
        return gcn_int8(env, context, 512, 1024, 1024, 302, graph=graph)

    env, _, _, solo_cycles, shared_cycles = await time_victim_against(
        dut, 301, wide, sizes=(1 << 20, 1 << 20, 2 << 20, 1 << 20))
    env.finish()
    check_slowdown(solo_cycles, shared_cycles)


@cocotb.test(timeout_time=cycles_ns(500_000), timeout_unit="ns")
async def test_victim_read_throttled(dut):
    """A victim within 2.2 times solo next to an aggressor read-throttled to 8 beats per 16 cycles.

    The aggressor's read beats, counted at the ports when each request is accepted, must
    stay within depth + rate * T / 16 in every span of T cycles.
    """
    rate, depth = 8, 512

    def throttled(env, context):
        context.rd_tb = token_bucket(rate, depth)
        graph = uniform_degree(2000, 8, seed=312)
        return gcn_int8(env, context, 2000, 500, 64, 312, graph=graph)

    env, _, aggressor, solo_cycles, shared_cycles = await time_victim_against(
        dut, 311, throttled, sizes=(1 << 20, 2 << 20, 1 << 20, 1 << 20))

    # Check the aggressor's read beats against its bucket
    reads = sorted((cycle, beats) for cycle, _, user, _, beats in env.requests
                   if user == aggressor.stream)
    total = sum(beats for _, beats in reads)
    span = reads[-1][0] - reads[0][0] + 1 if reads else 0
    env.log.info("aggressor read %d beats in %d requests over %d cycles (%.2f beats per 16 cycles)",
                 total, len(reads), span, 16 * total / span if span else 0.0)
    assert reads, "the aggressor issued no read"
    excess, first, last = bucket_excess(reads, rate, depth)
    env.log.info("aggressor's worst span %d..%d exceeds depth + rate * T / 16 by %.1f beats",
                 first, last, excess)
    env.finish()
    problems = []
    if excess > 0:
        problems.append(f"aggressor read {excess:.1f} beats above depth {depth} + rate {rate} "
                        f"* T / 16 in cycles {first}..{last}")
    try:
        check_slowdown(solo_cycles, shared_cycles)
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


@cocotb.test(timeout_time=cycles_ns(500_000), timeout_unit="ns")
async def test_victim_write_throttled(dut):
    """A victim within 2.2 times solo next to an aggressor write-throttled to 1 beat per 16 cycles."""
    def throttled(env, context):
        context.wr_tb = token_bucket(1, 64)
        graph = uniform_degree(1024, 4, seed=322)
        return gcn_int8(env, context, 1024, 128, 1024, 322, graph=graph)

    env, _, _, solo_cycles, shared_cycles = await time_victim_against(
        dut, 321, throttled, sizes=(1 << 20, 1 << 20, 1 << 20, 2 << 20))
    env.finish()
    check_slowdown(solo_cycles, shared_cycles)


async def finish_aggressor(env, aggressor):
    """Check that the aggressor outlasted the victim, then run it to its end against the model."""
    done = await env.read_ok(regs.ctx_reg(aggressor.ctx, regs.DONE_COUNT))
    assert done == 0, "the aggressor finished before the victim, so the victim ran alone for part of its layer"
    posted = env.cycle
    env.recording = True
    await env.wait_done(aggressor, 400_000)
    env.recording = False
    env.log.info("aggressor finished %d cycles after the victim", env.cycle - posted)
    await env.check_context(aggressor)
    env.finish()


HIT_VERTICES = 2048
HIT_ROWS = 128
HIT_DEGREE = 32


@cocotb.test(timeout_time=cycles_ns(600_000), timeout_unit="ns")
async def test_victim_dense_hit_aggressor(dut):
    """A victim within 2.2 times solo next to a dense aggressor whose work units hit in the input buffer.

    The aggressor has 2,048 vertices of 32 in-edges each, all drawn from rows 0 to 127, so an
    interval of 1,024 vertices is about eight work units of which only the first reads rows.
    Every later unit's rows are resident when it is loaded, which is where a limit on owed
    engine time can let the aggressor load the most ahead of the victim. Its 128-byte rows and
    its 2,048 vertices, one window of sources, let its units count half after their row pass.
    """
    def dense(env, context):
        graph = spread_columns(HIT_VERTICES, ((0, HIT_VERTICES),), degree=HIT_DEGREE,
                               rows=(0, HIT_ROWS), seed=332)
        return gcn_int8(env, context, HIT_VERTICES, 128, 64, 332, graph=graph)

    # Post the victim once the aggressor runs several units ahead on resident rows
    env, _, aggressor, solo_cycles, shared_cycles = await time_victim_against(
        dut, 331, dense, sizes=(2 << 20, 1 << 20, 1 << 20, 1 << 20), lead=8_000)
    await finish_aggressor(env, aggressor)
    check_slowdown(solo_cycles, shared_cycles)


@cocotb.test(timeout_time=cycles_ns(600_000), timeout_unit="ns")
async def test_victim_after_hub_row_passes(dut):
    """A victim within 2.2 times solo, posted once the hub aggressor's pieces have made their row passes.

    The aggressor is the power-law layer with four hubs of 6,000 in-edges of the victim
    target test. The victim is posted 3,000 cycles after it, rather than 500, so it can arrive
    behind pieces whose row passes have finished, which the owed time counts at half.
    """
    def hubs(env, context):
        return powerlaw_int8(env, context, 2000, 128, 64, 223, hubs=4, hub_degree=6000)

    env, _, aggressor, solo_cycles, shared_cycles = await time_victim_against(
        dut, 351, hubs, lead=3_000)
    await finish_aggressor(env, aggressor)
    check_slowdown(solo_cycles, shared_cycles)


RUN_VERTICES = 6144
RUN_WINDOWS = 6
RUN_HEIGHT = 1024
RUN_ROWS = 32


def one_term_runs(nv, windows, height, rows, seed):
    """One in-edge of every vertex from the first rows of each band of height rows.

    Windows of height rows then hold one term of each destination, and the few rows of a
    band stay in the input buffer across the work units of an interval.
    """
    rng = np.random.default_rng(seed)
    sources = np.concatenate([band * height + rng.integers(0, rows, nv) for band in range(windows)])
    destinations = np.tile(np.arange(nv), windows)
    return to_csc(sources, destinations, nv, keep_multi=True)


@cocotb.test(timeout_time=cycles_ns(600_000), timeout_unit="ns")
async def test_victim_single_term_runs(dut):
    """A victim within 2.2 times solo next to an aggressor whose runs are all one term long.

    The aggressor's rows are 100 INT8 elements (slot stride 3, windows of 1,024 rows) and every
    vertex takes one in-edge from the first 32 rows of each of six bands of 1,024 rows, without
    a self loop. Each destination therefore has one term per window, which no pair beat can
    carry at this row length, so the engine applies about one term per cycle, the rate of the
    aggregation estimate, although the rows of every unit after the first of an interval are
    already in the input buffer.
    """
    def single_runs(env, context):
        graph = one_term_runs(RUN_VERTICES, RUN_WINDOWS, RUN_HEIGHT, RUN_ROWS, seed=342)
        return gcn_int8(env, context, RUN_VERTICES, 100, 64, 342, graph=graph, self_loop=0)

    env, _, aggressor, solo_cycles, shared_cycles = await time_victim_against(
        dut, 341, single_runs, sizes=(1 << 20, 1 << 20, 1 << 20, 1 << 20), lead=5_000)
    await finish_aggressor(env, aggressor)
    check_slowdown(solo_cycles, shared_cycles)


@cocotb.test(timeout_time=cycles_ns(200_000), timeout_unit="ns")
async def test_back_to_back_slow_records(dut):
    """Twelve single-unit layers on one context with slow completion records, next to another context.

    PORT_MASK sends the records to port 0 and the layers' outputs to port 1, so the
    outputs are acknowledged while the records wait and the completions queue up.
    """
    env = Env(dut, seed=331)
    await env.start()
    await env.write_ok(regs.PORT_MASK, 0x8)
    env.port_mask = 0x8
    busy = env.context(3, stream=0x933, qos=1, weight=2, ring_size=16, cq_size=16)
    other = env.context(4, stream=0x944, qos=2, weight=2)
    layers = []
    for index in range(12):
        graph = uniform_degree(16, 4, seed=331 + index)
        layer = gcn_int8(env, busy, 16, 32, 16, 331 + index, graph=graph)

        # Keep every output row on port 0's complement (address bit 10 set)
        layers.append(layer.copy(x_out=0x10400 + 0x800 * index))
    running = gcn_int8(env, other, 300, 128, 64, 345)
    records = busy.bus(regs.WIN_FEAT_OUT, busy.cq_base)
    env.slow_writes.append((records, records + 64 * busy.cq_size, 6_000))
    await env.open(busy)
    await env.open(other)

    start = env.cycle
    await env.post(other, [running])
    await env.post(busy, layers)
    env.log.info("posted 12 layers with completion records slowed by 6,000 cycles")
    await env.wait_done(other, LAYER_CYCLES * 2)
    env.log.info("other context done after %d cycles", env.cycle - start)
    # Records of one context are written one at a time, so twelve take twelve slow round trips
    try:
        await env.wait_done(busy, 12 * 6_000 + 30_000)
    except AssertionError as error:
        await describe_records(env, busy)
        raise error
    env.log.info("12 layers done after %d cycles", env.cycle - start)
    await env.check_context(busy)
    await env.check_context(other)
    env.finish()


async def describe_records(env, context):
    """Log the ring head, status and the completion records found in memory."""
    base = regs.ctx_reg(context.ctx, 0)
    head = await env.read_ok(base + regs.RING_HEAD)
    status = await env.read_ok(base + regs.STATUS)
    records = context.bus(regs.WIN_FEAT_OUT, context.cq_base)
    counts = []
    for slot in range(context.cq_size):
        word = int.from_bytes(env.memory.read(records + 64 * slot + 8, 4), "little")
        counts.append(word)
    env.log.info("context %d: RING_HEAD %d, STATUS %#x, DONE_COUNT word of each record slot %s",
                 context.ctx, head, status, counts)


async def _abort_and_reopen(env, context, bystander, stale, fresh, write_bucket=None):
    """Abort a context, check it quiesces, let the bystander finish, then reopen and rerun it.

    write_bucket, when given, replaces the context's WR_TB for the reopened run.
    """
    base = regs.ctx_reg(context.ctx, 0)
    env.log.info("aborting context %d with %d transactions outstanding", context.ctx,
                 sum(port.outstanding(context.stream) for port in env.ports))
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_ABORT)
    await _quiesce_within(env, context)
    done = await env.read_ok(base + regs.DONE_COUNT)
    assert done == 0, "the aborted layer completed before the abort; make it larger"
    context.expect_kill(regs.FAULT_ABORT, (0, 1), [(stale.x_out, stale.nv * stale.flen_out)])
    await env.wait_done(bystander, LAYER_CYCLES * 2)
    await env.check_context(context)
    await env.check_context(bystander)

    # Reopen the context and run a fresh layer through the freed resources
    await env.write_ok(base + regs.CTRL, 0)
    if write_bucket is not None:
        context.wr_tb = write_bucket
    await env.open(context)
    env.requests.clear()
    env.recording = True
    start = env.cycle
    writes = env.port_counts("write")
    await env.post(context, [fresh])
    try:
        await env.wait_done(context, REOPEN_CYCLES)
    except AssertionError as error:
        status = await env.read_ok(base + regs.STATUS)
        head = await env.read_ok(base + regs.RING_HEAD)
        env.log.info("reopened context: STATUS %#x, RING_HEAD %d, write bursts %s before the "
                     "layer and %s now", status, head, writes, env.port_counts("write"))
        raise error
    env.log.info("reopened context ran its layer in %d cycles", env.cycle - start)
    env.recording = False
    await env.check_context(context)


@cocotb.test(timeout_time=cycles_ns(150_000), timeout_unit="ns")
async def test_abort_waiting_on_bucket(dut):
    """Abort of a context that waits on its read bucket: quiesced, reservation freed, others unaffected."""
    rate, depth = 1, 512
    env = Env(dut, seed=341)
    await env.start()
    throttled = env.context(1, stream=0x951, qos=0, weight=4)
    throttled.rd_tb = token_bucket(rate, depth)
    bystander = env.context(2, stream=0x952, qos=0, weight=4)
    stale = gcn_int8(env, throttled, 600, 128, 64, 341)
    fresh = gcn_int8(env, throttled, 40, 32, 16, 342)
    good = gcn_int8(env, bystander, 400, 128, 64, 343)
    await env.open(throttled)
    await env.open(bystander)
    env.recording = True
    await env.post(throttled, [stale])
    await env.post(bystander, [good])

    # Wait until the throttled context has spent its depth and sits on its bucket
    deadline = env.cycle + 20_000
    while env.cycle < deadline:
        beats = sum(beats for _, _, user, _, beats in env.requests if user == throttled.stream)
        if beats >= depth:
            break
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 400)
    beats = sum(beats for _, _, user, _, beats in env.requests if user == throttled.stream)
    env.log.info("throttled context read %d beats before the abort", beats)
    assert beats >= depth, f"throttled context read only {beats} beats in 20,000 cycles"
    await _abort_and_reopen(env, throttled, bystander, stale, fresh)

    # Check the reopened context's reads against its bucket
    reads = sorted((cycle, beats) for cycle, _, user, _, beats in env.requests
                   if user == throttled.stream)
    excess, first, last = bucket_excess(reads, rate, depth)
    env.log.info("reopened context: %d reads, worst excess over its bucket %.1f beats", len(reads),
                 excess)
    assert excess <= 0, f"reopened context read {excess:.1f} beats above its bucket ({first}..{last})"
    env.finish()


@cocotb.test(timeout_time=cycles_ns(150_000), timeout_unit="ns")
async def test_abort_holding_output_buffer(dut):
    """Abort of a write-throttled context holding output-buffer space: quiesced, region freed."""
    env = Env(dut, seed=351)
    await env.start()
    throttled = env.context(1, stream=0x961, qos=0, weight=4,
                            sizes=(1 << 20, 1 << 20, 1 << 20, 2 << 20))
    throttled.wr_tb = token_bucket(1, 16)
    bystander = env.context(2, stream=0x962, qos=0, weight=4)
    stale = gcn_int8(env, throttled, 600, 64, 1024, 351)
    fresh = gcn_int8(env, throttled, 40, 32, 16, 352)
    good = gcn_int8(env, bystander, 400, 128, 64, 353)
    await env.open(throttled)
    await env.open(bystander)
    await env.post(throttled, [stale])

    # Wait until the throttled context writes at its bucket rate, so its rows queue behind it
    deadline = env.cycle + 40_000
    history = []
    while env.cycle < deadline:
        history.append(sum(port.write_count for port in env.ports))
        if len(history) > 8 and history[-1] >= 8 and history[-1] - history[-9] <= 8:
            break
        await ClockCycles(dut.clk, 128)
    writes = history[-1]
    env.log.info("throttled context issued %d write bursts, %d in the last 1,024 cycles",
                 writes, writes - history[max(0, len(history) - 9)])
    assert writes >= 8, f"throttled context issued only {writes} write bursts"
    await env.post(bystander, [good])
    await ClockCycles(dut.clk, 500)
    # Reopen without the write throttle, so a debt left in the bucket cannot stall the layer
    await _abort_and_reopen(env, throttled, bystander, stale, fresh,
                            write_bucket=token_bucket(0, 512))
    env.finish()


async def _write_checked(env, address, value, label, refusals):
    resp = await env.write(address, value)
    if resp != 0:
        refusals.append(f"{label} answered {resp}")
    return resp


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_window_wraps_top(dut):
    """A graph window whose base plus length passes 2^48 is refused and never reaches a port."""
    env = Env(dut, seed=361)
    await env.start()
    wrapping = env.context(5, stream=0x975, qos=0, weight=1)
    bystander = env.context(6, stream=0x976, qos=0, weight=1)
    good = gcn_int8(env, bystander, 200, 64, 32, 361)
    await env.open(bystander)
    env.recording = True
    await env.post(bystander, [good])

    # Open the other registers first, then write a graph window of 8 KB whose second half
    # lies past the top of the address space
    wrapping.windows[regs.WIN_GRAPH] = Window(0, 0)
    wrapping.ring_base = 4096
    await env.open(wrapping, enable=False)
    top_window = Window(ADDRESS_SPACE - 4096, 8192)
    wrapping.windows[regs.WIN_GRAPH] = top_window
    base = regs.ctx_reg(wrapping.ctx, 0)
    granule = top_window.base // regs.GRANULE
    written = (granule, top_window.length // regs.GRANULE)
    refusals = []
    await _write_checked(env, base + regs.win_reg(regs.WIN_GRAPH, regs.WIN_BASE_LO),
                         granule & 0xFFFFFFFF, "WIN_BASE_LO", refusals)
    await _write_checked(env, base + regs.win_reg(regs.WIN_GRAPH, regs.WIN_BASE_HI),
                         granule >> 32, "WIN_BASE_HI", refusals)
    await _write_checked(env, base + regs.win_reg(regs.WIN_GRAPH, regs.WIN_LEN),
                         written[1], "WIN_LEN", refusals)
    window_errors = list(refusals)
    held = ((await env.read_ok(base + regs.win_reg(regs.WIN_GRAPH, regs.WIN_BASE_LO)))
            | (await env.read_ok(base + regs.win_reg(regs.WIN_GRAPH, regs.WIN_BASE_HI))) << 32,
            await env.read_ok(base + regs.win_reg(regs.WIN_GRAPH, regs.WIN_LEN)))
    env.log.info("graph window registers hold base %#x, length %#x granules (written %#x, %#x)",
                 *held, *written)
    await _write_checked(env, base + regs.CTRL, regs.CTRL_ENABLE, "CTRL.ENABLE", refusals)
    status = await env.read_ok(base + regs.STATUS)
    env.log.info("error responses: %s; STATUS %#x", refusals or "none", status)

    # Ring a doorbell whatever happened and watch both ports
    await env.write(base + regs.RING_TAIL, 1)
    await ClockCycles(dut.clk, 3_000)
    await env.wait_done(bystander, LAYER_CYCLES)
    env.recording = False
    await env.check_context(bystander)
    stray = [address for _, _, user, address, _ in env.requests if user == wrapping.stream]
    window_refused = held[0] + held[1] <= ADDRESS_SPACE // regs.GRANULE
    opened = bool(status & regs.STATUS_OPEN)
    env.log.info("window refused when written: %s, context opened: %s, requests at the ports: %d",
                 window_refused, opened, len(stray))
    problems = []
    if stray:
        problems.append(f"{len(stray)} requests of the wrapping context reached a port, first at "
                        f"{stray[0]:#x}")
    if not window_refused and opened:
        problems.append(f"the wrapping window was refused neither when written nor when the "
                        f"context was opened (STATUS {status:#x})")
    if window_refused and not window_errors:
        problems.append(f"the window registers hold {held[0]:#x}, {held[1]:#x} instead of the "
                        f"written {written[0]:#x}, {written[1]:#x} without an error response")
    if window_errors and not window_refused:
        problems.append(f"{window_errors} but the registers took the wrapping window")
    assert not problems, "; ".join(problems)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_window_ends_at_top(dut):
    """A context whose feat_out window ends exactly at 2^48 runs a layer normally."""
    env = Env(dut, seed=371)
    await env.start()
    sizes = (1 << 20, 1 << 20, 1 << 20, 1 << 20)
    span = sum(sizes) + 3 * 4096 * 4
    context = env.context(0, stream=0x980, qos=0, weight=1, sizes=sizes,
                          region=ADDRESS_SPACE - span)
    assert context.windows[regs.WIN_FEAT_OUT].end() == ADDRESS_SPACE
    layer = gcn_int8(env, context, 200, 64, 32, 371)
    layer = layer.copy(x_out=context.windows[regs.WIN_FEAT_OUT].length - 200 * 32)
    await env.open(context)
    await env.post(context, [layer])
    await env.wait_done(context, LAYER_CYCLES)
    await env.check_context(context)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(80_000), timeout_unit="ns")
async def test_reopen_full_read_bucket(dut):
    """A context aborted after spending its read bucket reopens with the bucket full and reads its depth at once.

    The reopened context must issue at least three quarters of its depth in read beats within
    2,000 cycles of its first read, which an empty bucket refilled at 1 beat per 16 cycles
    since the abort could not give, and must still keep depth + rate * T / 16.
    """
    rate, depth, window = 1, 512, 2_000
    env = Env(dut, seed=361)
    await env.start()
    throttled = env.context(1, stream=0x971, qos=0, weight=4)
    throttled.rd_tb = token_bucket(rate, depth)
    stale = gcn_int8(env, throttled, 600, 128, 64, 361)
    # The fresh layer reads about 800 beats, more than the depth
    fresh = gcn_int8(env, throttled, 120, 128, 64, 362)
    await env.open(throttled)
    env.recording = True
    await env.post(throttled, [stale])

    # Wait until the context has spent its depth and reads at its rate
    deadline = env.cycle + 20_000
    while env.cycle < deadline:
        beats = sum(beats for _, _, user, _, beats in env.requests if user == throttled.stream)
        if beats >= depth:
            break
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 400)
    beats = sum(beats for _, _, user, _, beats in env.requests if user == throttled.stream)
    env.log.info("throttled context read %d beats before the abort", beats)
    assert beats >= depth, f"throttled context read only {beats} beats in 20,000 cycles"

    # Abort, quiesce, close and reopen at once
    base = regs.ctx_reg(throttled.ctx, 0)
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_ABORT)
    aborted = env.cycle
    await _quiesce_within(env, throttled)
    throttled.expect_kill(regs.FAULT_ABORT, (0, 1), [(stale.x_out, stale.nv * stale.flen_out)])
    await env.check_context(throttled)
    await env.write_ok(base + regs.CTRL, 0)
    await env.open(throttled)
    env.log.info("reopened %d cycles after the abort", env.cycle - aborted)
    env.requests.clear()
    await env.post(throttled, [fresh])

    # Count the read beats of the first window after the first read
    deadline = env.cycle + 2_000
    while env.cycle < deadline and not any(user == throttled.stream for _, _, user, _, _ in env.requests):
        await ClockCycles(dut.clk, 4)
    first = min((cycle for cycle, _, user, _, _ in env.requests if user == throttled.stream), default=None)
    assert first is not None, "the reopened context issued no read in 2,000 cycles"
    await ClockCycles(dut.clk, window)
    early = sum(beats for cycle, _, user, _, beats in env.requests
                if user == throttled.stream and cycle < first + window)
    env.log.info("reopened context read %d beats in the %d cycles after its first read", early, window)
    await env.wait_done(throttled, REOPEN_CYCLES)
    env.recording = False
    await env.check_context(throttled)

    reads = sorted((cycle, beats) for cycle, _, user, _, beats in env.requests if user == throttled.stream)
    excess, span_first, span_last = bucket_excess(reads, rate, depth)
    env.log.info("reopened context: %d reads, worst excess over its bucket %.1f beats", len(reads), excess)
    env.finish()
    assert early >= depth * 3 // 4, f"only {early} read beats in {window} cycles from a full bucket of {depth}"
    assert excess <= 0, f"reopened context read {excess:.1f} beats above its bucket ({span_first}..{span_last})"
