# Top-level tests that hold at every size of the block

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from graphs import batch_of_small, citation_like, power_law, to_csc
from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import bf16_layer, gcn_int8, gin_chain, int8_layer_on_rows, sampled_layer
from port_trace import WriteTrace, expected_spans
from test_top import _quiesce_within

LAYER_CYCLES = 60_000
AGGREGATIONS = (regs.AGG_SUM, regs.AGG_SUM_COEF, regs.AGG_MEAN, regs.AGG_MAX, regs.AGG_MIN)
AGG_NAMES = ("SUM", "SUM_COEF", "MEAN", "MAX", "MIN")
SLOW_PORTS = Timing(read_latency=(20, 170), write_latency=(10, 120), ar_stall=0.2, aw_stall=0.2,
                    w_stall=0.2, r_gap=0.2, b_gap=0.2)


def _wu_cap_max():
    """Largest WU_CAP of the build under test, 4,096 at full size."""
    return int(cocotb.plusargs.get("wu_cap_max", regs.WU_CAP_MAX))


def _seed(base):
    """Seed of a test, moved by the plusarg +seed_offset to run the same tests on other data."""
    return base + int(cocotb.plusargs.get("seed_offset", 0))


def _shape(desc):
    fmt = "BF16" if desc.fmt == regs.FMT_BF16 else "INT8"
    return (f"{fmt} {AGG_NAMES[desc.agg]} nv {desc.nv} flen {desc.flen_in} to {desc.flen_out}"
            f"{' self' if desc.self_loop else ''}{' readout' if desc.readout else ''}")


def _sizes(feat_in=1 << 20, feat_out=1 << 20):
    return (1 << 20, max(feat_in, 1 << 20), 1 << 20, max(feat_out, 1 << 20))


def _int8(env, context, nv, flen_in, flen_out, seed, agg, self_loop=1, graph=None):
    graph = citation_like(nv, 4.0, seed) if graph is None else graph
    return int8_layer_on_rows(env, context, graph, flen_in, flen_out, seed, agg=agg,
                              self_loop=self_loop)


def _with_empty_vertices(nv, seed):
    """Graph in which every seventh vertex and some others have no in-edges."""
    rng = np.random.default_rng(seed)
    degree = rng.integers(0, 5, size=nv)
    degree[::7] = 0
    colptr = np.concatenate([[0], np.cumsum(degree)]).astype(np.uint32)
    rowidx = np.concatenate([np.sort(rng.choice(nv, size=count, replace=False))
                             for count in degree]).astype(np.uint32)
    return colptr, rowidx


def _dirty(desc):
    return (desc.x_out, desc.nv * desc.flen_out * desc.esize)


async def _start(dut, seed, timing=None):
    """Reset the block; with timing, give both ports random latency and stalls."""
    env = Env(dut, seed=seed)
    await env.start()
    if timing is not None:
        env.log.info("ports with latency %s cycles and stalls on every channel",
                     timing.read_latency)
        for port in env.ports:
            port.set_timing(timing)
        env.watch_stalls()
    return env


def _log_rows(env, context, descs):
    """Log how many output rows of each completed layer differ from the model."""
    window = context.windows[regs.WIN_FEAT_OUT]
    for index, desc in enumerate(descs):
        if desc.chained:
            continue
        final = descs[index + 1] if desc.mlp_next else desc
        row = final.flen_out * final.esize
        start, end = final.x_out, final.x_out + final.nv * row
        seen = np.frombuffer(env.memory.read(window.base + start, end - start), np.uint8)
        expected = np.frombuffer(bytes(context.mirror[regs.WIN_FEAT_OUT][start:end]), np.uint8)
        wrong = np.nonzero((seen != expected).reshape(final.nv, row).any(axis=1))[0]
        if len(wrong):
            env.log.warning("context %d layer %d (%s): %d of %d rows differ, first %d, last %d",
                            context.ctx, index, _shape(desc), len(wrong), final.nv, int(wrong[0]),
                            int(wrong[-1]))


