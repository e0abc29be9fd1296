# Held faults of later layers

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from model import regs

from env import CONTEXT_REGION, CONTEXT_SPAN, FEAT_OUT_FILL, Env, cycles_ns
from layers import gcn_int8
from port_trace import RequestTrace, WriteTrace, expected_spans

LAYER_CYCLES = 60_000
POLL_CYCLES = 16

# Put ring entry 0 in the upper half of a 128-byte block, so that entries 0 and 1 are never
# read by one two-beat read and an error on entry 1 cannot reach entry 0
RING_BASE = 64


# Environment

async def _start(dut, seed):
    env = Env(dut, seed=seed)
    await env.start()
    env.recording = True
    return env, WriteTrace(env), RequestTrace(env)


def _victim(env, ctx=1, stream=0x511, region=None):
    context = env.context(ctx, stream=stream, qos=1, weight=2, region=region)
    context.ring_base = RING_BASE
    context.ring_size = 8
    return context


def _bystander(env):
    return env.context(2, stream=0x522, qos=2, weight=2)


def _desc_address(context, index):
    return context.bus(regs.WIN_GRAPH, context.ring_base + 64 * index)


def _array_range(context, window, offset, length):
    start = context.bus(window, offset)
    return start, start + length


def _first_beat(env, start, end, user):
    """Cycle of the first read beat at the ports of a read by user that touches start..end."""
    covering = {address for _, _, owner, address, beats in env.requests
                if owner == user and address < end and start < address + 64 * beats}
    cycles = [cycle for cycle, _, owner, address in env.beats
              if owner == user and address in covering]
    return min(cycles, default=None)


def _first_write(requests, address):
    cycles = [request.cycle for request in requests.requests
              if request.write and request.address == address]
    return min(cycles, default=None)


def _held_after_done(env, context, done, fault, addresses, dirty):
    """Expect done completions, then fault; undo the model's records of the later layers."""
    for count in range(done, context.expected_done):
        slot = context.cq_base + 64 * (count % context.cq_size)
        context.mirror[regs.WIN_FEAT_OUT][slot:slot + 64] = bytes([FEAT_OUT_FILL]) * 64
    context.expected_done = done
    context.expected_fault = fault
    context.fault_addresses = addresses
    context.dirty_ranges += list(dirty)


def _output_range(desc):
    return desc.x_out, desc.nv * desc.flen_out * desc.esize


# Checks

async def _watch_fault(env, context, done_before, prompt=lambda: True, cycles=LAYER_CYCLES):
    """Poll FAULT, then DONE_COUNT, until the fault shows.

    Returns the start cycle of the last poll that read no fault, which bounds the kill from
    below, and the problems seen: a fault that shows before the earlier layers have counted
    their completions breaks the held-fault rule. When prompt() is true as DONE_COUNT reaches
    done_before, the fault was found before that, so it was held and must show at the next poll.
    """
    base = regs.ctx_reg(context.ctx, 0)
    deadline = env.cycle + cycles
    clear_at = env.cycle
    counted = None
    problems = []
    while env.cycle < deadline:
        start = env.cycle
        fault = await env.read_ok(base + regs.FAULT)
        done = await env.read_ok(base + regs.DONE_COUNT)
        if fault:
            env.log.info("context %d shows fault %s at cycle %d with DONE_COUNT %d",
                         context.ctx, regs.FAULT_NAMES.get(fault, hex(fault)), env.cycle, done)
            if done < done_before:
                problems.append(f"context {context.ctx} showed fault {fault:#x} with DONE_COUNT "
                                f"{done}, before its {done_before} earlier layer(s) completed")
            return clear_at, problems
        clear_at = start

        # The held fault must be raised within two cycles of the last increment, long before
        # the next poll
        if counted is not None:
            problems.append(f"context {context.ctx} showed no fault {start - counted} cycles "
                            f"after DONE_COUNT reached {done_before}")
            return clear_at, problems
        if done >= done_before and prompt():
            counted = env.cycle
        await ClockCycles(env.dut.clk, POLL_CYCLES)
    raise AssertionError(f"watchdog: context {context.ctx} showed no fault in {cycles} cycles")


