# Offsets past 4 GB, abort against completion, bucket and quantum values, ring head after kills

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from cocotbext.axi.sparse_memory import SparseMemory

from graphs import uniform_degree
from model import regs
from model.desc import Descriptor
from model.layer import Graph, aggregate_int8, completion_record

from env import FEAT_OUT_FILL, Context, Env, Window, cycles_ns
from layers import bf16_layer, gcn_coefficients, gcn_int8, out_scale
from port_trace import RequestTrace
from test_top import _quiesce_within

# Windows of 2^32 - 1 granules, one after another from 16 TB
HUGE_GRANULES = (1 << 32) - 1
HUGE_REGION = 1 << 44
HUGE_STRIDE = 1 << 38
FOUR_GB = 1 << 32
OFFSET_VERTICES = 64
OFFSET_DEGREE = 4
OFFSET_FLEN = 64
MARGIN = 1024


# Layouts past 4 GB

def huge_context(env, ctx, stream, ring_base=0x1000, cq_base=0x1000, ring_size=4, cq_size=4):
    """Open a context whose four windows each span 2^32 - 1 granules, mirrored sparsely."""
    context = Context(ctx, stream, 0, 1, ring_base=ring_base, ring_size=ring_size,
                      cq_base=cq_base, cq_size=cq_size)
    for window in range(4):
        base = HUGE_REGION + HUGE_STRIDE * window
        length = HUGE_GRANULES * regs.GRANULE
        assert base + length <= 1 << 48
        context.windows.append(Window(base, length))
        context.mirror.append(SparseMemory(length))
    fill(env, context, regs.WIN_FEAT_OUT, cq_base, 64 * cq_size)
    env.contexts[ctx] = context
    env.streams[stream] = context
    return context


def fill(env, context, window, offset, length):
    """Write the feat_out fill over a span, in memory and in the mirror."""
    env.put(context, window, offset, bytes([FEAT_OUT_FILL]) * length)


def offset_layer(env, context, seed, colptr=0x2000, rowidx=0x4000, coef=0x8000,
                 selfcoef=0xA000, x_in=0x10000, w=0x10000, bias=0x20000, x_out=0x10000,
                 first_edge=0):
    """Place an INT8 SUM_COEF layer with self loops at given offsets.

    colptr starts at first_edge, so edge e lies at rowidx + 4 * e and coef + 2 * e.
    Returns the descriptor and the read spans (window, offset, length) of its arrays.
    """
    rng = np.random.default_rng(seed)
    nv = OFFSET_VERTICES
    columns, rows = uniform_degree(nv, OFFSET_DEGREE, seed=seed)
    edges = len(rows)
    coefficients, self_coefficients = gcn_coefficients(columns, rows, nv)
    features = rng.integers(-128, 128, size=(nv, OFFSET_FLEN)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(OFFSET_FLEN, OFFSET_FLEN)).astype(np.int8)
    biases = rng.integers(-20000, 20000, size=OFFSET_FLEN).astype("<i4")
    desc = Descriptor(agg=regs.AGG_SUM_COEF, self_loop=1, nv=nv, flen_in=OFFSET_FLEN,
                      flen_out=OFFSET_FLEN, agg_mult=3, agg_shift=16, act=regs.ACT_RELU,
                      colptr=colptr, rowidx=rowidx, coef=coef, selfcoef=selfcoef, x_in=x_in,
                      w=w, bias=bias, x_out=x_out)
    h = aggregate_int8(desc, Graph(nv, columns, rows, coef=coefficients,
                                   selfcoef=self_coefficients), features)
    desc.out_mult, desc.out_shift = out_scale(h, weights)

    # Write every array at its offset
    arrays = [
        (regs.WIN_GRAPH, colptr, (columns.astype(np.int64) + first_edge).astype("<u4")),
        (regs.WIN_GRAPH, rowidx + 4 * first_edge, rows.astype("<u4")),
        (regs.WIN_GRAPH, coef + 2 * first_edge, coefficients),
        (regs.WIN_GRAPH, selfcoef, self_coefficients),
        (regs.WIN_FEAT_IN, x_in, features),
        (regs.WIN_WEIGHTS, w, weights),
        (regs.WIN_WEIGHTS, bias, biases),
    ]
    spans = []
    for window, offset, array in arrays:
        raw = np.ascontiguousarray(array).tobytes()
        env.put(context, window, offset, raw)
        spans.append((window, offset, len(raw)))
    fill(env, context, regs.WIN_FEAT_OUT, x_out, nv * OFFSET_FLEN)
    env.log.info("layer of %d edges from edge %d: colptr %#x, rowidx %#x..%#x, coef %#x, "
                 "x_in %#x, w %#x, x_out %#x", edges, first_edge, colptr, rowidx + 4 * first_edge,
                 rowidx + 4 * (first_edge + edges), coef + 2 * first_edge, x_in, w, x_out)
    return desc, spans