async def _run_ring(env, context, descs, cycles, trace=None):
    """Open a context, post descs as one ring, wait for all of them and check everything."""
    await env.open(context)
    for desc in descs:
        env.log.info("context %d: %s", context.ctx, _shape(desc))
    start = env.cycle
    await env.post(context, descs)
    await env.wait_done(context, cycles)
    env.log.info("context %d: %d layers done in %d cycles", context.ctx, context.expected_done,
                 env.cycle - start)
    problems = []
    if trace is not None:
        await ClockCycles(env.dut.clk, 4)
        problems = trace.check_bytes(context, expected_spans(context, descs))
        for problem in problems:
            env.log.error("write trace of context %d: %s", context.ctx, problem)
    _log_rows(env, context, descs)
    await env.check_context(context)
    assert not problems, f"context {context.ctx}: " + "; ".join(problems)


async def _wait_running(env, context, limit=20_000):
    """Wait until a context has reads outstanding, so a kill meets it in flight."""
    deadline = env.cycle + limit
    while env.cycle < deadline:
        if sum(port.outstanding(context.stream) for port in env.ports) >= 4:
            return
        await ClockCycles(env.dut.clk, 8)
    raise AssertionError(f"watchdog: context {context.ctx} issued no reads in {limit} cycles")


async def _wait_fault(env, context, limit):
    """Wait until a context records a fault; return the cycle it was seen."""
    deadline = env.cycle + limit
    address = regs.ctx_reg(context.ctx, regs.FAULT)
    while env.cycle < deadline:
        if await env.read_ok(address):
            return env.cycle
        await ClockCycles(env.dut.clk, 4)
    raise AssertionError(f"watchdog: context {context.ctx} recorded no fault in {limit} cycles")


async def _assert_running(env, context, label):
    done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
    assert done < context.expected_done, (
        f"context {context.ctx} finished its layers before the {label}; make them larger")


# Registers of the build

@cocotb.test(timeout_time=cycles_ns(20_000), timeout_unit="ns")
async def test_wu_cap_limits(dut):
    """WU_CAP resets to the build's largest cap and clamps every write to 16 up to it."""
    cap = _wu_cap_max()
    env = Env(dut, seed=_seed(701))
    await env.start(first_access=True)
    env.log.info("build under test has a work-unit cap of %d", cap)

    # Check the reset value and the clamp on both sides
    value = await env.read_ok(regs.WU_CAP)
    if value != cap:
        env.error(f"WU_CAP resets to {value}, expected {cap}")
    for written in (0, 5, 16, 17, 100, cap - 1, cap, cap + 1, 4096, 4097, 0x1FFF, 0xFFFFFFFF):
        expected = min(max(written, regs.WU_CAP_MIN), cap)
        await env.write_ok(regs.WU_CAP, written)
        value = await env.read_ok(regs.WU_CAP)
        env.log.info("WU_CAP written %#x reads %d", written, value)
        if value != expected:
            env.error(f"WU_CAP after writing {written:#x} reads {value}, expected {expected}")

    # Check the other global registers keep their full-size reset values
    for address, (_, reset) in regs.GLOBAL_REGS.items():
        if address == regs.WU_CAP:
            continue
        value = await env.read_ok(address)
        if value != reset:
            env.error(f"global register {address:#06x} reads {value:#x}, expected {reset:#x}")
    env.finish()


# One context, rows that are not whole beats