async def _quiesced(env, context, since, report=10_000):
    """A problem unless the context shows quiesced within the limit, counted from since."""
    taken, status = await env.wait_quiesced(context, report)
    taken = None if taken is None else env.cycle - since
    env.log.info("context %d quiesced %s cycles after its kill, STATUS %#x", context.ctx, taken,
                 status)
    if taken is None or taken > regs.QUIESCE_CYCLES:
        seen = f"after {taken} cycles" if taken is not None else f"not within {report} cycles"
        return [f"context {context.ctx} quiesced {seen}, limit {regs.QUIESCE_CYCLES}"]
    outstanding = sum(port.outstanding(context.stream) for port in env.ports)
    if outstanding:
        return [f"context {context.ctx} shows quiesced with {outstanding} transactions outstanding"]
    return []


def _check_writes(env, writes, context, spans, allowed=()):
    """Bytes of spans written exactly once; nothing else but the allowed ranges written."""
    _, counts = writes.written(context)
    expected = np.zeros_like(counts)
    for offset, length in spans:
        expected[offset:offset + length] += 1
    free = np.zeros(len(counts), dtype=bool)
    for offset, length in allowed:
        free[offset:offset + length] = True
    problems = []
    wrong = np.nonzero((expected > 0) & (counts != expected))[0]
    stray = np.nonzero((expected == 0) & ~free & (counts > 0))[0]
    if len(wrong):
        problems.append(f"context {context.ctx}: {len(wrong)} expected bytes not written exactly "
                        f"once, first at feat_out offset {int(wrong[0]):#x}")
    if len(stray):
        problems.append(f"context {context.ctx}: {len(stray)} bytes written outside its expected "
                        f"output, first at feat_out offset {int(stray[0]):#x}")
    env.log.info("context %d: %d bytes written, %d expected", context.ctx, int(counts.sum()),
                 int(expected.sum()))
    return problems


async def _check_registers(env, context):
    try:
        await env.check_context(context)
    except AssertionError as failure:
        env.log.error("%s", failure)
        return [str(failure).splitlines()[0]]
    return []


def _finish(env, problems):
    if env.errors:
        problems = problems + [f"{len(env.errors)} port check errors, first: {env.errors[0]}"]
    assert not problems, "; ".join(problems[:6])


# Held faults of each source

async def _held_case(dut, seed, spoil, source, may_write=False, prompt=True, slow_record=0):
    """Run layer 1 of context 1 to completion while layer 2 of the same context faults.

    spoil(env, victim, later) returns the later layer's descriptors and, for an error response
    that the model cannot see, (code, (low, high)) of the expected fault, else None.
    source(env, victim, later) gives the bus range whose read first shows the fault, or None
    when the fault is found before any port sees it. With prompt, the fault is one that the
    block finds while the earlier layer runs (descriptor and colptr); otherwise it counts as
    held only when its source read was seen before the first layer's count. slow_record delays
    the response to the first layer's completion record, so that the later layer can start and
    read its weights before the count.
    """
    env, writes, requests = await _start(dut, seed)
    victim = _victim(env)
    bystander = _bystander(env)
    earlier = gcn_int8(env, victim, 240, 256, 128, seed)
    later = gcn_int8(env, victim, 160, 128, 64, seed + 1, graph_align=128)
    other = gcn_int8(env, bystander, 160, 128, 64, seed + 2)
    later_descs, injected = spoil(env, victim, later)
    record = _record_address(victim, 0)
    if slow_record:
        env.slow_writes.append((record, record + 64, slow_record))
    await env.open(victim)
    await env.open(bystander)

    # Post both layers with one doorbell, and the bystander's layer beside them
    await env.post(victim, [earlier] + later_descs)
    if injected is not None:
        _held_after_done(env, victim, 1, injected[0], injected[1], [_output_range(later)])
    else:
        victim.dirty_ranges.append(_output_range(later))
    assert victim.expected_done == 1 and victim.expected_fault != regs.FAULT_NONE, (
        f"the model expects DONE_COUNT {victim.expected_done} and fault "
        f"{victim.expected_fault:#x}; the spoiled layer must fault and the first complete")
    env.log.info("context 1 expects one completion, then %s at %#x",
                 regs.FAULT_NAMES[victim.expected_fault], victim.fault_addresses[0])
    await env.post(bystander, [other])

    # Wait for the held fault, then the quiesce
    area = source(env, victim, later)

    def found():
        return prompt or (area is not None and
                          _first_beat(env, area[0], area[1], victim.stream) is not None)

    clear_at, problems = await _watch_fault(env, victim, 1, found)
    problems += await _quiesced(env, victim, clear_at)
    await env.wait_done(bystander, LAYER_CYCLES)

    # Log when the source of the fault was read and when the first record left
    issued = _first_write(requests, record)
    seen = None if area is None else _first_beat(env, area[0], area[1], victim.stream)
    env.log.info("first read beat of the fault's source at cycle %s, record of layer 1 issued "
                 "at cycle %s", seen, issued)

    # Check registers, outputs and the write trace of both contexts
    await ClockCycles(dut.clk, 4)
    problems += await _check_registers(env, victim)
    problems += await _check_registers(env, bystander)
    allowed = [_output_range(later)] if may_write else []
    problems += _check_writes(env, writes, victim, expected_spans(victim, [earlier]), allowed)
    problems += _check_writes(env, writes, bystander, expected_spans(bystander, [other]))
    _finish(env, problems)


