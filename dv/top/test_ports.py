# Memory system at the top-level ports

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from graphs import uniform_degree
from model import regs

from axi_port import Timing
from env import CONTEXT_REGION, Env, cycles_ns, parity
from layers import gcn_int8
from port_trace import (RequestTrace, WriteTrace, expected_spans, rate_excess, request_bank,
                        request_class)
from test_top import _quiesce_within

LAYER_CYCLES = 40_000
AGING_OFF = 0xFFFF
STALL_CYCLES = 300
STALL_GAP = 600
STALL_COUNT = 14
ORDER_WINDOW = 6
RELEASE_DELAY = 4
MIN_RELEASES = 3
OUTPUT_BUFFER_BEATS = 1024
HIGH_REGION = 0x40_0000_0000 + 0x2000_0000
WRITE_WINDOW = 12_000
RATE_SPAN = 4_096


def token_bucket(rate, depth):
    return rate | depth << 16


def stall_pauses(env, windows):
    """Pause values for a channel sink: high inside each (first, end) cycle window."""
    while True:
        cycle = env.cycle
        yield any(first <= cycle < end for first, end in windows)


async def stall_when_busy(env, windows):
    """Add a stall window of port 0 after each request it takes, STALL_GAP cycles apart."""
    dut = env.dut
    while len(windows) < STALL_COUNT:
        await RisingEdge(dut.clk)
        taken = any(getattr(dut, f"m_axi0_{kind}valid").value == 1
                    and getattr(dut, f"m_axi0_{kind}ready").value == 1 for kind in ("ar", "aw"))
        if not taken:
            continue
        first = env.cycle + 1
        windows.append((first, first + STALL_CYCLES))
        await ClockCycles(dut.clk, STALL_CYCLES + STALL_GAP)


def context_of(env, request):
    return env.streams.get(request.user)


def descents(classes):
    return sum(1 for before, after in zip(classes, classes[1:]) if after < before)


# Priority order and batches

@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_class_order_after_stall(dut):
    """After each long stall of port 0 the requests it held leave in class order, batch by batch.

    Every request pending when a batch forms belongs to that batch, and a batch issues in
    class order, so the requests taken after a release, past the ones already offered in
    the stall, show at most one step down in class (the old batch's tail, then the new
    batch) among the first ORDER_WINDOW. Aging is set out of reach.
    """
    env = Env(dut, seed=1101)
    await env.start()
    await env.write_ok(regs.AGING, AGING_OFF)
    trace = RequestTrace(env)

    # Three contexts for edges and features, weights, and output rows
    graphs = env.context(1, stream=0x511, qos=1, weight=2)
    weights = env.context(2, stream=0x522, qos=2, weight=2)
    outputs = env.context(3, stream=0x533, qos=3, weight=2)
    layers = [
        (graphs, [gcn_int8(env, graphs, 400, 128, 64, 1101, graph=uniform_degree(400, 8, 1101))]),
        (weights, [gcn_int8(env, weights, 64, 256, 512, 1102 + index) for index in range(2)]),
        (outputs, [gcn_int8(env, outputs, 128, 64, 512, 1104 + index) for index in range(2)]),
    ]
    for context, _ in layers:
        await env.open(context)

    # Stall AR and AW of port 0 whenever it has just taken a request
    windows = []
    env.watch_stalls()
    env.ports[0].ar.set_pause_generator(stall_pauses(env, windows))
    env.ports[0].aw.set_pause_generator(stall_pauses(env, windows))
    stalls = cocotb.start_soon(stall_when_busy(env, windows))
    for context, descs in layers:
        await env.post(context, descs)
    for context, _ in layers:
        await env.wait_done(context, 3 * LAYER_CYCLES)
    stalls.cancel()
    for context, _ in layers:
        await env.check_context(context)
    env.log.info("stalled port 0 for %d cycles from cycles %s", STALL_CYCLES,
                 [first for first, _ in windows])

    # Check the order of each release on port 0
    problems = []
    checked = 0
    for first, end in windows:
        offered = {(request.write, request.address) for request in trace.waiting_at(0, end)}
        taken = trace.on_port(0, end)
        leading = [request for request in taken[:len(offered)]
                   if (request.write, request.address) in offered]
        following = taken[len(leading):len(leading) + 4 * ORDER_WINDOW]
        classes = [request_class(context_of(env, request), request) for request in following]
        if None in classes:
            problems.append(f"release at cycle {end}: a request outside every window")
            continue
        env.log.info("release at %d: %d offered in the stall, next classes %s at cycles %s", end,
                     len(offered), classes, [request.cycle - end for request in following])
        window = classes[:ORDER_WINDOW]
        if len(window) < ORDER_WINDOW or len(set(window)) < 2:
            continue

        # Skip a release that found nothing pending, whose first request came later
        if following[0].cycle - end > RELEASE_DELAY:
            continue
        checked += 1
        if descents(window) > 1:
            problems.append(f"release at cycle {end}: classes {window} step down "
                            f"{descents(window)} times")
    env.log.info("%d of %d releases carried two classes or more", checked, len(windows))
    env.finish()
    assert checked >= MIN_RELEASES, (f"only {checked} releases carried requests of two classes, "
                                     f"at least {MIN_RELEASES} needed")
    assert not problems, "; ".join(problems[:4])


