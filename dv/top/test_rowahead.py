# Row stream ahead of the edge stream

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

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

# Polls of STATUS after the quiesce, and cycles between them
STAY_POLLS = 4
STAY_GAP = 64

# Layer after the reopen: the killed layer's rows 0 .. 639 in two intervals, rewritten
REOPEN_VERTICES = 640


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
    quiet = env.cycle

    # Check that the killed context stays quiesced, since it can take no new work
    for _ in range(STAY_POLLS):
        await ClockCycles(env.dut.clk, STAY_GAP)
        later = await env.read_ok(address)
        if not later & regs.STATUS_QUIESCED:
            problems.append(f"context {context.ctx} showed quiesced {taken} cycles after its kill "
                            f"and not quiesced {env.cycle - since} cycles after it "
                            f"(STATUS {later:#x})")
            break
    return problems, quiet


async def _reopen(env, context):
    """Clear CTRL.ENABLE and open the context again; return a problem unless it shows open."""
    before = (context.tail, context.expected_done, context.expected_fault)
    await env.write_ok(regs.ctx_reg(context.ctx, regs.CTRL), 0)
    await env.open(context)
    status = await env.read_ok(regs.ctx_reg(context.ctx, regs.STATUS))
    if status & (regs.STATUS_OPEN | regs.STATUS_KILLED) != regs.STATUS_OPEN:
        # Keep the killed expectation, since the enable did not take effect
        context.tail, context.expected_done, context.expected_fault = before
        return [f"context {context.ctx} does not show open after the reopen (STATUS {status:#x})"]
    return []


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

    # Reopen on rewritten rows of the killed layer and run a layer over them
    env.error_ranges.clear()
    fresh = int8_layer_on_rows(env, killed, uniform_degree(REOPEN_VERTICES, 4, seed + 2),
                               KILLED_FLEN, 32, seed + 2, x_in=long_layer.x_in)
    reopened = await _reopen(env, killed)
    if reopened:
        _finish(env, problems + reopened)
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