def _record_address(context, count):
    return context.bus(regs.WIN_FEAT_OUT, context.cq_base + 64 * (count % context.cq_size))


def _descriptor_source(env, context, later):
    address = _desc_address(context, 1)
    return address, address + 64


def _no_source(env, context, later):
    return None


def _misaligned_colptr(env, context, later):
    return [later.copy(colptr=later.colptr + 2)], None


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_desc_align(dut):
    """A misaligned colptr in the second descriptor is held until the first layer completes."""
    await _held_case(dut, 1101, _misaligned_colptr, _descriptor_source)


def _decreasing_colptr(env, context, later):
    graph = context.mirror[regs.WIN_GRAPH]
    entry = later.colptr + 4 * 100
    value = int.from_bytes(graph[entry - 4:entry], "little")
    assert value > 0, "colptr entry 99 is zero; pick another entry"
    env.put(context, regs.WIN_GRAPH, entry, (value - 1).to_bytes(4, "little"))
    return [later], None


def _colptr_source(env, context, later):
    return _array_range(context, regs.WIN_GRAPH, later.colptr + 4 * 100, 4)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_colptr(dut):
    """A decreasing colptr entry of the second layer faults with COLPTR after the first completes."""
    await _held_case(dut, 1111, _decreasing_colptr, _colptr_source, may_write=True)


def _colptr_outside(env, context, later):
    graph = context.windows[regs.WIN_GRAPH]
    return [later.copy(colptr=graph.length + 0x100)], None


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_window_colptr(dut):
    """A colptr past the graph window in the second layer faults with WINDOW after the first."""
    await _held_case(dut, 1121, _colptr_outside, _no_source)


def _weights_outside(env, context, later):
    weights = context.windows[regs.WIN_WEIGHTS]
    return [later.copy(w=weights.length)], None


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_window_weights(dut):
    """Weights of the second layer past their window, read while the first layer's record is
    pending, fault with WINDOW after the record."""
    await _held_case(dut, 1126, _weights_outside, _no_source, may_write=True, prompt=False,
                     slow_record=2000)


def _slverr_descriptor(env, context, later):
    start = _desc_address(context, 1)
    env.error_ranges.append((start, start + 64))
    return [later], (regs.FAULT_RD_ERR, (start, start + 1))


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_slverr_descriptor(dut):
    """SLVERR on the fetch of the second descriptor gives RD_ERR at its address after the first."""
    await _held_case(dut, 1131, _slverr_descriptor, _descriptor_source)


def _slverr_colptr(env, context, later):
    start, end = _array_range(context, regs.WIN_GRAPH, later.colptr, 4 * (later.nv + 1))
    env.error_ranges.append((start, end))
    return [later], (regs.FAULT_RD_ERR, (start, end))


def _whole_colptr_source(env, context, later):
    return _array_range(context, regs.WIN_GRAPH, later.colptr, 4 * (later.nv + 1))


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_slverr_colptr(dut):
    """SLVERR on every colptr read of the second layer gives RD_ERR after the first completes."""
    await _held_case(dut, 1141, _slverr_colptr, _whole_colptr_source)


def _weight_range(context, later):
    start = context.bus(regs.WIN_WEIGHTS, later.w)
    end = context.bus(regs.WIN_WEIGHTS, later.bias) + 4 * later.flen_out
    return start, end


def _slverr_weights(env, context, later):
    start, end = _weight_range(context, later)
    env.error_ranges.append((start, end))
    return [later], (regs.FAULT_RD_ERR, (start, end))


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_slverr_weights(dut):
    """SLVERR on the weight and bias reads of the second layer, made while the first layer's
    record is pending, gives RD_ERR after the record."""
    await _held_case(dut, 1151, _slverr_weights, lambda env, context, later:
                     _weight_range(context, later), may_write=True, prompt=False,
                     slow_record=2000)


