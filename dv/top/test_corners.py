# Top-level corner cases of the requirements

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from graphs import to_csc
from model import regs
from model.desc import Descriptor

from env import Env, cycles_ns
from layers import _bf16, bf16_layer, gcn_int8
from axi_port import Timing
from port_trace import TileTrace, WriteTrace, expected_spans

LAYER_CYCLES = 60_000


SLOW_PORTS = Timing(read_latency=(20, 150), write_latency=(10, 100), ar_stall=0.2, aw_stall=0.2,
                    w_stall=0.2, r_gap=0.2, b_gap=0.2)


async def _start(dut, seed, timing=None):
    env = Env(dut, seed=seed)
    await env.start()
    if timing is not None:
        for port in env.ports:
            port.set_timing(timing)
    return env, WriteTrace(env)


async def _finish_contexts(env, writes, contexts, cycles=LAYER_CYCLES):
    """Wait for every context, then check write bytes, registers and outputs of each."""
    for context in contexts:
        await env.wait_done(context, cycles)
    await ClockCycles(env.dut.clk, 4)
    problems = []
    for context in contexts:
        for problem in writes.check_bytes(context, expected_spans(context, context.posted)):
            env.log.error("write trace of context %d: %s", context.ctx, problem)
            problems.append(f"context {context.ctx}: {problem}")
    for context in contexts:
        await env.check_context(context)
    assert not problems, "; ".join(problems)
    env.finish()