async def run_offsets(env, context, descs, spans, cycles=12_000):
    """Post the layers, wait for them and check results and every request's bus address."""
    spans = list(spans) + [(regs.WIN_GRAPH, context.ring_base + 64 * index, 64)
                           for index in range(len(descs))]
    trace = RequestTrace(env)
    await env.open(context)
    await env.post(context, descs)
    problems = []
    try:
        done, fault = await env.wait_done(context, cycles)
    except AssertionError as error:
        problems.append(str(error))
        done, fault = None, 0
    if done is not None and (fault or done != context.expected_done):
        address = (await env.read_ok(regs.ctx_reg(context.ctx, regs.FAULT_ADDR_LO))
                   | await env.read_ok(regs.ctx_reg(context.ctx, regs.FAULT_ADDR_HI)) << 32)
        problems.append(f"DONE_COUNT {done} of {context.expected_done}, FAULT {fault:#x} at "
                        f"{address:#x}")

    # Check every request against the arrays of its window
    reads = writes = 0
    outputs = [(regs.WIN_FEAT_OUT, desc.x_out, desc.nv * desc.flen_out * desc.esize)
               for desc in descs]
    outputs += [(regs.WIN_FEAT_OUT, context.cq_base + 64 * index, 64)
                for index in range(len(descs))]
    for request in trace.requests:
        if request.user != context.stream:
            continue
        first = request.address - request.address % 64
        last = first + 64 * request.beats
        targets = outputs if request.write else spans
        hit = any(first < context.bus(window, offset) + length
                  and context.bus(window, offset) < last for window, offset, length in targets)
        writes += request.write
        reads += not request.write
        if not hit:
            kind = "write" if request.write else "read"
            windows = [area for area in context.windows
                       if area.base <= request.address < area.end()]
            where = (f"{regs.WINDOW_NAMES[context.windows.index(windows[0])]} offset "
                     f"{request.address - windows[0].base:#x}" if windows else "no window")
            problems.append(f"{kind} at {request.address:#x} ({where}) at cycle "
                            f"{request.cycle} touches none of the layer's arrays")
    env.log.info("%d reads and %d write bursts of context %d checked against the arrays", reads,
                 writes, context.ctx)

    # Compare outputs and records with the model, with a margin on each side
    for window, offset, length in outputs:
        low = max(offset - MARGIN, 0)
        seen = env.memory.read(context.bus(window, low), length + 2 * MARGIN)
        expected = context.mirror[window][low:low + length + 2 * MARGIN]
        if seen != expected:
            wrong = sum(a != b for a, b in zip(seen, expected))
            problems.append(f"{wrong} bytes differ around feat_out offset {offset:#x}")
    env.finish()
    assert not problems, "; ".join(problems[:8])


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_offset_rows_cross_4gb(dut):
    """Input rows from feat_in offset 0xFFFFFC00 cross offset 2^32 and are read at base plus offset."""
    env = Env(dut, seed=601)
    await env.start()
    context = huge_context(env, 0, 0xD00)
    desc, spans = offset_layer(env, context, 601, x_in=FOUR_GB - 0x400)
    await run_offsets(env, context, [desc], spans)


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_offset_colptr_cross_4gb(dut):
    """A colptr array at graph offset 0xFFFFFFC0 is read across offset 2^32."""
    env = Env(dut, seed=602)
    await env.start()
    context = huge_context(env, 0, 0xD01)
    desc, spans = offset_layer(env, context, 602, colptr=FOUR_GB - 0x40)
    await run_offsets(env, context, [desc], spans)


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_offset_rowidx_ends_past_4gb(dut):
    """A rowidx array from graph offset 0xFFFFFE00 ends past offset 2^32."""
    env = Env(dut, seed=603)
    await env.start()
    context = huge_context(env, 0, 0xD02)
    desc, spans = offset_layer(env, context, 603, rowidx=FOUR_GB - 0x200)
    await run_offsets(env, context, [desc], spans)


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_offset_ring_and_records_cross_4gb(dut):
    """RING_BASE and CQ_BASE at 0xFFFFFFC0, so the second descriptor and record lie at offset 2^32."""
    env = Env(dut, seed=604)
    await env.start()
    context = huge_context(env, 0, 0xD03, ring_base=FOUR_GB - 0x40, cq_base=FOUR_GB - 0x40)
    first, spans = offset_layer(env, context, 604)
    second, more = offset_layer(env, context, 605, colptr=0x2200, rowidx=0x5000, coef=0x9000,
                                selfcoef=0xA200, x_in=0x20000, w=0x30000, bias=0x40000,
                                x_out=0x20000)
    await run_offsets(env, context, [first, second], spans + more)


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_offset_edges_near_6gb(dut):
    """colptr values from 2^30 put rowidx + 4 * e near 6 GB and coef + 2 * e near 5 GB."""
    env = Env(dut, seed=606)
    await env.start()
    context = huge_context(env, 0, 0xD04)
    desc, spans = offset_layer(env, context, 606, rowidx=0x8000_0000, coef=0xC000_0000,
                               first_edge=1 << 30)
    await run_offsets(env, context, [desc], spans)


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_offset_weights_and_outputs_cross_4gb(dut):
    """Self coefficients from 0xFFFFFFC0, weights and output rows from 0xFFFFFC00 cross offset 2^32."""
    env = Env(dut, seed=607)
    await env.start()
    context = huge_context(env, 0, 0xD05)
    desc, spans = offset_layer(env, context, 607, selfcoef=FOUR_GB - 0x40, w=FOUR_GB - 0x400,
                               x_out=FOUR_GB - 0x400)
    await run_offsets(env, context, [desc], spans)