@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_int8_odd_lengths(dut):
    """INT8 layers of every aggregation at flen 1, 33, 70, 200, 300 and 1,024, MEAN over empty vertices."""
    env = await _start(dut, _seed(711), SLOW_PORTS)
    trace = WriteTrace(env)
    context = env.context(2, stream=0x702, qos=1, weight=2, cq_size=8)
    shapes = ((1, 33, regs.AGG_SUM, 1), (33, 70, regs.AGG_SUM_COEF, 1),
              (70, 200, regs.AGG_MEAN, 0), (200, 1, regs.AGG_MAX, 1),
              (300, 33, regs.AGG_MIN, 0), (33, 300, regs.AGG_MEAN, 1))
    descs = [_int8(env, context, 56, flen_in, flen_out, _seed(711) + index, agg, self_loop)
             for index, (flen_in, flen_out, agg, self_loop) in enumerate(shapes)]

    # Add MEAN over vertices without in-edges, and rows of the largest length
    descs[2] = _int8(env, context, 56, 70, 200, _seed(713), regs.AGG_MEAN, 0,
                     graph=_with_empty_vertices(56, _seed(713)))
    descs.append(_int8(env, context, 16, 1024, 70, _seed(717), regs.AGG_SUM_COEF))
    await _run_ring(env, context, descs, 6 * LAYER_CYCLES, trace)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_bf16_odd_lengths(dut):
    """BF16 layers of every aggregation at flen 1, 33, 70 and 200, MAX and MIN with NaN and infinities, MEAN over empty vertices."""
    env = await _start(dut, _seed(721))
    trace = WriteTrace(env)
    context = env.context(4, stream=0x704, qos=0, weight=1, cq_size=8)
    shapes = ((33, 70, regs.AGG_SUM_COEF, 1, False), (70, 33, regs.AGG_SUM, 1, False),
              (1, 70, regs.AGG_MEAN, 0, False), (200, 1, regs.AGG_MAX, 1, True),
              (33, 33, regs.AGG_MIN, 0, True))
    descs = []
    for index, (flen_in, flen_out, agg, self_loop, specials) in enumerate(shapes):
        seed = _seed(721) + index
        graph = _with_empty_vertices(48, seed) if agg == regs.AGG_MEAN else None
        descs.append(bf16_layer(env, context, 48, flen_in, flen_out, seed, agg=agg,
                                specials=specials, self_loop=self_loop, graph=graph))
    await _run_ring(env, context, descs, 6 * LAYER_CYCLES, trace)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_lane_and_tile_edges(dut):
    """Rows one element either side of 64 and 128 bytes, and outputs either side of 32 and 64."""
    env = await _start(dut, _seed(791))
    trace = WriteTrace(env)
    context = env.context(7, stream=0x707, qos=2, weight=1, cq_size=8)
    int8_shapes = ((63, 31, regs.AGG_SUM_COEF), (64, 32, regs.AGG_MAX), (65, 65, regs.AGG_SUM),
                   (127, 64, regs.AGG_MEAN), (129, 96, regs.AGG_MIN))
    bf16_shapes = ((31, 33, regs.AGG_SUM_COEF), (32, 63, regs.AGG_MEAN), (65, 32, regs.AGG_MAX))
    descs = [_int8(env, context, 40, flen_in, flen_out, _seed(791) + index, agg)
             for index, (flen_in, flen_out, agg) in enumerate(int8_shapes)]
    descs += [bf16_layer(env, context, 40, flen_in, flen_out, _seed(796) + index, agg=agg)
              for index, (flen_in, flen_out, agg) in enumerate(bf16_shapes)]
    await _run_ring(env, context, descs, 6 * LAYER_CYCLES, trace)
    env.finish()


def _spread_sources(nv, degree, seed):
    """Graph whose vertices take degree in-edges from rows drawn over the whole layer."""
    rng = np.random.default_rng(seed)
    sources = rng.integers(0, nv, size=degree * nv)
    destinations = np.repeat(np.arange(nv), degree)
    return to_csc(sources, destinations, nv)


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_sources_over_many_windows(dut):
    """INT8 layers whose sources spread over the layer: MEAN at flen 16 over 300 vertices, SUM_COEF at 33 over 1,200."""
    env = await _start(dut, _seed(801))
    trace = WriteTrace(env)
    context = env.context(0, stream=0x700, qos=0, weight=1)
    descs = [_int8(env, context, 300, 16, 16, _seed(801), regs.AGG_MEAN, 0,
                   graph=_spread_sources(300, 2, _seed(801))),
             _int8(env, context, 1200, 33, 1, _seed(802), regs.AGG_SUM_COEF, 1,
                   graph=_spread_sources(1200, 3, _seed(802)))]
    await _run_ring(env, context, descs, 3 * LAYER_CYCLES, trace)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_spread_mean_self_loops(dut):
    """INT8 MEAN with self loops at flen 16 over 2,100 vertices of two spread in-edges, under a 40,000-cycle watchdog."""
    env = await _start(dut, _seed(803))
    context = env.context(0, stream=0x700, qos=0, weight=1)
    desc = _int8(env, context, 2100, 16, 16, _seed(803), regs.AGG_MEAN, 1,
                 graph=_spread_sources(2100, 2, _seed(803)))
    await _run_ring(env, context, [desc], 40_000)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(5 * LAYER_CYCLES), timeout_unit="ns")