def _two_bad_descriptors(env, context, later):
    """The second descriptor has a reserved bit set and the third an illegal code."""
    third = gcn_int8(env, context, 80, 64, 32, 1163)
    return [later.copy(extra_bits={2: 1 << 28}), third.copy(agg=7)], None


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_first_fault_kept(dut):
    """Of two later layers that fail validation, the fault of the earlier one is reported."""
    await _held_case(dut, 1161, _two_bad_descriptors, _descriptor_source)


def _later_then_earlier(env, context, later):
    """The second layer has a decreasing colptr entry and the third a reserved bit set.

    The third descriptor can fail validation before the second layer's colptr is read, and
    the fault of the second layer must then take its place.
    """
    third = gcn_int8(env, context, 80, 64, 32, 1173)
    spoiled, _ = _decreasing_colptr(env, context, later)
    return spoiled + [third.copy(extra_bits={1: 1 << 31})], None


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_held_earlier_layer_wins(dut):
    """A COLPTR fault of the second layer replaces a held validation fault of the third."""
    await _held_case(dut, 1171, _later_then_earlier, _colptr_source, may_write=True)


# Abort, disable, reset and reopen with a fault held

async def _hold(dut, seed):
    """Start a long first layer on context 1 with a second layer that fails validation.

    Returns once the second descriptor has been read and given time to be checked, while the
    first layer still runs. A fault that shows by then breaks the held-fault rule.
    """
    env, writes, requests = await _start(dut, seed)
    victim = _victim(env)
    bystander = _bystander(env)
    earlier = gcn_int8(env, victim, 360, 256, 128, seed)
    later = gcn_int8(env, victim, 120, 64, 64, seed + 1).copy(extra_bits={0: 1 << 3})
    other = gcn_int8(env, bystander, 160, 128, 64, seed + 2)
    await env.open(victim)
    await env.open(bystander)
    await env.post(victim, [earlier, later])
    await env.post(bystander, [other])

    # Wait until the second descriptor has come back, then give validation time
    address = _desc_address(victim, 1)
    deadline = env.cycle + 20_000
    while env.cycle < deadline and _first_beat(env, address, address + 64, victim.stream) is None:
        await ClockCycles(dut.clk, POLL_CYCLES)
    seen = _first_beat(env, address, address + 64, victim.stream)
    assert seen is not None, "watchdog: the second descriptor was never read"
    await ClockCycles(dut.clk, 400)
    base = regs.ctx_reg(victim.ctx, 0)
    fault = await env.read_ok(base + regs.FAULT)
    done = await env.read_ok(base + regs.DONE_COUNT)
    status = await env.read_ok(base + regs.STATUS)
    pending = await env.read_ok(base + regs.IRQ)
    qstatus = await env.read_ok(regs.QSTATUS)
    env.log.info("second descriptor read at cycle %d; at cycle %d FAULT %#x DONE_COUNT %d "
                 "STATUS %#x IRQ %d QSTATUS %#x", seen, env.cycle, fault, done, status, pending,
                 qstatus)
    assert done == 0, "the first layer completed before the fault could be held; make it larger"

    # While held, the context reads as open and running, with no fault and no interrupt
    problems = []
    if fault or status & (regs.STATUS_KILLED | 0xFF00) or not status & regs.STATUS_OPEN:
        problems.append(f"the second layer's DESC_RSV shows while the first layer runs "
                        f"(FAULT {fault:#x}, STATUS {status:#x})")
    if pending:
        problems.append("IRQ.PENDING is set while the fault is held and no layer has completed")
    if qstatus >> victim.ctx & 1:
        problems.append(f"QSTATUS {qstatus:#x} shows context {victim.ctx} quiesced while its "
                        f"fault is held")
    return env, writes, victim, bystander, earlier, later, other, problems


async def _fresh_tenant(env, writes, context, seed, problems):
    """Post a clean layer on a reopened context and check that it completes exactly."""
    fresh = gcn_int8(env, context, 150, 128, 64, seed)
    await env.post(context, [fresh])
    await env.wait_done(context, LAYER_CYCLES)
    await ClockCycles(env.dut.clk, 4)
    problems += await _check_registers(env, context)
    return fresh


