# Combination rate seen at the output rows

import cocotb
from cocotb.triggers import RisingEdge
import numpy as np

from model import regs

from env import Env, cycles_ns
from layers import bf16_layer, gcn_int8
from port_trace import RequestTrace
from test_shares import fixed_memory

RATE_VERTICES = 384
MEMORY_LATENCY = 40
INT8_MACS = 2048
TILE_WIDTH = 64
TILE_FLOOR = 66
BF16_CYCLES_PER_K = 4
RATE_SLACK = 0.01


def tile_bound(desc):
    """Cycles per vertex of the specified combination rate for a layer's shape.

    A 64-wide tile takes max(flen_in, 66) INT8 cycles or max(4 * flen_in, 66) BF16 cycles and
    covers the vertices that the MACs of one cycle serve across its 64 columns.
    """
    k_cycles = desc.flen_in * (BF16_CYCLES_PER_K if desc.fmt == regs.FMT_BF16 else 1)
    tiles = -(-desc.flen_out // TILE_WIDTH)
    rows_per_tile = INT8_MACS // TILE_WIDTH
    return tiles * max(k_cycles, TILE_FLOOR) / rows_per_tile


def row_times(env, trace, context, desc):
    """Cycle of the last write request that covers each output row."""
    row_bytes = desc.flen_out * desc.esize
    first = context.bus(regs.WIN_FEAT_OUT, desc.x_out)
    times = np.full(desc.nv, -1, dtype=np.int64)
    for request in trace.requests:
        if not request.write or request.user != context.stream:
            continue
        low = max(request.address, first)
        high = min(request.address + 64 * request.beats, first + desc.nv * row_bytes)
        if low >= high:
            continue
        rows = slice((low - first) // row_bytes, (high - 1 - first) // row_bytes + 1)
        times[rows] = np.maximum(times[rows], request.cycle)
    return times


async def tile_beats(env, times):
    """Note the cycle of every beat that the combination engine hands to bw_post."""
    comb = env.dut.u_comb
    while True:
        await RisingEdge(env.dut.clk)
        taken = comb.m_tile_valid.value & comb.m_tile_ready.value
        if taken.is_resolvable:
            times.extend([env.cycle] * bin(int(taken)).count("1"))


async def measure_rate(dut, seed, make_layer):
    """Run one layer of self loops alone and check its output spacing over the middle half."""
    env = Env(dut, seed=seed)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    context = env.context(0, stream=0xC00, qos=0, weight=1)
    colptr = np.zeros(RATE_VERTICES + 1, dtype=np.uint32)
    rowidx = np.zeros(0, dtype=np.uint32)
    desc = make_layer(env, context, (colptr, rowidx))
    await env.open(context)
    trace = RequestTrace(env)
    beats = []
    watcher = cocotb.start_soon(tile_beats(env, beats))
    env.log.info("posting %s %d to %d over %d vertices with self loops only",
                 "BF16" if desc.fmt == regs.FMT_BF16 else "INT8", desc.flen_in, desc.flen_out,
                 desc.nv)
    await env.post(context, [desc])
    await env.wait_done(context, 40_000)
    await env.check_context(context)
    watcher.cancel()
    env.finish()

    # Time the rows of the middle half
    times = row_times(env, trace, context, desc)
    assert (times >= 0).all(), f"{int((times < 0).sum())} output rows never seen on AW"
    low, high = RATE_VERTICES // 4, 3 * RATE_VERTICES // 4
    rate = (times[high - 1] - times[low - 1]) / (high - low)
    bound = tile_bound(desc)
    group_ends = times[31::32]
    env.log.info("cycles between the last rows of 32-row groups: %s", np.diff(group_ends).tolist())
    env.log.info("output rows %d..%d: %.2f cycles per vertex, bound %.2f", low, high - 1, rate,
                 bound)

    # Time the same groups at the tile stream, to tell the engine from the output writes
    group_beats = 32 * -(-desc.flen_out // TILE_WIDTH)
    beat_ends = beats[group_beats - 1::group_beats]
    assert len(beat_ends) == RATE_VERTICES // 32, f"{len(beats)} tile beats seen"
    engine = (beat_ends[high // 32 - 1] - beat_ends[low // 32 - 1]) / (high - low)
    env.log.info("tile beats of the same rows: %.2f cycles per vertex, groups %s", engine,
                 np.diff(beat_ends).tolist())
    assert rate <= bound * (1 + RATE_SLACK), (
        f"{rate:.2f} cycles per vertex, the specified rate gives {bound:.2f}")


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_66_to_128(dut):
    """INT8 66 to 128 at the specified rate of max(flen_in, 66) cycles per tile."""
    await measure_rate(dut, 501, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 66, 128, 501, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_80_to_128(dut):
    """INT8 80 to 128 at the specified rate."""
    await measure_rate(dut, 502, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 80, 128, 502, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_256_to_64(dut):
    """INT8 256 to 64 at the specified rate."""
    await measure_rate(dut, 503, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 256, 64, 503, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_bf16_17_to_128(dut):
    """BF16 17 to 128 at the specified rate of max(4 * flen_in, 66) cycles per tile."""
    await measure_rate(dut, 504, lambda env, context, graph: bf16_layer(
        env, context, RATE_VERTICES, 17, 128, 504, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_bf16_24_to_128(dut):
    """BF16 24 to 128 at the specified rate."""
    await measure_rate(dut, 505, lambda env, context, graph: bf16_layer(
        env, context, RATE_VERTICES, 24, 128, 505, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_64_to_64(dut):
    """INT8 64 to 64, one 66-cycle tile per group of two-block rows."""
    await measure_rate(dut, 513, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 64, 64, 513, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_66_to_64(dut):
    """INT8 66 to 64, one tile per group at the 66-cycle floor."""
    await measure_rate(dut, 506, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 66, 64, 506, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_130_to_64(dut):
    """INT8 130 to 64, one tile per group of rows with a partial fifth block."""
    await measure_rate(dut, 507, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 130, 64, 507, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_200_to_64(dut):
    """INT8 200 to 64 at the specified rate."""
    await measure_rate(dut, 508, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 200, 64, 508, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_300_to_64(dut):
    """INT8 300 to 64, ten blocks per row against 300 array cycles per group."""
    await measure_rate(dut, 509, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 300, 64, 509, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_67_to_128(dut):
    """INT8 67 to 128, one element past the floor and a third block per row."""
    await measure_rate(dut, 510, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 67, 128, 510, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_int8_96_to_128(dut):
    """INT8 96 to 128 at the specified rate."""
    await measure_rate(dut, 511, lambda env, context, graph: gcn_int8(
        env, context, RATE_VERTICES, 96, 128, 511, graph=graph))


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_rate_bf16_17_to_64(dut):
    """BF16 17 to 64, one 68-cycle tile per group."""
    await measure_rate(dut, 512, lambda env, context, graph: bf16_layer(
        env, context, RATE_VERTICES, 17, 64, 512, graph=graph))