async def test_hub_past_cap(dut):
    """A hub of 1,100 in-edges and a sampled layer, after WU_CAP is written above the build's cap."""
    cap = _wu_cap_max()
    env = await _start(dut, _seed(731))
    trace = WriteTrace(env)

    # Ask for a cap of 4,096, which the reduced block clamps
    await env.write_ok(regs.WU_CAP, 4096)
    value = await env.read_ok(regs.WU_CAP)
    env.log.info("WU_CAP reads %d after writing 4096", value)
    assert value == cap, f"WU_CAP reads {value}, expected {cap}"

    # Run a power-law layer whose hub is cut into pieces at the reduced cap
    context = env.context(6, stream=0x706, qos=1, weight=1)
    colptr, rowidx, hubs = power_law(96, 6.0, hubs=1, hub_degree=1100, seed=_seed(731))
    env.log.info("hub vertex %s with %d in-edges, %d edges in all", hubs.tolist(),
                 int(colptr[hubs[0] + 1] - colptr[hubs[0]]), len(rowidx))
    descs = [_int8(env, context, 96, 70, 33, _seed(731), regs.AGG_SUM_COEF, 1,
                   graph=(colptr, rowidx)),
             sampled_layer(env, context, 80, 9, 33, 70, _seed(732))]
    await _run_ring(env, context, descs, 4 * LAYER_CYCLES, trace)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_readout_and_gin(dut):
    """SUM, MEAN and MAX readouts at flen 33 to 70, and INT8 and BF16 GIN chains of odd widths."""
    env = await _start(dut, _seed(741))
    trace = WriteTrace(env)
    context = env.context(1, stream=0x701, qos=2, weight=3, ring_size=16, cq_size=8)
    colptr, rowidx, ranges = batch_of_small(6, seed=_seed(741))
    nv = len(colptr) - 1
    descs = []
    for index, mode in enumerate((regs.RO_SUM, regs.RO_MEAN, regs.RO_MAX)):
        first, last = ranges[1 + index]
        desc = gcn_int8(env, context, nv, 33, 70, _seed(741) + index, graph=(colptr, rowidx),
                        agg=regs.AGG_SUM, readout=mode)
        descs.append(desc.copy(ro_first=first, ro_last=last))
    first, last = ranges[4]
    desc = bf16_layer(env, context, nv, 70, 33, _seed(744), graph=(colptr, rowidx),
                      agg=regs.AGG_SUM, act=regs.ACT_NONE, readout=regs.RO_SUM)
    descs.append(desc.copy(ro_first=first, ro_last=last))
    descs += gin_chain(env, context, 40, 70, 33, 200, _seed(745))
    descs += gin_chain(env, context, 40, 33, 70, 1, _seed(746), fmt=regs.FMT_BF16)
    await _run_ring(env, context, descs, 6 * LAYER_CYCLES, trace)
    env.finish()


# Several contexts at once

@cocotb.test(timeout_time=cycles_ns(5 * LAYER_CYCLES), timeout_unit="ns")
async def test_two_contexts_weighted(dut):
    """Contexts of weights 1 and 3, one INT8 and one BF16 then INT8, each with two odd-length layers."""
    env = await _start(dut, _seed(751))
    light = env.context(3, stream=0x753, qos=1, weight=1)
    heavy = env.context(5, stream=0x755, qos=3, weight=3)
    light_descs = [_int8(env, light, 90, 200, 33, _seed(751), regs.AGG_SUM_COEF),
                   _int8(env, light, 60, 33, 70, _seed(752), regs.AGG_MAX, 0)]
    heavy_descs = [bf16_layer(env, heavy, 64, 70, 33, _seed(753), agg=regs.AGG_MEAN),
                   _int8(env, heavy, 70, 33, 200, _seed(754), regs.AGG_SUM)]

    # Post both rings before waiting, so the two contexts share the engines
    await env.open(light)
    await env.open(heavy)
    for context, descs in ((light, light_descs), (heavy, heavy_descs)):
        for desc in descs:
            env.log.info("context %d (weight %d): %s", context.ctx, context.weight, _shape(desc))
        await env.post(context, descs)
    finished = {}
    for context in (light, heavy):
        await env.wait_done(context, 4 * LAYER_CYCLES)
        finished[context.ctx] = env.cycle
    env.log.info("finish cycles by context: %s", finished)
    await env.check_context(light)
    await env.check_context(heavy)
    env.finish()