def _sparse_graph(nv, degrees, sources, seed):
    """CSC graph whose in-edges of vertex v come from len degrees[v] draws of sources."""
    rng = np.random.default_rng(seed)
    destinations = np.repeat(np.arange(nv), degrees)
    rows = rng.choice(sources, size=int(np.sum(degrees)))
    return to_csc(rows, destinations, nv, keep_multi=True)


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_mean_no_in_edges(dut):
    """MEAN without a self edge over vertices with no in-edges gives zero, INT8 and BF16 at once."""
    env, writes = await _start(dut, 601)
    int8_context = env.context(0, stream=0xB00, qos=0, weight=1)
    bf16_context = env.context(6, stream=0xB06, qos=0, weight=1)
    nv = 150
    degrees = np.random.default_rng(601).integers(0, 4, size=nv)
    degrees[::5] = 0
    degrees[60:90] = 0
    graph = _sparse_graph(nv, degrees, np.arange(nv), 601)
    env.log.info("%d of %d vertices have no in-edges", int(np.sum(degrees == 0)), nv)
    int8_layer = gcn_int8(env, int8_context, nv, 64, 32, 601, graph=graph, agg=regs.AGG_MEAN,
                          self_loop=0, act=regs.ACT_NONE)
    bf16_layer_desc = bf16_layer(env, bf16_context, nv, 64, 32, 602, graph=graph,
                                 agg=regs.AGG_MEAN, self_loop=0, act=regs.ACT_NONE)
    await env.open(int8_context)
    await env.open(bf16_context)
    await env.post(int8_context, [int8_layer])
    await env.post(bf16_context, [bf16_layer_desc])
    await _finish_contexts(env, writes, [int8_context, bf16_context])


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_window_shrinks_to_empty(dut):
    """Source rows in two clusters 1,070 rows apart: no read of a row without an edge."""
    env = Env(dut, seed=611)
    await env.start()
    await env.write_ok(regs.WU_CAP, 16)
    context = env.context(1, stream=0xB01, qos=0, weight=1)
    nv = 1200
    used = np.concatenate([np.arange(0, 30), np.arange(1100, 1130)])
    degrees = np.random.default_rng(611).integers(0, 4, size=nv)
    degrees[300:600] = 0
    graph = _sparse_graph(nv, degrees, used, 611)
    sources = set(int(row) for row in graph[1])
    layer = gcn_int8(env, context, nv, 256, 16, 611, graph=graph, agg=regs.AGG_SUM, self_loop=0)
    env.log.info("%d edges from %d distinct source rows; vertices 300 to 599 have none",
                 len(graph[1]), len(sources))
    await env.open(context)
    env.recording = True
    await env.post(context, [layer])
    await env.wait_done(context, LAYER_CYCLES)
    await env.check_context(context)

    # Check every feature read against the rows that have an edge
    window = context.windows[regs.WIN_FEAT_IN]
    row_bytes = layer.flen_in
    base = context.bus(regs.WIN_FEAT_IN, layer.x_in)
    stray = []
    read_rows = set()
    for _, _, user, address, beats in env.requests:
        if user != context.stream or not window.base <= address < window.end():
            continue
        first = (address - base) // row_bytes
        last = (address + 64 * beats - 1 - base) // row_bytes
        rows = set(range(max(first, 0), min(last, nv - 1) + 1))
        read_rows |= rows
        if not rows & sources:
            stray.append(address)
    env.log.info("feature reads touched %d rows, %d reads hit no source row",
                 len(read_rows), len(stray))
    assert not stray, f"{len(stray)} feature reads of rows without edges, first at {stray[0]:#x}"
    assert sources <= read_rows, f"source rows never read: {sorted(sources - read_rows)[:8]}"
    env.finish()


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_hub_10000_edges(dut):
    """A hub of 10,000 in-edges at the default WU_CAP of 4,096, cut into three pieces."""
    env, writes = await _start(dut, 621, SLOW_PORTS)
    context = env.context(2, stream=0xB02, qos=0, weight=1)
    nv = 400
    degrees = np.random.default_rng(621).integers(1, 6, size=nv)
    degrees[200] = 10_000
    graph = _sparse_graph(nv, degrees, np.arange(nv), 621)
    colptr = graph[0]
    env.log.info("hub vertex 200 has %d in-edges", int(colptr[201] - colptr[200]))
    layer = gcn_int8(env, context, nv, 64, 32, 621, graph=graph)
    await env.open(context)
    await env.post(context, [layer])
    await _finish_contexts(env, writes, [context])


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_last_gather_in_combination(dut):
    """SLVERR on the last feature row of an interval while another context is in combination."""
    env = Env(dut, seed=631)
    await env.start()
    tiles = TileTrace(env)
    busy = env.context(1, stream=0xB11, qos=1, weight=1)
    victim = env.context(2, stream=0xB12, qos=1, weight=1)
    long_layer = gcn_int8(env, busy, 128, 1024, 128, 631)
    short_layer = gcn_int8(env, victim, 100, 64, 32, 632)

    # Answer SLVERR on the row of the last vertex, the highest source row of the interval
    row = victim.bus(regs.WIN_FEAT_IN, short_layer.x_in + (short_layer.nv - 1) * 64)
    env.error_ranges.append((row, row + 64))
    await env.open(busy)
    await env.open(victim)
    env.recording = True
    await env.post(busy, [long_layer])
    deadline = env.cycle + 30_000
    while not tiles.spans and env.cycle < deadline:
        await ClockCycles(dut.clk, 16)
    assert tiles.spans, "context 1 never reached combination"
    env.log.info("context 1 in combination from cycle %d; posting context 2", tiles.spans[0].first)
    await env.post(victim, [short_layer])
    victim.expect_kill(regs.FAULT_RD_ERR, (row - row % 128, row + 64),
                       [(short_layer.x_out, short_layer.nv * short_layer.flen_out)])
    await env.wait_done(victim, LAYER_CYCLES)
    taken, status = await env.wait_quiesced(victim, regs.QUIESCE_CYCLES + 200)
    env.log.info("context 2 quiesced after %s cycles", taken)
    assert taken is not None and taken <= regs.QUIESCE_CYCLES, (
        f"context 2 not quiesced within {regs.QUIESCE_CYCLES} cycles, STATUS {status:#x}")
    await env.wait_done(busy, LAYER_CYCLES)
    await env.check_context(busy)
    await env.check_context(victim)

    # Check that the error beat returned while context 1 was in combination
    error_beats = [cycle for cycle, _, user, address, in env.beats
                   if user == victim.stream and row - row % 128 <= address < row + 64]
    env.log.info("error beats at cycles %s; tile spans %s", error_beats[:4], tiles.summary())
    assert error_beats, "no read of the faulting row reached the port"
    assert tiles.busy(busy.ctx, error_beats[0]), (
        f"context 1 was not in combination at cycle {error_beats[0]}")
    env.finish()


async def _flen_500_602(dut, seed, fmt):
    env, writes = await _start(dut, seed, SLOW_PORTS)
    context = env.context(3, stream=0xB03, qos=0, weight=1, sizes=(1 << 20, 1 << 21, 1 << 21, 1 << 20))
    if fmt == regs.FMT_BF16:
        layers = [bf16_layer(env, context, 80, 500, 64, seed),
                  bf16_layer(env, context, 70, 602, 40, seed + 1, agg=regs.AGG_MEAN)]
    else:
        layers = [gcn_int8(env, context, 80, 500, 64, seed),
                  gcn_int8(env, context, 70, 602, 40, seed + 1, agg=regs.AGG_MEAN)]
    env.shrink(context, regs.WIN_FEAT_IN)
    await env.open(context)
    await env.post(context, layers)
    await _finish_contexts(env, writes, [context], 2 * LAYER_CYCLES)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_flen_500_602_int8(dut):
    """INT8 rows of 500 and 602 elements, ending mid-beat at a feat_in window cut tight."""
    await _flen_500_602(dut, 641, regs.FMT_INT8)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_flen_500_602_bf16(dut):
    """BF16 rows of 500 and 602 elements, ending mid-beat at a feat_in window cut tight."""
    await _flen_500_602(dut, 643, regs.FMT_BF16)