# Port and bank remapping

def _check_ports(env, trace, masks, span):
    """Requests whose port is not the parity of addr[38:7] under the mask in force."""
    wrong = []
    for request in trace.requests:
        if not span[0] <= request.cycle < span[1]:
            continue
        allowed = {parity((request.address >> 7) & mask & 0xFFFFFFFF) for mask in masks}
        if request.port not in allowed:
            wrong.append(request)
    return wrong


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_port_and_bank_remap(dut):
    """PORT_MASK on address bits 7, 9 and 38 with two contexts on either side of bit 38, then 0."""
    env = Env(dut, seed=1121)
    await env.start()
    port_mask = (1 << 0) | (1 << 2) | (1 << 31)
    bank_masks = ((1 << 1) | (1 << 3), (1 << 4) | (1 << 30))
    await env.write_ok(regs.PORT_MASK, port_mask)
    await env.write_ok(regs.BANK_MASK0, bank_masks[0])
    await env.write_ok(regs.BANK_MASK1, bank_masks[1])
    env.port_mask = port_mask
    trace = RequestTrace(env)
    low = env.context(0, stream=0x600, qos=4, weight=1, region=CONTEXT_REGION)
    high = env.context(6, stream=0x606, qos=5, weight=1, region=HIGH_REGION)
    layers = [(low, gcn_int8(env, low, 200, 128, 100, 1121)),
              (high, gcn_int8(env, high, 200, 128, 100, 1122))]
    for context, _ in layers:
        await env.open(context)
    first = env.cycle
    for context, layer in layers:
        await env.post(context, [layer])
    for context, _ in layers:
        await env.wait_done(context, LAYER_CYCLES)
    for context, _ in layers:
        await env.check_context(context)
    wrong = _check_ports(env, trace, [port_mask], (first, env.cycle))

    # Count requests per port, context and bank
    counts = {}
    for request in trace.on_port(0, first) + trace.on_port(1, first):
        key = (request.port, request.user, request_bank(request.address, bank_masks))
        counts[key] = counts.get(key, 0) + 1
    for context, _ in layers:
        per_port = [sum(count for (port, user, _), count in counts.items()
                        if port == index and user == context.stream) for index in (0, 1)]
        per_bank = [sum(count for (_, user, bank), count in counts.items()
                        if bank == index and user == context.stream) for index in range(4)]
        env.log.info("context %d: requests per port %s, per bank %s", context.ctx, per_port,
                     per_bank)
        if min(per_port) == 0:
            env.error(f"context {context.ctx} used only one port under PORT_MASK {port_mask:#x}: "
                      f"{per_port}")

    # Set PORT_MASK to 0 in mid-layer, after which every request must use port 0
    more = [(low, gcn_int8(env, low, 200, 128, 100, 1123)),
            (high, gcn_int8(env, high, 200, 128, 100, 1124))]
    for context, layer in more:
        await env.post(context, [layer])
    await ClockCycles(dut.clk, 600)

    # Replace the environment's port check, which knows one mask, by the check of both below
    env.port_mask = None
    env._check_port = lambda port, address, kind: None
    written = env.cycle
    await env.write_ok(regs.PORT_MASK, 0)
    answered = env.cycle
    for context, _ in more:
        await env.wait_done(context, LAYER_CYCLES)
    for context, _ in more:
        await env.check_context(context)
    wrong += _check_ports(env, trace, [port_mask, 0], (written, answered + 2))
    late = _check_ports(env, trace, [0], (answered + 2, env.cycle))
    env.log.info("after PORT_MASK 0 (written at %d, answered at %d): %d requests on port 1, last "
                 "at %s", written, answered, len(late), late[-1].cycle if late else None)
    for request in wrong[:4] + late[:4]:
        env.error(f"{'write' if request.write else 'read'} at {request.address:#x} on port "
                  f"{request.port} at cycle {request.cycle}")
    env.finish()


# Token buckets

