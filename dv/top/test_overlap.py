# Interval overlap of a context alone

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from graphs import uniform_degree, varied_degree
from model import regs

from env import Env, cycles_ns
from layers import gcn_int8
from port_trace import RequestTrace
from test_comb_rate import tile_bound
from test_shares import MEMORY_LATENCY, fixed_memory
from test_targets import read_port_utilization

STATED_UTILIZATION = 0.755
UTILIZATION_VERTICES = 2048
UTILIZATION_WATCHDOG = 200_000
HALF_ELEMENTS = 131072
WIDE_VERTICES = 2048
WIDE_DEGREE = 20
WIDE_WATCHDOG = 150_000
PORTS = 2
PROGRESS_CYCLES = 10_000
READOUT_CYCLES = 69

# Memory round trips on the way to the first combination and after the last: descriptor,
# colptr, rowidx, feature rows, weights, and the output write before the record
ROUND_TRIPS = 6


def pad16(length):
    return -(-length // 16) * 16


def interval_vertices(desc):
    """V_MAX of the interface specification (Intervals) for a layer's row lengths."""
    return min(1024, HALF_ELEMENTS // (pad16(desc.flen_in) + pad16(desc.hidden)))


def terms_per_cycle(desc):
    """Aggregation terms per cycle at the stated rate for the layer's rows (INT8)."""
    if desc.flen_in <= 128:
        return 4
    if desc.flen_in <= 256:
        return 2
    return 1


def interval_rows(graph, first, end):
    """Distinct feature rows that the destinations first .. end - 1 read, self rows included."""
    colptr, rowidx = graph
    sources = rowidx[int(colptr[first]):int(colptr[end])].astype(np.int64)
    return np.union1d(sources, np.arange(first, end))


def row_beats(desc, rows):
    """64-byte beats that the feature rows of a layer span in memory."""
    length = desc.flen_in * desc.esize
    start = desc.x_in + rows * length
    return int(np.sum((start % 64 + length + 63) // 64))


def output_spans(trace, context, desc):
    """Cycles of the first and last output write of each interval of a layer."""
    row_bytes = desc.flen_out * desc.esize
    base = context.bus(regs.WIN_FEAT_OUT, desc.x_out)
    size = interval_vertices(desc)
    spans = {}
    for request in trace.requests:
        if not request.write or request.user != context.stream:
            continue
        offset = request.address - base
        if not 0 <= offset < desc.nv * row_bytes:
            continue
        interval = offset // row_bytes // size
        low, high = spans.get(interval, (request.cycle, request.cycle))
        spans[interval] = (min(low, request.cycle), max(high, request.cycle))
    return [spans[index] for index in sorted(spans)]


def report_overlap(env, trace, context, desc):
    """Log the feature beats read while each interval but the last writes its output rows.

    Output rows leave as their groups are combined, so these are the reads of the next
    interval that overlap this one's combination. Returns the beats of every such span.
    """
    feat_in = context.windows[regs.WIN_FEAT_IN]
    cycles = np.array(sorted(cycle for cycle, _, _, address in env.beats
                             if feat_in.base <= address < feat_in.end()), dtype=np.int64)
    overlapped = []
    for index, (first, last) in enumerate(output_spans(trace, context, desc)[:-1]):
        beats = int(np.searchsorted(cycles, last, side="right")
                    - np.searchsorted(cycles, first, side="left"))
        overlapped.append(beats)
        env.log.info("interval %d writes its rows over cycles %d..%d, %d feature beats read "
                     "meanwhile", index, first, last, beats)
    return overlapped


async def report_progress(env, trace):
    """Log the read beats and write requests seen so far every PROGRESS_CYCLES cycles."""
    while True:
        await ClockCycles(env.dut.clk, PROGRESS_CYCLES)
        writes = sum(1 for request in trace.requests if request.write)
        env.log.info("cycle %d: %d read beats and %d write requests so far", env.cycle,
                     len(env.beats), writes)


async def run_alone(dut, seed, nv, flen_in, flen_out, graph, watchdog):
    """Run one INT8 SUM_COEF layer with self loops of a context alone on a fixed 170-cycle
    memory and return the environment, context, layer, request trace and layer cycles."""
    env = Env(dut, seed=seed)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    feat_in = max(1 << 20, nv * flen_in + (1 << 16))
    feat_out = max(1 << 20, nv * flen_out + (1 << 16))
    context = env.context(0, stream=0xD00, qos=0, weight=4,
                          sizes=(1 << 20, feat_in, 1 << 20, feat_out))
    env.log.info("placing %d vertices, %d edges, INT8 %d to %d, and running the model", nv,
                 len(graph[1]), flen_in, flen_out)
    desc = gcn_int8(env, context, nv, flen_in, flen_out, seed, graph=graph)
    await env.open(context)
    trace = RequestTrace(env)

    # Time the layer from its doorbell to its completion
    env.recording = True
    start = env.cycle
    progress = cocotb.start_soon(report_progress(env, trace))
    await env.post(context, [desc])
    await env.wait_done(context, watchdog)
    progress.cancel()
    cycles = env.cycle - start
    env.recording = False
    env.log.info("layer done %d cycles after the doorbell", cycles)
    await env.check_context(context)
    env.finish()
    return env, context, desc, trace, cycles


@cocotb.test(timeout_time=cycles_ns(UTILIZATION_WATCHDOG + 20_000), timeout_unit="ns")
async def test_utilization_flen_500_alone(dut):
    """2,048 vertices of 0 to 16 in-edges, INT8 500 to 128, alone: read ports busy 75.5%."""
    graph = varied_degree(UTILIZATION_VERTICES, 16, seed=611)
    env, context, desc, trace, cycles = await run_alone(
        dut, 611, UTILIZATION_VERTICES, 500, 128, graph, UTILIZATION_WATCHDOG)
    utilization = read_port_utilization(env, context, desc.flen_in)
    report_overlap(env, trace, context, desc)
    env.log.info("read port utilization at flen_in 500 alone %.3f over a layer of %d cycles "
                 "(limit %.3f)", utilization, cycles, STATED_UTILIZATION)
    assert utilization >= STATED_UTILIZATION, (
        f"read port utilization {utilization:.3f} below {STATED_UTILIZATION}")


def overlap_bound(env, desc, graph):
    """Layer cycles of a combination-bound layer whose intervals overlap, at the stated rates.

    Every interval is combined at the specified rate, one after the other. Only the first
    interval's graph, feature and weight reads (one beat per port per cycle) and its
    aggregation (terms per cycle of the Throughput and latency table) come before the first
    combination, each taken in full as if none overlapped another. The memory round trips
    of the first interval and of the last output write, the readout of the last tile and
    the last group's output beats are added.
    """
    vertices = interval_vertices(desc)
    colptr = graph[0].astype(np.int64)
    combination = int(desc.nv * tile_bound(desc))
    rows = interval_rows(graph, 0, vertices)
    feature = row_beats(desc, rows) / PORTS
    terms = int(colptr[vertices]) + vertices
    aggregation = terms / terms_per_cycle(desc)
    graph_bytes = 4 * (vertices + 1) + 6 * int(colptr[vertices]) + 2 * vertices
    graph_reads = -(-graph_bytes // 64) / PORTS
    weight_reads = -(-(desc.flen_in * desc.flen_out + 4 * desc.flen_out) // 64) / PORTS
    tail = ROUND_TRIPS * MEMORY_LATENCY + READOUT_CYCLES + 32 * desc.flen_out // 64 / PORTS
    bound = combination + feature + aggregation + graph_reads + weight_reads + tail
    env.log.info("bound %d cycles: combination %d at the specified rate, first interval of %d "
                 "vertices with %d feature beats over %d rows (%d cycles), %d terms (%d "
                 "cycles), graph %d and weight %d cycles, %d cycles of round trips and tail",
                 bound, combination, vertices, row_beats(desc, rows), len(rows), feature, terms,
                 aggregation, graph_reads, weight_reads, tail)
    return int(bound)


@cocotb.test(timeout_time=cycles_ns(WIDE_WATCHDOG + 20_000), timeout_unit="ns")
async def test_int8_256_layer_alone(dut):
    """2,048 vertices of 20 in-edges, INT8 256 to 256, alone: four intervals of 512 vertices
    overlap, so the layer takes its combination and the fill of its first interval."""
    graph = uniform_degree(WIDE_VERTICES, WIDE_DEGREE, seed=621)
    env, context, desc, trace, cycles = await run_alone(
        dut, 621, WIDE_VERTICES, 256, 256, graph, WIDE_WATCHDOG)
    bound = overlap_bound(env, desc, graph)
    report_overlap(env, trace, context, desc)
    read_port_utilization(env, context, desc.flen_in)
    env.log.info("layer of INT8 256 to 256 alone took %d cycles, %.3f of the bound %d", cycles,
                 cycles / bound, bound)
    assert cycles <= bound, f"layer took {cycles} cycles, bound {bound}"