# Abort against the completion record

ABORT_BEFORE = 20
ABORT_AFTER = 10


async def post_record_layer(env, context, desc):
    """Open the context, post the layer and return the cycle after the doorbell."""
    fill(env, context, regs.WIN_FEAT_OUT, desc.x_out, desc.nv * desc.flen_out * desc.esize)
    fill(env, context, regs.WIN_FEAT_OUT, context.cq_base, 64 * context.cq_size)
    await env.open(context)
    await env.post(context, [desc])
    return env.cycle


@cocotb.test(timeout_time=cycles_ns(200_000), timeout_unit="ns")
async def test_abort_beside_record(dut):
    """An abort swept across a layer's end: the record is either written whole and counted, or neither."""
    env = Env(dut, seed=611)
    await env.start()
    context = env.context(0, stream=0xD10, qos=0, weight=1)
    desc = bf16_layer(env, context, 3, 32, 32, 611)
    record_bus = context.bus(regs.WIN_FEAT_OUT, context.cq_base)
    trace = RequestTrace(env)
    control = regs.ctx_reg(context.ctx, regs.CTRL)

    # Time the record alone
    doorbell = await post_record_layer(env, context, desc)
    await env.wait_done(context, 10_000)
    await env.check_context(context)
    record_aw = [request.cycle for request in trace.requests
                 if request.write and request.address == record_bus]
    assert len(record_aw) == 1, f"record AW seen {len(record_aw)} times"
    lead = record_aw[0] - doorbell
    env.log.info("record AW %d cycles after the doorbell", lead)
    expected_rows = bytes(context.mirror[regs.WIN_FEAT_OUT][desc.x_out:desc.x_out
                                                            + desc.nv * desc.flen_out * 2])
    expected_record = completion_record(context.ctx, 0, 1)

    # Sweep the abort across the record
    problems = []
    outcomes = []
    for delay in range(lead - ABORT_BEFORE, lead + ABORT_AFTER):
        await env.reset_all()
        trace.requests.clear()
        doorbell = await post_record_layer(env, context, desc)
        await ClockCycles(env.dut.clk, max(1, delay - (env.cycle - doorbell)))
        issued = env.cycle
        await env.write_ok(control, regs.CTRL_ENABLE | regs.CTRL_ABORT)
        answered = env.cycle
        await _quiesce_within(env, context)
        done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
        fault = await env.read_ok(regs.ctx_reg(context.ctx, regs.FAULT))
        record = env.memory.read(record_bus, 64)
        rows = env.memory.read(context.bus(regs.WIN_FEAT_OUT, desc.x_out), len(expected_rows))
        aw = [request.cycle for request in trace.requests
              if request.write and request.address == record_bus]
        offset = f"{aw[0] - answered:+d}" if aw else "none"
        written = record == expected_record
        untouched = record == bytes([FEAT_OUT_FILL]) * 64
        outcomes.append(f"{issued - doorbell}:{offset}:{done}")
        env.log.info("abort issued %d cycles after the doorbell, answered %d, record AW %s "
                     "cycles after the answer, record %s, DONE_COUNT %d, FAULT %#x",
                     issued - doorbell, answered - doorbell, offset,
                     "whole" if written else "untouched" if untouched else "partial", done, fault)
        if not (written or untouched):
            problems.append(f"abort at +{issued - doorbell}: record partly written")
        if written != (done == 1) or done > 1:
            problems.append(f"abort at +{issued - doorbell}: record "
                            f"{'written' if written else 'not written'}, DONE_COUNT {done}")
        if aw and aw[0] < issued and not (written and done == 1):
            problems.append(f"abort at +{issued - doorbell}: record taken on AW before the abort "
                            f"was issued, yet not written whole and counted")
        if done == 1 and rows != expected_rows:
            problems.append(f"abort at +{issued - doorbell}: counted with output rows not all "
                            f"written")
        if fault != regs.FAULT_ABORT:
            problems.append(f"abort at +{issued - doorbell}: FAULT {fault:#x}")
    env.log.info("abort cycle : record AW after the answer : DONE_COUNT  %s", " ".join(outcomes))
    env.finish()
    assert not problems, "; ".join(problems[:6])


