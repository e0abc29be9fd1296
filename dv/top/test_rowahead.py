# Row stream ahead of the edge stream

import cocotb
from cocotb.triggers import ClockCycles

from graphs import uniform_degree
from graphs.generators import growing_reach, spread_columns
from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import int8_layer_on_rows
from port_trace import RequestTrace, WriteTrace, expected_spans

LAYER_CYCLES = 60_000

# Killed context: one long layer of three intervals at flen_in 256 (V_MAX 512)
KILLED_VERTICES = 1536
KILLED_LEAD = 512
KILLED_FLEN = 256

# Rows first used by the second interval; the kill waits for a request of one of them
AHEAD_ROW = 1100
FAULT_ROW = 1400
AHEAD_READS = 16

# Bystander with the same row stride, so both share one input-buffer geometry
BYSTANDER_VERTICES = 768

# Layer after the reopen: the killed layer's rows 0 .. 1,023, rewritten
REOPEN_VERTICES = 1024


def geometry(flen_in, esize=1):
    """Slot stride S, slot count N and window height H of the input buffer for a row length."""
    length = flen_in * esize
    beats = -(-length // 64)
    stride = beats if length % 64 == 0 else beats + 1
    slots = 1
    while slots * 2 * stride <= 8192 and slots * 2 <= 4096:
        slots *= 2
    return stride, slots, slots // 2


def v_max(flen_in):
    pad = -(-flen_in // 16) * 16
    return min(1024, 131072 // pad)


# Environment

async def _start(dut, seed, quantum=1024, wu_cap=1024):
    env = Env(dut, seed=seed)
    await env.start()
    await env.write_ok(regs.QUANTUM, quantum)
    await env.write_ok(regs.WU_CAP, wu_cap)
    env.log.info("QUANTUM %d, WU_CAP %d", quantum, wu_cap)
    return env, RequestTrace(env), WriteTrace(env)


def _finish(env, problems):
    """Fail on the test's own problems and on every port check error, listed together."""
    if env.errors:
        problems = problems + [f"{len(env.errors)} port check errors, first: {env.errors[0]}"]
    assert not problems, "; ".join(problems[:6])


class FeatureRows:
    """Feature rows of one layer touched by a context's reads, gathered as the trace grows."""

    def __init__(self, requests, context, desc):
        self.requests = requests
        self.context = context
        self.first = context.bus(regs.WIN_FEAT_IN, desc.x_in)
        self.length = desc.flen_in * desc.esize
        self.nv = desc.nv
        self.rows = set()
        self.position = 0

    def update(self):
        trace = self.requests.requests
        for request in trace[self.position:]:
            if request.write or request.user != self.context.stream:
                continue
            offset = request.address - self.first
            if 0 <= offset < self.nv * self.length:
                low = offset // self.length
                high = min(self.nv - 1, (offset + 64 * request.beats - 1) // self.length)
                self.rows.update(range(low, high + 1))
        self.position = len(trace)
        return self.rows

    def highest(self):
        return max(self.update(), default=-1)


def requests_of(requests, context, start, end=None):
    return [request for request in requests.requests if request.user == context.stream
            and request.cycle >= start and (end is None or request.cycle < end)]


async def _wait_until(env, condition, cycles, what):
    """Poll condition every 8 cycles; return the cycle it held, or None at the deadline."""
    deadline = env.cycle + cycles
    while env.cycle < deadline:
        if condition():
            return env.cycle
        await ClockCycles(env.dut.clk, 8)
    env.log.error("%s not reached within %d cycles", what, cycles)
    return None


async def _quiesced_since(env, requests, context, since, report=10_000):
    """Poll STATUS until the context shows quiesced and check the limit from cycle since.

    Returns (problems, cycle seen quiesced). Polling goes on past the limit so that a late
    quiesce is measured.
    """
    address = regs.ctx_reg(context.ctx, regs.STATUS)
    status = 0
    while env.cycle - since <= report:
        status = await env.read_ok(address)
        if status & regs.STATUS_QUIESCED:
            break
    taken = env.cycle - since
    env.log.info("context %d shows quiesced %d cycles after its kill (limit %d), STATUS %#x",
                 context.ctx, taken, regs.QUIESCE_CYCLES, status)
    if not status & regs.STATUS_QUIESCED:
        return [f"context {context.ctx} not quiesced {report} cycles after its kill "
                f"(STATUS {status:#x})"], env.cycle
    last_request = max((request.cycle for request in requests.requests
                        if request.user == context.stream), default=since)
    last_beat = max((cycle for cycle, _, user, _ in env.beats if user == context.stream),
                    default=since)
    env.log.info("context %d: last request %+d cycles and last read beat %+d cycles from the "
                 "kill", context.ctx, last_request - since, last_beat - since)
    problems = []
    if taken > regs.QUIESCE_CYCLES:
        problems.append(f"context {context.ctx} quiesced {taken} cycles after its kill, limit "
                        f"{regs.QUIESCE_CYCLES}")
    outstanding = sum(port.outstanding(context.stream) for port in env.ports)
    if outstanding:
        problems.append(f"context {context.ctx} shows quiesced with {outstanding} transactions "
                        f"outstanding")
    return problems, env.cycle


async def _check(env, context):
    """Check registers and the feat_out window of a context; return the problems."""
    try:
        await env.check_context(context)
    except AssertionError as failure:
        env.log.error("%s", failure)
        return [str(failure).splitlines()[0]]
    return []


def _trace(env, writes, context, descs):
    problems = []
    for problem in writes.check_bytes(context, expected_spans(context, descs)):
        env.log.error("write trace of context %d: %s", context.ctx, problem)
        problems.append(f"context {context.ctx} write trace: {problem}")
    return problems


# Kill while rows run ahead, then reopen on rewritten rows

async def _kill_rows_ahead(dut, seed, fault):
    """Kill a context whose rows of its second interval are in flight while another aggregates.

    The kill is an abort, or with fault an SLVERR on a row that only the second interval
    reads. The killed context must quiesce within the limit, the other context must match
    the model, and after the reopen a layer over rewritten rows must match the new rows.
    """
    env, requests, writes = await _start(dut, seed)
    env.watch_error_beats()
    env.recording = True
    killed = env.context(2, stream=0xB02, qos=1, weight=2)
    other = env.context(5, stream=0xB05, qos=2, weight=1)
    long_layer = int8_layer_on_rows(
        env, killed, growing_reach(KILLED_VERTICES, 4, KILLED_LEAD, seed), KILLED_FLEN, 32, seed)
    other_layer = int8_layer_on_rows(env, other, uniform_degree(BYSTANDER_VERTICES, 4, seed + 1),
                                     KILLED_FLEN, 32, seed + 1)
    stride, slots, height = geometry(KILLED_FLEN)
    env.log.info("killed context %d: %d vertices at flen_in %d (S %d, N %d, H %d, V_MAX %d), "
                 "rows below v + %d; other context %d: %d vertices", killed.ctx,
                 KILLED_VERTICES, KILLED_FLEN, stride, slots, height, v_max(KILLED_FLEN),
                 KILLED_LEAD, other.ctx, BYSTANDER_VERTICES)
    row_bytes = KILLED_FLEN
    fault_start = killed.bus(regs.WIN_FEAT_IN, long_layer.x_in + FAULT_ROW * row_bytes)
    if fault:
        env.error_ranges.append((fault_start, fault_start + row_bytes))
        env.log.info("SLVERR on every read of row %d (%#x)", FAULT_ROW, fault_start)
    await env.open(killed)
    await env.open(other)
    await env.post(killed, [long_layer])
    await env.post(other, [other_layer])
    problems = []

    # Wait for rows of the second interval in flight, or for the error beat on one of them
    rows = FeatureRows(requests, killed, long_layer)
    if fault:
        seen = await _wait_until(env, lambda: bool(env.error_beats), LAYER_CYCLES,
                                 "the error beat")
    else:
        seen = await _wait_until(
            env, lambda: rows.highest() >= AHEAD_ROW
            and env.reads_in_flight(killed, regs.WIN_FEAT_IN) >= AHEAD_READS,
            LAYER_CYCLES, "rows of the second interval in flight")
    if seen is None:
        problems.append("the kill condition was never reached")
    written = [request for request in requests_of(requests, killed, 0) if request.write]
    env.log.info("at cycle %d the killed context has requested rows up to %d, has %d feature "
                 "reads in flight and has written %d output bursts; the other context has %d "
                 "reads in flight", env.cycle, rows.highest(),
                 env.reads_in_flight(killed, regs.WIN_FEAT_IN), len(written),
                 env.reads_in_flight(other))

    # Kill by abort, or take the error beat as the kill
    if fault:
        since = env.error_beats[0][0] if env.error_beats else env.cycle
        killed.expect_kill(regs.FAULT_RD_ERR, (fault_start - fault_start % 128,
                                               fault_start + row_bytes),
                           [(long_layer.x_out, long_layer.nv * long_layer.flen_out)])
    else:
        since = env.cycle
        await env.write_ok(regs.ctx_reg(killed.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
        killed.expect_kill(regs.FAULT_ABORT, (0, 1),
                           [(long_layer.x_out, long_layer.nv * long_layer.flen_out)])
    if env.irq_bits() >> other.ctx & 1:
        problems.append(f"context {other.ctx} completed before the kill; the kill must come "
                        f"while it aggregates")
    found, quiet = await _quiesced_since(env, requests, killed, since)
    problems += found

    # Let the other context finish and check both
    await env.wait_done(other, 2 * LAYER_CYCLES)
    after = requests_of(requests, other, since)
    env.log.info("the other context issued %d requests after the kill", len(after))
    problems += _trace(env, writes, other, other.posted)
    problems += await _check(env, other)
    problems += await _check(env, killed)
    late = requests_of(requests, killed, quiet)
    if late:
        problems.append(f"context {killed.ctx} issued {len(late)} requests after it showed "
                        f"quiesced, first at cycle {late[0].cycle} to {late[0].address:#x}")

    # Reopen on rewritten rows 0 .. 1,023 of the killed layer and run a layer over them
    env.error_ranges.clear()
    await env.write_ok(regs.ctx_reg(killed.ctx, regs.CTRL), 0)
    fresh = int8_layer_on_rows(env, killed, uniform_degree(REOPEN_VERTICES, 4, seed + 2),
                               KILLED_FLEN, 32, seed + 2, x_in=long_layer.x_in)
    await env.open(killed)
    env.log.info("context %d reopened; layer of %d vertices over the same rows with new data",
                 killed.ctx, REOPEN_VERTICES)
    await env.post(killed, [fresh])
    await env.wait_done(killed, 2 * LAYER_CYCLES)
    problems += await _check(env, killed)
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(5 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_rows_ahead(dut):
    """Abort a context with rows of its next interval in flight while another aggregates."""
    await _kill_rows_ahead(dut, 1201, fault=False)


@cocotb.test(timeout_time=cycles_ns(5 * LAYER_CYCLES), timeout_unit="ns")
async def test_fault_rows_ahead(dut):
    """Fault a context by SLVERR on a row read ahead for its next interval while another aggregates."""
    await _kill_rows_ahead(dut, 1211, fault=True)


# Windows of one work unit that wrap onto the slots of an earlier window

WRAP_FLEN = 500
WRAP_VERTICES = 800
WRAP_GROUPS = ((0, 96), (96, 96))


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_flen_500_wrap(dut):
    """flen_in 500: work units whose sources span rows 0 to 799, four windows over two
    windows' worth of slots, so the third window takes the slots of the first."""
    env, requests, writes = await _start(dut, 1221)
    context = env.context(3, stream=0xB13, qos=1, weight=1)
    graph = spread_columns(WRAP_VERTICES, WRAP_GROUPS, degree=10, seed=1221)
    desc = int8_layer_on_rows(env, context, graph, WRAP_FLEN, 16, 1221, self_loop=0)
    env.shrink(context, regs.WIN_FEAT_IN)
    stride, slots, height = geometry(WRAP_FLEN)
    env.log.info("flen_in %d: S %d, N %d, H %d; %d columns of 10 in-edges from rows 0..%d, "
                 "WU_CAP 1024", WRAP_FLEN, stride, slots, height,
                 sum(count for _, count in WRAP_GROUPS), WRAP_VERTICES - 1)
    await env.open(context)
    await env.post(context, [desc])
    await env.wait_done(context, LAYER_CYCLES)
    problems = _trace(env, writes, context, context.posted)
    problems += await _check(env, context)

    # Check that the stimulus reached rows past the slots of the first two windows
    rows = FeatureRows(requests, context, desc).update()
    env.log.info("%d distinct feature rows read, highest %d", len(rows), max(rows, default=-1))
    if not any(row >= slots + height // 2 for row in rows):
        problems.append(f"no feature row at or above {slots + height // 2} was read")
    _finish(env, problems)


# Interval and geometry changes, and reset with rows in flight

@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_geometry_change_next_interval(dut):
    """Two contexts with two layers each back to back at flen_in 256, 500 and 128, so intervals
    change with the next interval's rows in flight and the slot geometry changes between them."""
    env, requests, writes = await _start(dut, 1231, quantum=256, wu_cap=256)
    first = env.context(1, stream=0xB21, qos=1, weight=1)
    second = env.context(6, stream=0xB26, qos=2, weight=1)
    rings = [
        (first, [int8_layer_on_rows(env, first, growing_reach(640, 3, 256, 1231), 256, 32, 1231),
                 int8_layer_on_rows(env, first, spread_columns(320, ((0, 160),), 3, seed=1232),
                                    500, 32, 1232)]),
        (second, [int8_layer_on_rows(env, second, spread_columns(320, ((0, 160),), 3, seed=1233),
                                     500, 32, 1233),
                  int8_layer_on_rows(env, second, growing_reach(384, 3, 128, 1234), 128, 32,
                                     1234)]),
    ]
    for context, descs in rings:
        env.log.info("context %d: layers at flen_in %s", context.ctx,
                     ", ".join(f"{desc.flen_in} ({desc.nv} vertices, geometry S/N/H "
                               f"{'/'.join(map(str, geometry(desc.flen_in)))})" for desc in descs))
        await env.open(context)
    for context, descs in rings:
        await env.post(context, descs)
    for context, _ in rings:
        await env.wait_done(context, 2 * LAYER_CYCLES)
    problems = []
    for context, descs in rings:
        problems += _trace(env, writes, context, descs)
        problems += await _check(env, context)
    _finish(env, problems)


RESET_VERTICES = 1024
RESET_LEAD = 256
RESET_AHEAD_ROW = 800


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_reset_rows_in_flight(dut):
    """Reset block and memory while rows of a context's next interval are in flight beside a
    context of another geometry, then run a layer over the same rows with new data."""
    env, requests, writes = await _start(dut, 1241)
    first = env.context(1, stream=0xB31, qos=1, weight=2)
    second = env.context(6, stream=0xB36, qos=2, weight=1)
    cut = int8_layer_on_rows(env, first, growing_reach(RESET_VERTICES, 4, RESET_LEAD, 1241),
                             256, 32, 1241)
    other = int8_layer_on_rows(env, second, spread_columns(256, ((0, 128),), 4, seed=1242),
                               500, 32, 1242)
    for context in (first, second):
        await env.open(context)
    await env.post(first, [cut])
    await env.post(second, [other])
    problems = []

    # Reset once rows only the second interval reads are requested and reads are in flight
    rows = FeatureRows(requests, first, cut)
    if await _wait_until(env, lambda: rows.highest() >= RESET_AHEAD_ROW
                         and env.reads_in_flight(first) + env.reads_in_flight(second) >= 8,
                         LAYER_CYCLES, "rows of the second interval in flight") is None:
        problems.append("rows of the second interval were never in flight")
    env.log.info("reset at cycle %d with %d and %d reads in flight", env.cycle,
                 env.reads_in_flight(first), env.reads_in_flight(second))
    await env.reset_all()
    released = env.cycle

    # Check the reset values
    for address, (_, reset) in regs.GLOBAL_REGS.items():
        value = await env.read_ok(address)
        if value != reset:
            problems.append(f"global register {address:#06x} reads {value:#x} after reset, "
                            f"expected {reset:#x}")
    for context in (first, second):
        for offset, (_, reset) in regs.CONTEXT_REGS.items():
            value = await env.read_ok(regs.ctx_reg(context.ctx, offset))
            if value != reset:
                problems.append(f"context {context.ctx} register {offset:#04x} reads {value:#x} "
                                f"after reset, expected {reset:#x}")
    await ClockCycles(dut.clk, 200)
    stray = [request for request in requests.requests if request.cycle >= released]
    if stray:
        problems.append(f"{len(stray)} requests after the reset before any context was opened, "
                        f"first to {stray[0].address:#x}")

    # Run a layer over the same rows with new data
    first.dirty_ranges.append((cut.x_out, cut.nv * cut.flen_out))
    fresh = int8_layer_on_rows(env, first, uniform_degree(RESET_VERTICES, 4, 1243), 256, 32, 1243,
                               x_in=cut.x_in)
    await env.open(first)
    await env.post(first, [fresh])
    await env.wait_done(first, 2 * LAYER_CYCLES)
    problems += await _check(env, first)
    _finish(env, problems)


# Kill of a context whose rows wait behind another context's rows

QUEUED_VERTICES = 2048
QUEUED_DEGREE = 6
BEHIND_VERTICES = 1024


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_behind_queued_rows(dut):
    """Abort a context whose first work unit has been fetched and scanned while another
    context's rows of 128 bytes stream ahead of it on a fixed 170-cycle memory."""
    env, requests, writes = await _start(dut, 1251, quantum=1024, wu_cap=4096)
    env.recording = True
    for port in env.ports:
        port.set_timing(Timing(read_latency=(170, 170), write_latency=(170, 170)))
    ahead = env.context(0, stream=0xB40, qos=1, weight=1)
    behind = env.context(4, stream=0xB44, qos=2, weight=1)
    heavy = int8_layer_on_rows(env, ahead, uniform_degree(QUEUED_VERTICES, QUEUED_DEGREE, 1251),
                               128, 16, 1251)
    light = int8_layer_on_rows(env, behind, uniform_degree(BEHIND_VERTICES, 4, 1252), 128, 16,
                               1252)
    for context in (ahead, behind):
        await env.open(context)
    problems = []

    # Start the heavy layer and let its rows flow
    await env.post(ahead, [heavy])
    heavy_rows = FeatureRows(requests, ahead, heavy)
    if await _wait_until(env, lambda: len(heavy_rows.update()) >= 256, LAYER_CYCLES,
                         "feature reads of the heavy layer") is None:
        problems.append(f"context {ahead.ctx} never read 256 feature rows")

    # Post the light layer and wait until its first work unit's rowidx has been read
    await env.post(behind, [light])
    rowidx = behind.bus(regs.WIN_GRAPH, light.rowidx)
    first_unit = rowidx + 4 * 3000

    def fetched():
        return any(request.user == behind.stream and rowidx <= request.address < first_unit
                   and request.address + 64 * request.beats >= first_unit - 64
                   for request in requests.requests[-400:])

    if await _wait_until(env, fetched, LAYER_CYCLES, "rowidx of the first work unit") is None:
        problems.append(f"context {behind.ctx} never read the rowidx of its first work unit")
    await ClockCycles(dut.clk, 400)
    light_rows = FeatureRows(requests, behind, light)
    env.log.info("aborting context %d at cycle %d: it has read %d feature rows and has %d reads "
                 "in flight; context %d has read %d rows and has %d reads in flight",
                 behind.ctx, env.cycle, len(light_rows.update()), env.reads_in_flight(behind),
                 ahead.ctx, len(heavy_rows.update()), env.reads_in_flight(ahead))
    since = env.cycle
    await env.write_ok(regs.ctx_reg(behind.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    behind.expect_kill(regs.FAULT_ABORT, (0, 1), [(light.x_out, light.nv * light.flen_out)])
    found, quiet = await _quiesced_since(env, requests, behind, since)
    problems += found

    # Check the heavy layer and the aborted context
    await env.wait_done(ahead, 2 * LAYER_CYCLES)
    problems += _trace(env, writes, ahead, ahead.posted)
    problems += await _check(env, ahead)
    problems += await _check(env, behind)
    late = requests_of(requests, behind, quiet)
    if late:
        problems.append(f"context {behind.ctx} issued {len(late)} requests after it showed "
                        f"quiesced, first at cycle {late[0].cycle}")
    _finish(env, problems)