async def _abort_behind(dut, seed, flen_in, graph, wu_cap):
    """Abort a context whose first work unit has been fetched and scanned while another
    context's rows of flen_in bytes stream ahead of it on a fixed 170-cycle memory."""
    env, requests, writes = await _start(dut, seed, quantum=1024, wu_cap=wu_cap)
    env.recording = True
    for port in env.ports:
        port.set_timing(Timing(read_latency=(170, 170), write_latency=(170, 170)))
    ahead = env.context(0, stream=0xB40, qos=1, weight=1)
    behind = env.context(4, stream=0xB44, qos=2, weight=1)
    heavy = int8_layer_on_rows(env, ahead, graph, flen_in, 16, seed)
    light = int8_layer_on_rows(env, behind, uniform_degree(BEHIND_VERTICES, 4, seed + 1), flen_in,
                               16, seed + 1)
    stride, slots, height = geometry(flen_in)
    env.log.info("context %d: %d vertices at flen_in %d (S %d, N %d, H %d), %d terms; context %d "
                 "behind it", ahead.ctx, heavy.nv, flen_in, stride, slots, height,
                 int(graph[0][-1]) + heavy.nv, behind.ctx)
    for context in (ahead, behind):
        await env.open(context)
    problems = []

    # Start the heavy layer and let its rows flow
    await env.post(ahead, [heavy])
    heavy_rows = FeatureRows(requests, ahead, heavy)
    if await _wait_until(env, lambda: len(heavy_rows.update()) >= 128, LAYER_CYCLES,
                         "feature reads of the heavy layer") is None:
        problems.append(f"context {ahead.ctx} never read 128 feature rows")

    # Post the light layer and wait until its first work unit's rowidx has been read
    await env.post(behind, [light])
    colptr = uniform_degree(BEHIND_VERTICES, 4, seed + 1)[0]
    first_vertices = min(v_max(flen_in), wu_cap // 5)
    last_edge = behind.bus(regs.WIN_GRAPH, light.rowidx + 4 * (int(colptr[first_vertices]) - 1))
    scanned = {"position": 0, "seen": False}

    def fetched():
        trace = requests.requests
        for request in trace[scanned["position"]:]:
            if request.user == behind.stream and not request.write and \
                    request.address <= last_edge < request.address + 64 * request.beats:
                scanned["seen"] = True
        scanned["position"] = len(trace)
        return scanned["seen"]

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


BEHIND_VERTICES = 1024


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_behind_queued_rows(dut):
    """Abort a context whose rows follow another context's rows of 128 bytes, 1,536 vertices
    of in-degree 4 in work units of up to 4,096 terms."""
    await _abort_behind(dut, 1251, 128, uniform_degree(1536, 4, 1251), 4096)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_behind_rows_500(dut):
    """Abort a context whose rows follow another context's rows of 500 bytes, whose windows
    wrap the slots: 256 columns of 16 in-edges from rows 0 to 767 in one interval."""
    await _abort_behind(dut, 1261, 500, spread_columns(768, ((0, 256),), 16, seed=1261), 4096)


# Kills at the end of an interval while other contexts take the freed half

STORM_DELAYS = (0, 60, 200, 450)
STORM_VERTICES = 192
STORM_CYCLES = 20_000


async def _kill_storm(dut, seed, flen_in, runner_graphs, slow_memory=False, runner_self_loop=1):
    """Abort a short layer just after its last feature read, and at later points, four times,
    while two other contexts run long layers whose intervals take the freed half. The two must
    match the model, and so must a last layer of the aborted context."""
    env, requests, writes = await _start(dut, seed, quantum=256, wu_cap=256)
    env.recording = True
    if slow_memory:
        for port in env.ports:
            port.set_timing(Timing(read_latency=(170, 170), write_latency=(170, 170)))
    runners = [env.context(ctx, stream=0xB50 | ctx, qos=1, weight=1) for ctx in (1, 3)]
    victim = env.context(6, stream=0xB56, qos=2, weight=2, cq_size=8)
    long_layers = [int8_layer_on_rows(env, context, graph, flen_in, 32, seed + index,
                                      self_loop=runner_self_loop)
                   for index, (context, graph) in enumerate(zip(runners, runner_graphs))]
    short_graph = uniform_degree(STORM_VERTICES, 4, seed + 4)
    short = int8_layer_on_rows(env, victim, short_graph, flen_in, 32, seed + 4)
    sources = set(int(row) for row in short_graph[1]) | set(range(STORM_VERTICES))
    stride, slots, height = geometry(flen_in)
    env.log.info("flen_in %d (S %d, N %d, H %d): runners of %s vertices, short layer of %d",
                 flen_in, stride, slots, height, [desc.nv for desc in long_layers], STORM_VERTICES)
    for context in runners + [victim]:
        await env.open(context)
    for context, layer in zip(runners, long_layers):
        await env.post(context, [layer])
    problems = []

    # Abort the short layer at each delay after its last row was requested, then reopen
    stopped = False
    for round_index, delay in enumerate(STORM_DELAYS):
        start = env.cycle
        await env.post(victim, [short])
        rows = FeatureRows(requests, victim, short)
        rows.position = len(requests.requests)
        if await _wait_until(env, lambda: len(rows.update()) >= len(sources), STORM_CYCLES,
                             "every row of the short layer") is None:
            problems.append(f"round {round_index}: the short layer never read all its rows")
            base = regs.ctx_reg(victim.ctx, 0)
            issued = requests_of(requests, victim, start)
            env.log.error("round %d: STATUS %#x RING_HEAD %d DONE_COUNT %d, %d requests since the "
                          "doorbell (%d feature rows)", round_index,
                          await env.read_ok(base + regs.STATUS),
                          await env.read_ok(base + regs.RING_HEAD),
                          await env.read_ok(base + regs.DONE_COUNT), len(issued), len(rows.rows))
        await ClockCycles(dut.clk, max(1, delay))
        if env.irq_bits() >> victim.ctx & 1:
            problems.append(f"round {round_index}: the short layer completed before its abort")
        if all(env.irq_bits() >> context.ctx & 1 for context in runners):
            problems.append(f"round {round_index}: both other contexts completed before the abort")
        env.log.info("round %d: abort %d cycles after the last row request (%d cycles after the "
                     "doorbell), %d reads of context %d in flight", round_index, delay,
                     env.cycle - start, env.reads_in_flight(victim), victim.ctx)
        since = env.cycle
        await env.write_ok(regs.ctx_reg(victim.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
        victim.expect_kill(regs.FAULT_ABORT, (0, 1), [(short.x_out, short.nv * short.flen_out)])
        found, quiet = await _quiesced_since(env, requests, victim, since)
        problems += [f"round {round_index}: {problem}" for problem in found]
        if found:
            env.log.error("round %d: stopping the rounds after a quiesce fault", round_index)
            stopped = True
            break
        problems += [f"round {round_index}: {problem}" for problem in await _check(env, victim)]
        reopened = await _reopen(env, victim)
        if reopened:
            problems += [f"round {round_index}: {problem}" for problem in reopened]
            stopped = True
            break
        await env.write_ok(regs.ctx_reg(victim.ctx, regs.IRQ), 1)
        late = requests_of(requests, victim, quiet, env.cycle)
        if late:
            problems.append(f"round {round_index}: context {victim.ctx} issued {len(late)} "
                            f"requests after it showed quiesced")

    # Run a last short layer to completion, unless a round stopped early, and the others to the end
    if not stopped:
        final = int8_layer_on_rows(env, victim, uniform_degree(STORM_VERTICES, 4, seed + 5),
                                   flen_in, 32, seed + 5)
        await env.post(victim, [final])
        await env.wait_done(victim, LAYER_CYCLES)
    for context in runners:
        await env.wait_done(context, 2 * LAYER_CYCLES)
        problems += _trace(env, writes, context, context.posted)
        problems += await _check(env, context)
    problems += await _check(env, victim)
    _finish(env, problems)



@cocotb.test(timeout_time=cycles_ns(5 * LAYER_CYCLES), timeout_unit="ns")
async def test_kill_half_reuse(dut):
    """Kills at the end of a short interval at flen_in 128 beside two contexts of 640 vertices."""
    await _kill_storm(dut, 1271, 128, [uniform_degree(640, 4, 1271 + index) for index in (0, 1)])


@cocotb.test(timeout_time=cycles_ns(5 * LAYER_CYCLES), timeout_unit="ns")
async def test_kill_half_reuse_500(dut):
    """Kills at the end of a short interval at flen_in 500 on a fixed 170-cycle memory, beside
    two contexts whose sources span rows 0 to 767, so their windows wrap the slots and their rows
    wait on pins."""
    await _kill_storm(dut, 1281, 500, [spread_columns(768, ((0, 64), (256, 64)), 8,
                                                      seed=1281 + index) for index in (0, 1)],
                      slow_memory=True, runner_self_loop=0)


# Row passes of several work units at once

class PassMonitor:
    """Work units dispatched and row passes reported, per context, from the unit handshakes."""

    def __init__(self, env):
        self.env = env
        self.dispatched = {}
        self.reported = {}
        self.dispatch_cycles = {}
        cocotb.start_soon(self._watch())

    def _ctx(self, signal):
        value = signal.value
        if not value.is_resolvable:
            return None
        return int(value) >> INFO_CTX_LOW & 0x7

    async def _watch(self):
        dut = self.env.dut
        command, edge = dut.u_cmd, dut.u_edge
        while True:
            await RisingEdge(dut.clk)
            valid, ready = command.m_wu_valid.value, command.m_wu_ready.value
            if valid.is_resolvable and ready.is_resolvable and int(valid) and int(ready):
                ctx = self._ctx(command.m_wu_info)
                self.dispatched[ctx] = self.dispatched.get(ctx, 0) + 1
                self.dispatch_cycles.setdefault(ctx, []).append(self.env.cycle)
            done = edge.m_rows_valid.value
            if done.is_resolvable and int(done):
                ctx = self._ctx(edge.m_rows_info)
                self.reported[ctx] = self.reported.get(ctx, 0) + 1

    def open(self, context):
        """Row passes of a context's dispatched work units that have not reported their end."""
        return self.dispatched.get(context.ctx, 0) - self.reported.get(context.ctx, 0)


INFO_CTX_LOW = 512
OVERLAP_VERTICES = 2048
OVERLAP_FLEN = 128
OVERLAP_PASSES = 3
BESIDE_VERTICES = 512


def _overlap_layers(env, seed):
    """A target-shaped context whose work units are short, and a bystander of the same geometry."""
    busy = env.context(2, stream=0xC02, qos=1, weight=2)
    other = env.context(5, stream=0xC05, qos=2, weight=1)
    busy_layer = int8_layer_on_rows(env, busy, uniform_degree(OVERLAP_VERTICES, 8, seed),
                                    OVERLAP_FLEN, 32, seed)
    other_layer = int8_layer_on_rows(env, other, uniform_degree(BESIDE_VERTICES, 4, seed + 1),
                                     OVERLAP_FLEN, 32, seed + 1)
    return busy, other, busy_layer, other_layer


async def _overlap_kill(dut, seed, how):
    """Abort, fault or reset a context while three of its row passes are open."""
    env, requests, writes = await _start(dut, seed, quantum=4096, wu_cap=512)
    env.recording = True
    passes = PassMonitor(env)
    busy, other, busy_layer, other_layer = _overlap_layers(env, seed)
    await env.open(busy)
    await env.open(other)
    await env.post(busy, [busy_layer])
    await env.post(other, [other_layer])
    problems = []
    seen = await _wait_until(env, lambda: passes.open(busy) >= OVERLAP_PASSES, LAYER_CYCLES,
                             f"{OVERLAP_PASSES} open row passes")
    if seen is None:
        problems.append(f"{OVERLAP_PASSES} row passes of context {busy.ctx} were never open at once")
    env.log.info("at cycle %d context %d has %d row passes open (%d dispatched), %d feature "
                 "reads in flight", env.cycle, busy.ctx, passes.open(busy),
                 passes.dispatched.get(busy.ctx, 0), env.reads_in_flight(busy, regs.WIN_FEAT_IN))
    dirty = [(busy_layer.x_out, busy_layer.nv * busy_layer.flen_out)]

    if how == "reset":
        await env.reset_all()
        env.log.info("block and memory reset with the row passes open; running a fresh layer")
        busy.dirty_ranges.append(dirty[0])
        fresh = int8_layer_on_rows(env, busy, uniform_degree(BESIDE_VERTICES, 8, seed + 2),
                                   OVERLAP_FLEN, 32, seed + 2, x_in=busy_layer.x_in)
        await env.open(busy)
        await env.post(busy, [fresh])
        await env.wait_done(busy, 2 * LAYER_CYCLES)
        problems += await _check(env, busy)
        _finish(env, problems)
        return

    if how == "fault":
        start = busy.bus(regs.WIN_FEAT_IN, busy_layer.x_in)
        end = start + OVERLAP_VERTICES * OVERLAP_FLEN
        env.error_ranges.append((start, end))
        env.watch_error_beats()
        busy.expect_kill(regs.FAULT_RD_ERR, (start, end), dirty)
        while not env.error_beats:
            await ClockCycles(dut.clk, 1)
        since = env.error_beats[0][0]
        env.log.info("SLVERR on every feature row of context %d from cycle %d", busy.ctx, since)
    else:
        since = env.cycle
        await env.write_ok(regs.ctx_reg(busy.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
        busy.expect_kill(regs.FAULT_ABORT, (0, 1), dirty)
    found, quiet = await _quiesced_since(env, requests, busy, since)
    problems += found
    await env.wait_done(other, 2 * LAYER_CYCLES)
    problems += _trace(env, writes, other, other.posted)
    problems += await _check(env, other)
    problems += await _check(env, busy)
    env.error_ranges.clear()
    fresh = int8_layer_on_rows(env, busy, uniform_degree(BESIDE_VERTICES, 8, seed + 2),
                               OVERLAP_FLEN, 32, seed + 2, x_in=busy_layer.x_in)
    reopened = await _reopen(env, busy)
    if reopened:
        _finish(env, problems + reopened)
    await env.post(busy, [fresh])
    await env.wait_done(busy, 2 * LAYER_CYCLES)
    problems += await _check(env, busy)
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_passes_open(dut):
    """Abort a context while three of its row passes are open beside another context."""
    await _overlap_kill(dut, 1301, "abort")


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_fault_passes_open(dut):
    """Fault a context by SLVERR on its feature rows while three of its row passes are open."""
    await _overlap_kill(dut, 1311, "fault")


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_reset_passes_open(dut):
    """Reset block and memory while three row passes are open, then run a layer on the same rows."""
    await _overlap_kill(dut, 1321, "reset")


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_kill_beside_other_pass(dut):
    """Abort a context while another context's row pass is open beside its own."""
    env, requests, writes = await _start(dut, 1331, quantum=512, wu_cap=512)
    env.recording = True
    passes = PassMonitor(env)
    busy, other, busy_layer, other_layer = _overlap_layers(env, 1331)
    other_long = int8_layer_on_rows(env, other, uniform_degree(OVERLAP_VERTICES, 8, 1332),
                                    OVERLAP_FLEN, 32, 1332)
    await env.open(busy)
    await env.open(other)
    await env.post(busy, [busy_layer])
    await env.post(other, [other_long])
    problems = []
    if await _wait_until(env, lambda: passes.open(busy) >= 1 and passes.open(other) >= 1,
                         LAYER_CYCLES, "row passes of both contexts open") is None:
        problems.append("the two contexts never had row passes open at once")
    env.log.info("abort of context %d at cycle %d with %d and %d row passes open", busy.ctx,
                 env.cycle, passes.open(busy), passes.open(other))
    since = env.cycle
    await env.write_ok(regs.ctx_reg(busy.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    busy.expect_kill(regs.FAULT_ABORT, (0, 1),
                     [(busy_layer.x_out, busy_layer.nv * busy_layer.flen_out)])
    found, _ = await _quiesced_since(env, requests, busy, since)
    problems += found
    await env.wait_done(other, 3 * LAYER_CYCLES)
    problems += _trace(env, writes, other, other.posted)
    problems += await _check(env, other)
    problems += await _check(env, busy)
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_row_range_in_row_pass(dut):
    """A row index at nv in a later work unit stops its row pass; the context faults and quiesces."""
    env, requests, writes = await _start(dut, 1341, quantum=4096, wu_cap=512)
    env.recording = True
    busy, other, busy_layer, other_layer = _overlap_layers(env, 1341)
    value = int(busy_layer.nv).to_bytes(4, "little")
    env.put(busy, regs.WIN_GRAPH, busy_layer.rowidx + 4 * 1500, value)
    await env.open(busy)
    await env.open(other)
    await env.post(busy, [busy_layer])
    await env.post(other, [other_layer])
    problems = []
    if busy.expected_fault != regs.FAULT_ROW_RANGE:
        problems.append("the model saw no ROW_RANGE fault")
    address = regs.ctx_reg(busy.ctx, regs.FAULT)
    since = None
    deadline = env.cycle + LAYER_CYCLES
    while env.cycle < deadline:
        if await env.read_ok(address):
            since = env.cycle
            break
        await ClockCycles(dut.clk, 4)
    if since is None:
        problems.append(f"context {busy.ctx} recorded no fault")
        _finish(env, problems)
    found, _ = await _quiesced_since(env, requests, busy, since)
    problems += found
    await env.wait_done(other, 2 * LAYER_CYCLES)
    problems += await _check(env, other)
    problems += await _check(env, busy)
    _finish(env, problems)


# Cases of the review of the third-build revisions (R3P-1)

WRAP2_CONTEXTS = (3, 4)


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_two_unit_500_wrap(dut):
    """Two contexts, each a flen_in 500 layer of two work units whose sources wrap the slots."""
    env, requests, writes = await _start(dut, 1351, quantum=1024, wu_cap=1024)
    stride, slots, height = geometry(WRAP_FLEN)
    rings = []
    for index, ctx in enumerate(WRAP2_CONTEXTS):
        context = env.context(ctx, stream=0xC10 + ctx, qos=1, weight=1)
        graph = spread_columns(3 * height, ((0, 180),), degree=10, seed=1351 + index)
        desc = int8_layer_on_rows(env, context, graph, WRAP_FLEN, 16, 1351 + index, self_loop=1)
        rings.append((context, desc))
    env.log.info("flen_in %d: S %d, N %d, H %d; each context has 180 columns of 10 in-edges from "
                 "rows 0..%d, WU_CAP 1024, so two work units", WRAP_FLEN, stride, slots, height,
                 3 * height - 1)
    for context, _ in rings:
        await env.open(context)
    for context, desc in rings:
        await env.post(context, [desc])
    problems = []
    for context, _ in rings:
        await env.wait_done(context, 2 * LAYER_CYCLES)
    for context, desc in rings:
        problems += _trace(env, writes, context, [desc])
        problems += await _check(env, context)
    _finish(env, problems)


EIGHT_VERTICES = 512


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_eight_contexts_one_shape(dut):
    """Eight contexts with layers of one shape, so row passes of all of them run back to back."""
    env, requests, writes = await _start(dut, 1361, quantum=256, wu_cap=512)
    passes = PassMonitor(env)
    rings = []
    for ctx in range(8):
        context = env.context(ctx, stream=0xC20 + ctx, qos=ctx % 4, weight=1 + ctx % 2)
        desc = int8_layer_on_rows(env, context, uniform_degree(EIGHT_VERTICES, 6, 1361 + ctx),
                                  OVERLAP_FLEN, 32, 1361 + ctx)
        rings.append((context, desc))
    for context, _ in rings:
        await env.open(context)
    for context, desc in rings:
        await env.post(context, [desc])
    problems = []
    most = 0
    deadline = env.cycle + 4 * LAYER_CYCLES
    while env.cycle < deadline and any(env.irq_bits() >> context.ctx & 1 == 0
                                       for context, _ in rings):
        most = max(most, sum(1 for context, _ in rings if passes.open(context) > 0))
        await ClockCycles(dut.clk, 16)
    env.log.info("at most %d contexts had row passes open at once", most)
    for context, _ in rings:
        await env.wait_done(context, LAYER_CYCLES)
    for context, desc in rings:
        problems += _trace(env, writes, context, [desc])
        problems += await _check(env, context)
    if most < 2:
        problems.append("row passes of two contexts were never open at once")
    _finish(env, problems)


# A row pass of one context ahead of a newly backlogged context

LATE_VERTICES = 256


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_rows_of_other_context_ahead(dut):
    """A context posted while another's row passes of missing rows run waits for its own rows no
    longer than the rows dispatched ahead of it."""
    env, requests, writes = await _start(dut, 1371, quantum=1024, wu_cap=4096)
    for port in env.ports:
        port.set_timing(Timing(read_latency=(170, 170), write_latency=(170, 170)))
    env.recording = True
    passes = PassMonitor(env)
    busy = env.context(1, stream=0xC31, qos=1, weight=1)
    late = env.context(6, stream=0xC36, qos=1, weight=1)
    busy_layer = int8_layer_on_rows(env, busy, uniform_degree(OVERLAP_VERTICES, 8, 1371),
                                    OVERLAP_FLEN, 32, 1371)
    late_layer = int8_layer_on_rows(env, late, uniform_degree(LATE_VERTICES, 4, 1372),
                                    OVERLAP_FLEN, 32, 1372)
    await env.open(busy)
    await env.open(late)
    await env.post(busy, [busy_layer])
    problems = []
    if await _wait_until(env, lambda: passes.open(busy) >= 2, LAYER_CYCLES,
                         "two open row passes") is None:
        problems.append("two row passes of the busy context were never open")
    ahead = passes.open(busy)
    posted = env.cycle
    await env.post(late, [late_layer])
    if await _wait_until(env, lambda: passes.dispatched.get(late.ctx, 0) >= 1, LAYER_CYCLES,
                         "the late context's dispatch") is None:
        problems.append("the late context was never dispatched")
        _finish(env, problems)
    dispatched = passes.dispatch_cycles[late.ctx][0]
    ahead = max(ahead, passes.open(busy))
    rows = FeatureRows(requests, late, late_layer)
    first = await _wait_until(env, lambda: bool(rows.update()), LAYER_CYCLES,
                              "the late context's first feature read")
    # Rows queued ahead: at most one window of 2,048 rows per open pass, fetched at about one
    # row per cycle, plus the late unit's own graph fetch
    bound = ahead * OVERLAP_VERTICES + 1000
    env.log.info("late context posted at %d, dispatched at %d, first feature read at %s with %d "
                 "row passes of the busy context ahead (bound %d cycles from dispatch)", posted,
                 dispatched, first, ahead, bound)
    if first is not None and first - dispatched > bound:
        problems.append(f"first feature read of context {late.ctx} {first - dispatched} cycles "
                        f"after its dispatch, bound {bound}")
    await env.wait_done(late, 2 * LAYER_CYCLES)
    await env.wait_done(busy, 2 * LAYER_CYCLES)
    for context in (busy, late):
        problems += await _check(env, context)
    _finish(env, problems)


# Rows of a kept interval that later units do not send again, beside a layer of the other half
# whose rows map onto the same slots

KEEP_VERTICES = 2048
WIDE_VERTICES = 4096


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_keep_other_half(dut):
    """A layer of 2,048 rows (one window) whose later work units reuse rows, and another context's
    layer of 4,096 rows at the same row length whose second window maps onto the first one's
    slots: both exact."""
    env, requests, writes = await _start(dut, 1381, quantum=4096, wu_cap=1024)
    kept = env.context(3, stream=0xC43, qos=1, weight=1)
    wide = env.context(4, stream=0xC44, qos=1, weight=1)
    kept_layer = int8_layer_on_rows(env, kept, uniform_degree(KEEP_VERTICES, 8, 1381),
                                    OVERLAP_FLEN, 32, 1381)
    wide_layer = int8_layer_on_rows(env, wide, growing_reach(WIDE_VERTICES, 4, 2048, 1382),
                                    OVERLAP_FLEN, 32, 1382)
    stride, slots, height = geometry(OVERLAP_FLEN)
    env.log.info("S %d, N %d, H %d: context %d has %d rows, context %d has %d rows, so rows at "
                 "or above %d of the second map onto slots of the first", stride, slots, height,
                 kept.ctx, KEEP_VERTICES, wide.ctx, WIDE_VERTICES, height)
    await env.open(kept)
    await env.open(wide)
    await env.post(kept, [kept_layer])
    await env.post(wide, [wide_layer])
    await env.wait_done(kept, 3 * LAYER_CYCLES)
    await env.wait_done(wide, 3 * LAYER_CYCLES)
    problems = []
    for context, desc in ((kept, kept_layer), (wide, wide_layer)):
        problems += _trace(env, writes, context, [desc])
        problems += await _check(env, context)
    _finish(env, problems)