EIGHT_WEIGHTS = (1, 1, 1, 1, 2, 2, 4, 4)


def _eighth_layer(env, context, index):
    """One small layer per context, the formats, aggregations and lengths differing."""
    seed = _seed(761) + index
    flen_in, flen_out = ((1, 33), (33, 70), (70, 1), (200, 33), (33, 33), (70, 70), (300, 1),
                         (1, 200))[index]
    agg = AGGREGATIONS[index % len(AGGREGATIONS)]
    if index % 2:
        return bf16_layer(env, context, 32, flen_in, flen_out, seed, agg=agg,
                          self_loop=int(index % 3 != 0))
    return _int8(env, context, 32, flen_in, flen_out, seed, agg, self_loop=int(index % 3 != 0))


@cocotb.test(timeout_time=cycles_ns(6 * LAYER_CYCLES), timeout_unit="ns")
async def test_eight_contexts_weighted(dut):
    """Eight contexts weighted 1,1,1,1,2,2,4,4, each with two layers of its own shape, on slow ports."""
    env = await _start(dut, _seed(761), SLOW_PORTS)
    contexts = [env.context(ctx, stream=0x760 + ctx, qos=ctx % 4, weight=weight)
                for ctx, weight in enumerate(EIGHT_WEIGHTS)]
    rings = {}
    for context in contexts:
        first = _eighth_layer(env, context, context.ctx)
        second = _eighth_layer(env, context, (context.ctx + 3) % 8)
        rings[context.ctx] = [first, second]
        env.log.info("context %d (weight %d): %s; %s", context.ctx, context.weight,
                     _shape(first), _shape(second))
        await env.open(context)

    # Ring every doorbell before waiting on any context
    for context in contexts:
        await env.post(context, rings[context.ctx])
    for context in contexts:
        await env.wait_done(context, 5 * LAYER_CYCLES)
    for context in contexts:
        await env.check_context(context)
    env.finish()


# Kills of one context while another runs