# Register values that must not stop a context

SMALL_DEPTHS = (0, 1, 4, 8, 11)
SMALL_VERTICES = 16
IDLE_LIMIT = 2_000
VALUE_CYCLES = 30_000


async def wait_progress(env, context):
    """Wait for the context's layer; return a problem when its ports go quiet or time runs out.

    A small bucket may make the layer slow, so only a span of IDLE_LIMIT cycles without any
    request at the ports counts as a hang before VALUE_CYCLES.
    """
    base = regs.ctx_reg(context.ctx, 0)
    start = last_change = env.cycle
    seen = None
    while True:
        done = await env.read_ok(base + regs.DONE_COUNT)
        fault = await env.read_ok(base + regs.FAULT)
        if done >= context.expected_done or fault:
            return None
        requests = sum(port.read_count + port.write_count for port in env.ports)
        if requests != seen:
            seen, last_change = requests, env.cycle
        quiet = env.cycle - last_change
        if quiet > IDLE_LIMIT or env.cycle - start > VALUE_CYCLES:
            head = await env.read_ok(base + regs.RING_HEAD)
            status = await env.read_ok(base + regs.STATUS)
            return (f"layer not done after {env.cycle - start} cycles, no request for {quiet} "
                    f"cycles, {requests} requests in all, RING_HEAD {head}, STATUS "
                    f"{status:#x}, FAULT {fault:#x}")
        await ClockCycles(env.dut.clk, 100)