# Destination, its source rows, and the expected MAX, for the NaN and infinity case
SPECIAL_ROWS = [-np.inf, np.inf, np.nan, -0.0, 0.0, -1.0, -2.0, 3.0, -np.inf, 1.0e38]
SPECIAL_DESTINATIONS = [[0, 8], [0, 5, 1], [2, 1], [3, 4], [3], [5, 6], [0, 2], [], [6, 0], [9, 7]]


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_bf16_nan_inf_max(dut):
    """BF16 MAX of NaN, infinities and signed zeros passed straight through, with a MAX readout."""
    env, writes = await _start(dut, 651)
    context = env.context(4, stream=0xB04, qos=0, weight=1)
    first = len(SPECIAL_ROWS)
    nv = first + len(SPECIAL_DESTINATIONS)
    sources = [row for rows in SPECIAL_DESTINATIONS for row in rows]
    destinations = [first + index for index, rows in enumerate(SPECIAL_DESTINATIONS)
                    for _ in rows]
    colptr, rowidx = to_csc(sources, destinations, nv)
    features = np.zeros((nv, 1), np.float32)
    features[:first, 0] = SPECIAL_ROWS

    # Weights 1 and -1 with a bias of -0 carry each aggregated value to the output exactly
    weights = _bf16([[1.0, -1.0]])
    bias = np.array([0x80000000, 0x80000000], np.uint32)
    desc = Descriptor(agg=regs.AGG_MAX, fmt=regs.FMT_BF16, nv=nv, flen_in=1, flen_out=2,
                      readout=regs.RO_MAX, ro_first=first, ro_last=nv - 1)
    desc = env.layer(context, desc, colptr=colptr, rowidx=rowidx, features=_bf16(features),
                     weights=weights, bias=bias)
    await env.open(context)
    await env.post(context, [desc])
    outputs = np.frombuffer(bytes(context.mirror[regs.WIN_FEAT_OUT][
        desc.x_out + 4 * first:desc.x_out + 4 * nv]), dtype="<u2").reshape(-1, 2)
    env.log.info("expected outputs: %s", " ".join(f"{row[0]:04x}/{row[1]:04x}" for row in outputs))
    await _finish_contexts(env, writes, [context])


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_int8_mean_2048_in_edges(dut):
    """INT8 MEAN over two hubs of 2,048 in-edges of 100 and 127 gives exactly 100 and 127."""
    env, writes = await _start(dut, 661)
    context = env.context(5, stream=0xB05, qos=0, weight=1)
    nv = 2100
    rng = np.random.default_rng(661)
    sources = list(rng.integers(0, nv, size=2 * (nv - 2)))
    destinations = list(np.repeat(np.arange(nv - 2), 2))
    for hub in (nv - 2, nv - 1):
        sources += list(range(2048))
        destinations += [hub] * 2048
    colptr, rowidx = to_csc(sources, destinations, nv)
    features = rng.integers(-128, 128, size=(nv, 16)).astype(np.int8)
    features[:2048, :8] = 100
    features[:2048, 8:] = 127

    # Identity weights carry the activations to the outputs unchanged
    desc = Descriptor(agg=regs.AGG_MEAN, nv=nv, flen_in=16, flen_out=16, agg_mult=1,
                      agg_shift=15, out_mult=1, out_shift=0)
    desc = env.layer(context, desc, colptr=colptr, rowidx=rowidx, features=features,
                     weights=np.eye(16, dtype=np.int8), bias=np.zeros(16, "<i4"))
    await env.open(context)
    await env.post(context, [desc])
    hub_rows = np.frombuffer(bytes(context.mirror[regs.WIN_FEAT_OUT][
        desc.x_out + 16 * (nv - 2):desc.x_out + 16 * nv]), dtype=np.int8)
    assert hub_rows.tolist() == ([100] * 8 + [127] * 8) * 2, f"model gives {hub_rows.tolist()}"
    await _finish_contexts(env, writes, [context])