@cocotb.test(timeout_time=cycles_ns(8 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_and_kill_beside_running(dut):
    """Abort one context, then kill it by clearing ENABLE, while another runs; both reopen cleanly."""
    env = await _start(dut, _seed(771))
    victim = env.context(1, stream=0x771, qos=1, weight=2, sizes=_sizes(1 << 21, 1 << 21))
    bystander = env.context(2, stream=0x772, qos=2, weight=2)
    base = regs.ctx_reg(victim.ctx, 0)
    await env.open(victim)
    await env.open(bystander)

    # Abort the victim with its reads in flight while the bystander runs an INT8 layer
    stale = _int8(env, victim, 400, 300, 70, _seed(771), regs.AGG_SUM_COEF)
    await env.post(victim, [stale])
    await env.post(bystander, [_int8(env, bystander, 120, 70, 33, _seed(772), regs.AGG_MEAN)])
    await _wait_running(env, victim)
    await _assert_running(env, bystander, "abort")
    env.log.info("aborting context %d with %d transactions outstanding", victim.ctx,
                 sum(port.outstanding(victim.stream) for port in env.ports))
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_ABORT)
    await _quiesce_within(env, victim)
    victim.expect_kill(regs.FAULT_ABORT, (0, 1), [_dirty(stale)])
    await env.wait_done(bystander, 2 * LAYER_CYCLES)
    await env.check_context(victim)
    await env.check_context(bystander)
    await env.write_ok(base + regs.IRQ, 1)

    # Reopen the victim and kill it by clearing ENABLE while the bystander runs BF16
    await env.write_ok(base + regs.CTRL, 0)
    await env.open(victim)
    stale = bf16_layer(env, victim, 300, 200, 70, _seed(773), agg=regs.AGG_MAX)
    await env.post(victim, [stale])
    running = bf16_layer(env, bystander, 100, 33, 70, _seed(774), agg=regs.AGG_SUM)
    await env.post(bystander, [running])
    await _wait_running(env, victim)
    await _assert_running(env, bystander, "kill")
    env.log.info("clearing ENABLE of context %d with %d transactions outstanding", victim.ctx,
                 sum(port.outstanding(victim.stream) for port in env.ports))
    await env.write_ok(base + regs.CTRL, 0)
    status = await _quiesce_within(env, victim)
    victim.expect_kill(regs.FAULT_NONE, (0, 1), [_dirty(stale)])

    # Check that this kill records no fault and leaves the context closed
    fault = await env.read_ok(base + regs.FAULT)
    done = await env.read_ok(base + regs.DONE_COUNT)
    pending = await env.read_ok(base + regs.IRQ)
    env.log.info("after the kill: STATUS %#x FAULT %#x DONE_COUNT %d IRQ %d", status, fault, done,
                 pending)
    if fault != regs.FAULT_NONE or status >> 8 & 0xFF:
        env.error(f"a kill by clearing ENABLE recorded fault {fault:#x}, STATUS {status:#x}")
    if status & regs.STATUS_OPEN or not status & regs.STATUS_KILLED:
        env.error(f"STATUS {status:#x} after clearing ENABLE, expected killed and not open")
    if done:
        env.error(f"the killed layer completed before the kill (DONE_COUNT {done}); make it larger")
    if pending or env.irq_bits() >> victim.ctx & 1:
        env.error(f"IRQ.PENDING {pending} after a kill that clears ENABLE, which is no fault")
    await env.wait_done(bystander, 2 * LAYER_CYCLES)
    await env.check_context(bystander)

    # Reopen the victim once more and run a layer through the freed buffers
    fresh = [_int8(env, victim, 80, 300, 70, _seed(775), regs.AGG_SUM_COEF),
             bf16_layer(env, victim, 40, 200, 70, _seed(776), agg=regs.AGG_MAX)]
    await env.open(victim)
    await env.post(victim, fresh)
    await env.wait_done(victim, 3 * LAYER_CYCLES)
    await env.check_context(victim)
    env.finish()


def _spoil_row_range(env, context, desc, edge):
    """Put a row index at nv on one edge, past the first work units of the layer."""
    value = int(desc.nv).to_bytes(4, "little")
    env.put(context, regs.WIN_GRAPH, desc.rowidx + 4 * edge, value)


@cocotb.test(timeout_time=cycles_ns(5 * LAYER_CYCLES), timeout_unit="ns")
async def test_faults_beside_running(dut):
    """A ROW_RANGE fault past the first 512 edges and an SLVERR on a BF16 feature row, beside a good context."""
    env = await _start(dut, _seed(781))
    spoiled = env.context(1, stream=0x781, qos=1, weight=2)
    erred = env.context(5, stream=0x785, qos=1, weight=1)
    bystander = env.context(2, stream=0x782, qos=2, weight=2)

    # Spoil edge 700 of a layer with about 1,200 edges
    bad = _int8(env, spoiled, 300, 70, 33, _seed(781), regs.AGG_SUM_COEF)
    _spoil_row_range(env, spoiled, bad, 700)

    # Answer SLVERR to the BF16 row of vertex 50, which ends in the middle of a beat
    flawed = bf16_layer(env, erred, 80, 33, 70, _seed(782), agg=regs.AGG_MEAN)
    row = erred.bus(regs.WIN_FEAT_IN, flawed.x_in + 50 * 33 * 2)
    env.error_ranges.append((row, row + 66))
    good = [_int8(env, bystander, 150, 33, 200, _seed(783), regs.AGG_MIN),
            bf16_layer(env, bystander, 60, 70, 33, _seed(784), agg=regs.AGG_SUM_COEF)]

    for context in (spoiled, erred, bystander):
        await env.open(context)
    await env.post(spoiled, [bad])
    await env.post(erred, [flawed])
    erred.expect_kill(regs.FAULT_RD_ERR, (row - row % 128, row + 66), [_dirty(flawed)])
    await env.post(bystander, good)
    env.log.info("context %d expects %s, context %d expects %s", spoiled.ctx,
                 regs.FAULT_NAMES.get(spoiled.expected_fault), erred.ctx,
                 regs.FAULT_NAMES.get(erred.expected_fault))
    assert spoiled.expected_fault == regs.FAULT_ROW_RANGE, "the model saw no ROW_RANGE fault"

    for context in (spoiled, erred):
        seen = await _wait_fault(env, context, 2 * LAYER_CYCLES)
        env.log.info("context %d recorded its fault by cycle %d", context.ctx, seen)
        await _quiesce_within(env, context)
    await env.wait_done(bystander, 3 * LAYER_CYCLES)
    for context in (spoiled, erred, bystander):
        await env.check_context(context)
    env.finish()