async def run_small_layer(env, index, configure):
    """Open a fresh context after configure(context) and run one small layer; return a problem or None."""
    if index:
        await env.reset_all()
    context = env.context(0, stream=0xD20 + index, qos=0, weight=1,
                          region=0x20_0000_0000 + (1 << 26) * index)
    layer = gcn_int8(env, context, SMALL_VERTICES, 16, 16, 620 + index,
                     graph=uniform_degree(SMALL_VERTICES, 1, seed=620 + index))
    label = await configure(context)
    await env.open(context)
    start = env.cycle
    await env.post(context, [layer])
    problem = await wait_progress(env, context)
    if problem:
        return f"{label}: {problem}"
    try:
        await env.check_context(context)
    except AssertionError as error:
        return f"{label}: {error}"
    env.log.info("%s: layer done in %d cycles", label, env.cycle - start)
    return None


async def small_bucket_depths(dut, rate):
    env = Env(dut, seed=620 + rate)
    await env.start()
    problems = []
    for index, depth in enumerate(SMALL_DEPTHS):
        async def configure(context, depth=depth):
            value = rate | depth << 16
            await env.write_ok(regs.ctx_reg(context.ctx, regs.RD_TB), value)
            readback = await env.read_ok(regs.ctx_reg(context.ctx, regs.RD_TB))
            expected = regs.stored_rd_tb(value)
            env.log.info("RD_TB written %#010x, reads back %#010x, expected %#010x", value,
                         readback, expected)
            if readback != expected:
                problems.append(f"RD_TB written {value:#x} reads back {readback:#x}, expected "
                                f"{expected:#x}")
            context.rd_tb = expected
            return f"RD_TB rate {rate} depth {depth}"
        problem = await run_small_layer(env, index, configure)
        if problem:
            env.log.info("%s", problem)
            problems.append(problem)
    env.finish()
    assert not problems, "; ".join(problems)


@cocotb.test(timeout_time=cycles_ns(200_000), timeout_unit="ns")
async def test_small_read_depth_rate_16(dut):
    """RD_TB depths 0, 1, 4, 8 and 11 at 16 beats per 16 cycles read back as 32, and each layer completes."""
    await small_bucket_depths(dut, 16)


@cocotb.test(timeout_time=cycles_ns(200_000), timeout_unit="ns")
async def test_small_read_depth_rate_63(dut):
    """RD_TB depths 0, 1, 4, 8 and 11 at 63 beats per 16 cycles read back as 32, and each layer completes."""
    await small_bucket_depths(dut, 63)


@cocotb.test(timeout_time=cycles_ns(40_000), timeout_unit="ns")
async def test_quantum_zero(dut):
    """QUANTUM written 0 reads back as 1, and a layer posted after it completes."""
    env = Env(dut, seed=630)
    await env.start()
    problems = []

    async def configure(context):
        await env.write_ok(regs.QUANTUM, 0)
        readback = await env.read_ok(regs.QUANTUM)
        env.log.info("QUANTUM written 0, reads back %d", readback)
        if readback != regs.stored_quantum(0):
            problems.append(f"QUANTUM written 0 reads back {readback}, expected "
                            f"{regs.stored_quantum(0)}")
        return "QUANTUM 0"
    problem = await run_small_layer(env, 0, configure)
    if problem:
        problems.append(problem)
    env.finish()
    assert not problems, "; ".join(problems)


# Ring head after a kill

async def read_ring(env, context):
    base = regs.ctx_reg(context.ctx, 0)
    return (await env.read_ok(base + regs.RING_HEAD), await env.read_ok(base + regs.RING_TAIL))