async def _reopen(env, context):
    await env.write_ok(regs.ctx_reg(context.ctx, regs.CTRL), 0)
    await env.open(context)
    context.posted = []


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_while_held(dut):
    """An abort while a fault is held reports ABORT, and the reopened context runs clean."""
    env, writes, victim, bystander, earlier, later, other, problems = await _hold(dut, 1201)
    kill = env.cycle
    await env.write_ok(regs.ctx_reg(victim.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    env.log.info("aborted context %d at cycle %d with its fault held", victim.ctx, kill)
    problems += await _quiesced(env, victim, kill)
    done = await env.read_ok(regs.ctx_reg(victim.ctx, regs.DONE_COUNT))
    assert done == 0, "the first layer completed before the abort; make it larger"
    victim.expect_kill(regs.FAULT_ABORT, (0, 1), [_output_range(earlier)])

    # Give a held fault time to show, then check that the abort stays the recorded fault
    await ClockCycles(dut.clk, 3000)
    problems += await _check_registers(env, victim)
    await env.wait_done(bystander, LAYER_CYCLES)
    problems += await _check_registers(env, bystander)
    problems += _check_writes(env, writes, bystander, expected_spans(bystander, [other]))

    # Reopen: the next tenant sees no old fault and completes exactly
    await _reopen(env, victim)
    fresh = await _fresh_tenant(env, writes, victim, 1205, problems)
    problems += _check_writes(env, writes, victim, expected_spans(victim, [fresh]),
                              [_output_range(earlier)])
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_quiesce_while_held(dut):
    """QUIESCE while a fault is held records ABORT on both contexts, and a reopen runs clean."""
    env, writes, victim, bystander, earlier, later, other, problems = await _hold(dut, 1241)
    qstatus, taken = await env.quiesce_all()
    env.log.info("QSTATUS %#x %d cycles after QUIESCE with a fault held", qstatus, taken)
    if not qstatus & regs.QSTATUS_ALL_IDLE or taken > regs.QUIESCE_CYCLES:
        problems.append(f"QSTATUS {qstatus:#x} {taken} cycles after QUIESCE, every context "
                        f"quiesced within {regs.QUIESCE_CYCLES} expected")
    for context, layer in ((victim, earlier), (bystander, other)):
        done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
        assert done == 0, f"context {context.ctx} completed before QUIESCE; make its layer larger"
        context.expect_kill(regs.FAULT_ABORT, (0, 1), [_output_range(layer)])

    # Give a held fault time to show, then check that ABORT stays the recorded fault
    await ClockCycles(dut.clk, 3000)
    for context in (victim, bystander):
        problems += await _check_registers(env, context)

    # Release QUIESCE and reopen the context that held the fault
    await env.write_ok(regs.QUIESCE, 0)
    await _reopen(env, victim)
    fresh = await _fresh_tenant(env, writes, victim, 1245, problems)
    problems += _check_writes(env, writes, victim, expected_spans(victim, [fresh]),
                              [_output_range(earlier)])
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_disable_while_held(dut):
    """Clearing ENABLE while a fault is held records no fault, and the reopened context runs clean."""
    env, writes, victim, bystander, earlier, later, other, problems = await _hold(dut, 1211)
    kill = env.cycle
    await env.write_ok(regs.ctx_reg(victim.ctx, regs.CTRL), 0)
    env.log.info("disabled context %d at cycle %d with its fault held", victim.ctx, kill)
    problems += await _quiesced(env, victim, kill)

    # A disable records no fault code, and the held fault must not show later
    await ClockCycles(dut.clk, 3000)
    base = regs.ctx_reg(victim.ctx, 0)
    fault = await env.read_ok(base + regs.FAULT)
    done = await env.read_ok(base + regs.DONE_COUNT)
    status = await env.read_ok(base + regs.STATUS)
    env.log.info("after the disable: FAULT %#x DONE_COUNT %d STATUS %#x", fault, done, status)
    if fault:
        problems.append(f"FAULT {fault:#x} after a disable with a fault held, expected 0")
    if status & regs.STATUS_OPEN:
        problems.append(f"STATUS {status:#x} shows open after the disable")
    assert done == 0, "the first layer completed before the disable; make it larger"
    await env.wait_done(bystander, LAYER_CYCLES)
    problems += await _check_registers(env, bystander)
    problems += _check_writes(env, writes, bystander, expected_spans(bystander, [other]))

    # Reopen: the next tenant sees no old fault and completes exactly
    victim.dirty_ranges.append(_output_range(earlier))
    await env.open(victim)
    victim.posted = []
    fresh = await _fresh_tenant(env, writes, victim, 1215, problems)
    problems += _check_writes(env, writes, victim, expected_spans(victim, [fresh]),
                              [_output_range(earlier)])
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_reset_while_held(dut):
    """A block reset while a fault is held clears it, and both contexts then run clean layers."""
    env, writes, victim, bystander, earlier, later, other, problems = await _hold(dut, 1221)
    await env.reset_all()

    # Check reset values of both contexts and of the interrupt lines
    for context in (victim, bystander):
        for offset, (_, reset) in regs.CONTEXT_REGS.items():
            value, resp = await env.read(regs.ctx_reg(context.ctx, offset))
            if resp != 0 or value != reset:
                problems.append(f"context {context.ctx} register {offset:#x} reads {value:#x} "
                                f"after reset, expected {reset:#x}")
    summary = await env.read_ok(regs.IRQ_STATUS)
    if summary or env.irq_bits():
        problems.append(f"IRQ_STATUS {summary:#x}, irq {env.irq_bits():#x} after reset")

    # Give a held fault time to show on the closed context
    await ClockCycles(dut.clk, 3000)
    fault = await env.read_ok(regs.ctx_reg(victim.ctx, regs.FAULT))
    if fault:
        problems.append(f"FAULT {fault:#x} on context {victim.ctx} after reset, expected 0")

    # Run fresh tenants in clean regions of memory on both contexts
    fresh_victim = _victim(env, stream=0x611, region=CONTEXT_REGION + CONTEXT_SPAN * 9)
    fresh_bystander = env.context(2, stream=0x622, qos=2, weight=2,
                                  region=CONTEXT_REGION + CONTEXT_SPAN * 10)
    fresh = gcn_int8(env, fresh_victim, 150, 128, 64, 1225)
    beside = gcn_int8(env, fresh_bystander, 120, 64, 32, 1226)
    writes_after = WriteTrace(env)
    await env.open(fresh_victim)
    await env.open(fresh_bystander)
    await env.post(fresh_victim, [fresh])
    await env.post(fresh_bystander, [beside])
    await env.wait_done(fresh_victim, LAYER_CYCLES)
    await env.wait_done(fresh_bystander, LAYER_CYCLES)
    await ClockCycles(dut.clk, 4)
    problems += await _check_registers(env, fresh_victim)
    problems += await _check_registers(env, fresh_bystander)
    problems += _check_writes(env, writes_after, fresh_victim, expected_spans(fresh_victim, [fresh]))
    problems += _check_writes(env, writes_after, fresh_bystander,
                              expected_spans(fresh_bystander, [beside]))
    _finish(env, problems)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_reopen_after_held(dut):
    """After a held DESC_CHAIN fault has shown, the reopened context sees no old fault."""
    env, writes, requests = await _start(dut, 1231)
    victim = _victim(env)
    bystander = _bystander(env)
    earlier = gcn_int8(env, victim, 240, 256, 128, 1231)

    # A chain head whose chained descriptor is never posted
    later = gcn_int8(env, victim, 100, 64, 64, 1232).copy(mlp_next=1, hidden=64)
    other = gcn_int8(env, bystander, 200, 128, 64, 1233)
    await env.open(victim)
    await env.open(bystander)
    await env.post(victim, [earlier, later])
    assert victim.expected_fault == regs.FAULT_DESC_CHAIN and victim.expected_done == 1, (
        f"model expects {victim.expected_fault:#x} after {victim.expected_done} completions")
    await env.post(bystander, [other])
    clear_at, problems = await _watch_fault(env, victim, 1)
    problems += await _quiesced(env, victim, clear_at)
    await ClockCycles(dut.clk, 4)
    problems += await _check_registers(env, victim)
    problems += _check_writes(env, writes, victim, expected_spans(victim, [earlier]))

    # Reopen and run a clean layer over the same windows
    await _reopen(env, victim)
    writes_after = WriteTrace(env)
    fresh = await _fresh_tenant(env, writes_after, victim, 1235, problems)
    problems += _check_writes(env, writes_after, victim, expected_spans(victim, [fresh]))
    await env.wait_done(bystander, LAYER_CYCLES)
    problems += await _check_registers(env, bystander)
    problems += _check_writes(env, writes, bystander, expected_spans(bystander, [other]))
    _finish(env, problems)