def _beats_of(trace, context, writes):
    return [(request.cycle, request.beats) for request in trace.requests
            if request.user == context.stream and request.write == writes]


def _rate_report(env, label, context, events, rate, depth, allowance=0):
    """Log the achieved rate and return a problem when a span exceeds the bound."""
    total = sum(beats for _, beats in events)
    span = events[-1][0] - events[0][0] + 1
    achieved = 16 * total / span
    excess, first, last = rate_excess(events, rate, depth + allowance)
    env.log.info("context %d %s: %d beats over %d cycles, %.2f beats per 16 cycles of %d "
                 "(%.1f%%), worst span %d..%d at %.1f beats from depth %d + allowance %d + rate",
                 context.ctx, label, total, span, achieved, rate, 100 * achieved / rate, first,
                 last, excess, depth, allowance)

    # Report the busiest span of RATE_SPAN cycles, where the context was surely backlogged
    busiest = 0
    tail = 0
    inside = 0
    for cycle, beats in events:
        inside += beats
        while events[tail][0] <= cycle - RATE_SPAN:
            inside -= events[tail][1]
            tail += 1
        busiest = max(busiest, inside)
    env.log.info("context %d %s: busiest %d cycles carry %d beats, %.1f%% of the rate", context.ctx,
                 label, RATE_SPAN, busiest, 100 * busiest / (rate * RATE_SPAN / 16))
    if excess > 0:
        return (f"context {context.ctx} {label}: {excess:.1f} beats above {depth} + {allowance} "
                f"+ {rate} * T / 16 in cycles {first}..{last}")
    return None


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_read_bucket(dut):
    """Two read-limited contexts next to an unlimited one: read beats at the ports within the bucket."""
    env = Env(dut, seed=1131)
    await env.start()
    for port in env.ports:
        port.set_timing(Timing(read_latency=(20, 120), write_latency=(10, 40)))
    trace = RequestTrace(env)
    fast = env.context(1, stream=0x701, qos=0, weight=2, sizes=(1 << 20, 2 << 20, 1 << 20, 1 << 20))
    slow = env.context(2, stream=0x702, qos=0, weight=2)
    free = env.context(3, stream=0x703, qos=0, weight=2)
    buckets = [(fast, 16, 512), (slow, 4, 128)]
    for context, rate, depth in buckets:
        context.rd_tb = token_bucket(rate, depth)
    layers = [
        (fast, gcn_int8(env, fast, 160, 500, 64, 1131, graph=uniform_degree(160, 4, 1131))),
        (slow, gcn_int8(env, slow, 100, 128, 64, 1132, graph=uniform_degree(100, 4, 1132))),
        (free, gcn_int8(env, free, 400, 128, 128, 1133, graph=uniform_degree(400, 8, 1133))),
    ]
    for context, _ in layers:
        await env.open(context)
    for context, layer in layers:
        await env.post(context, [layer])
    for context, _ in layers:
        await env.wait_done(context, LAYER_CYCLES)
    for context, _ in layers:
        await env.check_context(context)
    env.finish()
    problems = []
    for context, rate, depth in buckets:
        problem = _rate_report(env, "reads", context, _beats_of(trace, context, False), rate, depth)
        if problem:
            problems.append(problem)
    assert not problems, "; ".join(problems)