async def kill_second_layer(dut, seed, kill):
    """Post two layers, kill the context once both are fetched, and watch RING_HEAD until the reopen.

    kill is "fault" (the second descriptor has a reserved bit set), "abort" or "disable".
    """
    env = Env(dut, seed=seed)
    await env.start()
    context = env.context(0, stream=0xD30, qos=0, weight=1)
    base = regs.ctx_reg(context.ctx, 0)
    first = gcn_int8(env, context, 256, 64, 64, seed, graph=uniform_degree(256, 8, seed=seed))
    second = gcn_int8(env, context, 512, 64, 64, seed + 1,
                      graph=uniform_degree(512, 8, seed=seed + 1))
    if kill == "fault":
        second = second.copy(extra_bits={0: 1 << 3})
    await env.open(context)
    await env.post(context, [first, second])
    problems = []

    # Wait until both descriptors are fetched, or the fault of the second is raised, then kill
    head = tail = fault = 0
    for _ in range(2_000):
        head, tail = await read_ring(env, context)
        fault = await env.read_ok(base + regs.FAULT)
        if fault if kill == "fault" else head == 2:
            break
        await ClockCycles(dut.clk, 5)
    done = await env.read_ok(base + regs.DONE_COUNT)
    env.log.info("RING_HEAD %d RING_TAIL %d DONE_COUNT %d FAULT %#x before the kill", head,
                 tail, done, fault)
    if kill == "fault":
        assert fault, "the second descriptor's fault was not raised"
    else:
        assert head == 2 and done < 2, "both descriptors not seen fetched while the second ran"
    if kill == "abort":
        await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_ABORT)
    elif kill == "disable":
        await env.write_ok(base + regs.CTRL, 0)

    # Watch the head through the quiesce
    start = env.cycle
    heads = set()
    status = 0
    while env.cycle - start < regs.QUIESCE_CYCLES + 200:
        head, tail = await read_ring(env, context)
        heads.add(head)
        status = await env.read_ok(base + regs.STATUS)
        if status & regs.STATUS_QUIESCED:
            break
    done = await env.read_ok(base + regs.DONE_COUNT)
    fault = await env.read_ok(base + regs.FAULT)
    env.log.info("after the %s: RING_HEAD seen %s, RING_TAIL %d, STATUS %#x, DONE_COUNT %d, "
                 "FAULT %#x", kill, sorted(heads), tail, status, done, fault)
    if heads != {2} or tail != 2:
        problems.append(f"after the {kill}: RING_HEAD read {sorted(heads)}, RING_TAIL {tail}, "
                        f"expected 2 and 2")
    if not status & regs.STATUS_QUIESCED:
        problems.append(f"not quiesced within {regs.QUIESCE_CYCLES} cycles, STATUS {status:#x}")
    expected_fault = {"fault": regs.FAULT_DESC_RSV, "abort": regs.FAULT_ABORT,
                      "disable": regs.FAULT_NONE}[kill]
    if fault != expected_fault:
        problems.append(f"FAULT {fault:#x}, expected {expected_fault:#x}")

    # Reopen: the head holds until the enable, which clears it
    if kill != "disable":
        await env.write_ok(base + regs.CTRL, 0)
    head, tail = await read_ring(env, context)
    if head != 2:
        problems.append(f"RING_HEAD {head} with the context closed before the reopen")
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE)
    control = await env.read_ok(base + regs.CTRL)
    head, tail = await read_ring(env, context)
    done = await env.read_ok(base + regs.DONE_COUNT)
    fault = await env.read_ok(base + regs.FAULT)
    env.log.info("after the reopen: CTRL %d RING_HEAD %d RING_TAIL %d DONE_COUNT %d FAULT %#x",
                 control, head, tail, done, fault)
    if (control & regs.CTRL_ENABLE, head, tail, done, fault) != (1, 0, 0, 0, 0):
        problems.append(f"after the reopen CTRL {control}, RING_HEAD {head}, RING_TAIL {tail}, "
                        f"DONE_COUNT {done}, FAULT {fault:#x}")
    env.finish()
    assert not problems, "; ".join(problems)


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_ring_head_after_descriptor_fault(dut):
    """The second of two fetched layers faults DESC_RSV: RING_HEAD stays 2 until the reopen."""
    await kill_second_layer(dut, 641, "fault")


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_ring_head_after_abort(dut):
    """Abort once both layers are fetched: RING_HEAD stays 2 until the reopen."""
    await kill_second_layer(dut, 643, "abort")


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_ring_head_after_disable(dut):
    """Clear CTRL.ENABLE once both layers are fetched: RING_HEAD stays 2 until the reopen."""
    await kill_second_layer(dut, 645, "disable")