def _write_allowance(desc, quantum, weight, wu_cap):
    """Output beats that a write-limited context may still write after its level falls below zero.

    Writes are never held, and the context only stops dispatching. Rows already dispatched
    are at most the in-flight limit (max(WEIGHT * QUANTUM, 4096) plus two charges, or
    three charges), the rows of both aggregation-buffer halves and one output-buffer
    region. A charge is at least the combination estimate, so the in-flight charge bounds
    the vertices it holds.
    """
    per_group = -(-desc.flen_out // 64) * desc.flen_in
    largest = max(wu_cap * -(-desc.flen_in // 256), per_group)
    limit = max(weight * quantum, 4096)
    in_flight = max(limit + 2 * largest, 3 * largest)
    vertices = 32 * -(-in_flight // per_group) + 2 * min(1024, 131072 // (-(-desc.flen_in // 16) * 16))
    row_beats = desc.flen_out * desc.esize / 64
    region = OUTPUT_BUFFER_BEATS // 2 if 32 * row_beats <= OUTPUT_BUFFER_BEATS // 2 else OUTPUT_BUFFER_BEATS
    return int(vertices * row_beats) + 1 + region


@cocotb.test(timeout_time=cycles_ns(WRITE_WINDOW + 20_000), timeout_unit="ns")
async def test_write_bucket(dut):
    """A context writing 64-byte rows at close to a beat per cycle, held to 1 beat per 16 cycles.

    The layer would take about 262,000 cycles at the rate, so the writes are measured over a
    fixed window and the context is then aborted. Writes are not held, so the bound is
    depth + rate * T / 16 plus every row that can be dispatched before the level shows debt.
    """
    env = Env(dut, seed=1141)
    await env.start()
    wu_cap = 64
    await env.write_ok(regs.WU_CAP, wu_cap)
    trace = RequestTrace(env)
    limited = env.context(4, stream=0x804, qos=0, weight=1,
                          sizes=(1 << 20, 2 << 20, 1 << 20, 2 << 20))
    rate, depth = 1, 64
    limited.wr_tb = token_bucket(rate, depth)
    layer = gcn_int8(env, limited, 16384, 64, 64, 1141, graph=uniform_degree(16384, 1, 1141))
    await env.open(limited)
    await env.post(limited, [layer])
    start = env.cycle
    await ClockCycles(dut.clk, WRITE_WINDOW)
    end = env.cycle
    done = await env.read_ok(regs.ctx_reg(limited.ctx, regs.DONE_COUNT))
    assert done == 0, "the layer completed within the window; make it larger"
    await env.write_ok(regs.ctx_reg(limited.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    await _quiesce_within(env, limited)
    limited.expect_kill(regs.FAULT_ABORT, (0, 1), [(layer.x_out, layer.nv * layer.flen_out)])
    await env.check_context(limited)
    env.finish()

    # Check the window's writes and report the rate of its second half
    events = [event for event in _beats_of(trace, limited, True) if event[0] < end]
    assert events, "the context wrote nothing in the window"
    allowance = _write_allowance(layer, 1024, limited.weight, wu_cap)
    problem = _rate_report(env, "writes", limited, events, rate, depth, allowance)
    middle = (start + end) // 2
    late = sum(beats for cycle, beats in events if cycle >= middle)
    env.log.info("second half of the window: %d beats against %.0f at the rate (%.1f%%)", late,
                 rate * (end - middle) / 16, 100 * late / (rate * (end - middle) / 16))
    assert problem is None, problem


# Wide outputs and input geometry changes

@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_flen_out_1000(dut):
    """INT8 GCN layers of 128 and 64 to 1,000 on two contexts taking turns: bytes written once.

    WU_CAP and QUANTUM of 64 end intervals in mid-group, so rows of 1,000 bytes start
    and end inside beats of separate bursts.
    """
    env = Env(dut, seed=1151)
    await env.start()
    await env.write_ok(regs.WU_CAP, 64)
    await env.write_ok(regs.QUANTUM, 64)
    writes = WriteTrace(env)
    wide = env.context(6, stream=0x906, qos=1, weight=2)
    other = env.context(2, stream=0x902, qos=1, weight=1)
    layers = [(wide, gcn_int8(env, wide, 64, 128, 1000, 1151)),
              (other, gcn_int8(env, other, 48, 64, 1000, 1152))]
    for context, _ in layers:
        await env.open(context)
    for context, layer in layers:
        await env.post(context, [layer])
    problems = []
    for context, layer in layers:
        await env.wait_done(context, LAYER_CYCLES)
        await env.check_context(context)
        problems += writes.check_bytes(context, expected_spans(context, [layer]))
    partial = sum(1 for index in (0, 1) for strobe in writes.words[index]
                  if strobe not in (0, (1 << 64) - 1))
    env.log.info("%d partial write beats", partial)
    if not partial:
        problems.append("no partial write beat, though rows of 1,000 bytes end inside beats")
    env.finish()
    assert not problems, "; ".join(problems)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_flen_500_then_128(dut):
    """One context runs 500 to 128 and then 128 to 64 on the first layer's rows, beside flen 64."""
    env = Env(dut, seed=1161)
    await env.start()
    context = env.context(7, stream=0xA07, qos=0, weight=2)
    other = env.context(0, stream=0xA00, qos=0, weight=1)
    env.alias(context, regs.WIN_FEAT_IN, regs.WIN_FEAT_OUT)
    first = gcn_int8(env, context, 160, 500, 128, 1161)
    second = gcn_int8(env, context, 160, 128, 64, 1162).copy(x_in=first.x_out)
    bystander = gcn_int8(env, other, 200, 64, 64, 1163)
    await env.open(context)
    await env.open(other)
    await env.post(context, [first, second])
    await env.post(other, [bystander])
    await env.wait_done(context, 2 * LAYER_CYCLES)
    await env.wait_done(other, LAYER_CYCLES)
    await env.check_context(context)
    await env.check_context(other)
    env.finish()
