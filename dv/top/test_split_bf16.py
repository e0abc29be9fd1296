# BF16 intervals in split combination

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from graphs import citation_like
from model import regs
from model.desc import Descriptor

from env import Env, cycles_ns
from layers import _bf16, bf16_layer, gcn_int8
from port_trace import INFO_CTX_LSB, RequestTrace, TileTrace, WriteTrace, _bit, _field, \
    expected_spans

LAYER_CYCLES = 60_000

# A turn long enough that each layer below is dispatched as one interval
QUANTUM = 8192

# Output bursts of each context inside the span where both write, and changes between the two
# contexts in the order of those bursts, that show two intervals written in overlapping cycles.
# Two changes mean that each context wrote between two bursts of the other. More are not
# required, because bw_post writes the rows of a group together and a long INT8 group can
# hold several groups of the other context.
MIN_BURSTS = 4
MIN_SWITCHES = 2

# Rows of one pair of modules in split mode
SPLIT_ROWS = 16

BF16_NAN = 0x7FC0
BF16_POS_INF = 0x7F80
BF16_NEG_INF = 0xFF80


# Environment

class TileBeats:
    """Cycle and context of every tile beat that bw_comb hands to bw_post, on both streams."""

    def __init__(self, env):
        self.env = env
        self.beats = []
        comb = env.dut.u_comb
        self.signals = (comb.m_tile_valid, comb.m_tile_ready, comb.m_tile_info)
        self.width = len(comb.m_tile_info) // 2
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        valid, ready, info = self.signals
        while True:
            await RisingEdge(dut.clk)
            if not _bit(dut.rst_n):
                continue
            if not (valid.value.is_resolvable and ready.value.is_resolvable):
                continue
            fired = int(valid.value) & int(ready.value)
            for stream in (0, 1):
                if fired >> stream & 1:
                    ctx = _field(info.value, self.width * stream + INFO_CTX_LSB, 3)
                    self.beats.append((self.env.cycle, ctx))

    def switches(self, first, second):
        """Changes between the two contexts in the order of their beats, in the span where both have beats."""
        return _switches([(cycle, ctx) for cycle, ctx in self.beats if ctx in (first, second)])


def _switches(events):
    """Changes of context, events of each context inside the span where both contexts occur,
    and the first and last cycle of each context."""
    owners = sorted({ctx for _, ctx in events})
    spans = {owner: (min(cycle for cycle, ctx in events if ctx == owner),
                     max(cycle for cycle, ctx in events if ctx == owner)) for owner in owners}
    if len(owners) < 2:
        return 0, {ctx: 0 for ctx in owners}, spans
    start = max(first for first, _ in spans.values())
    end = min(last for _, last in spans.values())
    inside = [ctx for cycle, ctx in events if start <= cycle <= end]
    changes = sum(1 for before, after in zip(inside, inside[1:]) if before != after)
    return changes, {owner: inside.count(owner) for owner in owners}, spans


async def _start(dut, seed):
    env = Env(dut, seed=seed)
    await env.start()
    await env.write_ok(regs.QUANTUM, QUANTUM)
    env.log.info("QUANTUM %d, WU_CAP %d", QUANTUM, await env.read_ok(regs.WU_CAP))
    return env, TileTrace(env), TileBeats(env), WriteTrace(env), RequestTrace(env)


def _output_bursts(requests, contexts):
    """(cycle, ctx) of every output burst of the contexts, completion records left out."""
    events = []
    for request in requests.requests:
        if not request.write:
            continue
        for context in contexts:
            if request.user != context.stream:
                continue
            window = context.windows[regs.WIN_FEAT_OUT]
            offset = request.address - window.base
            if offset >= context.cq_base + 64 * context.cq_size:
                events.append((request.cycle, context.ctx))
    return events


def _half_tile_runs(beats, ctx, start, end, gap=8):
    """Lengths of the runs of tile beats of ctx that start between start and end.

    A run ends where the next beat of the context comes more than gap cycles later.
    """
    cycles = [cycle for cycle, owner in beats.beats if owner == ctx]
    runs = []
    for index, cycle in enumerate(cycles):
        if index and cycle - cycles[index - 1] <= gap:
            if runs and runs[-1][0] is not None:
                runs[-1][1] += 1
            continue
        runs.append([cycle if start <= cycle <= end else None, 1])
    return [length for first, length in runs if first is not None]


def _split_seen(env, tiles, beats, requests, first, second, label):
    """Problems unless the two contexts' intervals were combined split and written in
    overlapping cycles.

    At the ports this shows only in timing: output bursts of both contexts interleave inside
    the span where both write. Inside, a side in split mode runs each tile on its pair of 16
    rows twice, so every run of tile beats that bw_comb hands to bw_post inside the span where
    both contexts have beats is at most 16 beats long, where a joined tile gives 32.
    """
    changes, counts, spans = _switches(_output_bursts(requests, [first, second]))
    tile_changes, tile_counts, tile_spans = beats.switches(first.ctx, second.ctx)
    env.log.info("%s: output bursts from-to %s, %s in the shared span with %d changes of "
                 "context; tile beats from-to %s, %s in the shared span with %d changes", label,
                 spans, counts, changes, tile_spans, tile_counts, tile_changes)
    env.log.info("tile spans: %s", tiles.summary())
    problems = []
    if changes < MIN_SWITCHES or min(counts.values(), default=0) < MIN_BURSTS:
        problems.append(f"{label}: output writes not interleaved at the ports (first and last "
                        f"burst cycles {spans}, {counts} bursts in the shared span, {changes} "
                        f"changes of context; at least {MIN_BURSTS} each and {MIN_SWITCHES} "
                        f"changes expected)")
    if len(tile_spans) < 2:
        problems.append(f"{label}: tile beats of only {sorted(tile_spans)}")
        return problems
    start = max(low for low, _ in tile_spans.values())
    end = min(high for _, high in tile_spans.values())
    for context in (first, second):
        runs = _half_tile_runs(beats, context.ctx, start, end)
        env.log.info("%s: context %d has tile beat runs %s in the shared span %d..%d", label,
                     context.ctx, runs[:24], start, end)
        if len(runs) < 2 or max(runs) > SPLIT_ROWS:
            problems.append(f"{label}: context {context.ctx} has tile beat runs {runs[:12]} "
                            f"in the shared span {start}..{end}; split tiles of at most "
                            f"{SPLIT_ROWS} rows expected")
    return problems


async def _post_in_combination(env, tiles, running, context, descs, cycles=30_000):
    """Post descs once running has its first tile beat, so both intervals meet in combination."""
    deadline = env.cycle + cycles
    while env.cycle < deadline and not any(span.ctx == running.ctx for span in tiles.spans):
        await ClockCycles(env.dut.clk, 16)
    assert env.cycle < deadline, f"watchdog: context {running.ctx} had no tile beat in {cycles} cycles"
    env.log.info("context %d in combination at cycle %d; posting context %d", running.ctx,
                 env.cycle, context.ctx)
    await env.post(context, descs)


async def _check_all(env, writes, contexts, traced=None):
    """Check registers and outputs of every context and the write trace of the traced ones."""
    traced = contexts if traced is None else traced
    await ClockCycles(env.dut.clk, 4)
    problems = []
    for context in traced:
        for problem in writes.check_bytes(context, expected_spans(context, context.posted)):
            problems.append(f"context {context.ctx} write trace: {problem}")
    for context in contexts:
        try:
            await env.check_context(context)
        except AssertionError as failure:
            env.log.error("%s", failure)
            problems.append(str(failure).splitlines()[0])
    return problems


def _finish(env, problems):
    if env.errors:
        problems = problems + [f"{len(env.errors)} port check errors, first: {env.errors[0]}"]
    assert not problems, "; ".join(problems[:6])


async def _pair(dut, seed, build_first, build_second):
    """Run the first context's layer, post the second's once the first is in combination,
    and require both exact and combined in overlapping cycles."""
    env, tiles, beats, writes, requests = await _start(dut, seed)
    first = env.context(3, stream=0xE03, qos=1, weight=1)
    second = env.context(5, stream=0xE05, qos=2, weight=1)
    first_layer = build_first(env, first, seed)
    second_layer = build_second(env, second, seed + 1)
    await env.open(first)
    await env.open(second)
    await env.post(first, [first_layer])
    await _post_in_combination(env, tiles, first, second, [second_layer])
    for context in (first, second):
        await env.wait_done(context, LAYER_CYCLES)
    problems = await _check_all(env, writes, [first, second])
    problems += _split_seen(env, tiles, beats, requests, first, second, "the two contexts")
    _finish(env, problems)


def _bf16_long(env, context, seed):
    return bf16_layer(env, context, 160, 128, 128, seed)


def _bf16_short(env, context, seed):
    return bf16_layer(env, context, 96, 128, 64, seed)


def _int8_short(env, context, seed):
    return gcn_int8(env, context, 96, 256, 128, seed)


# BF16 beside INT8, and two BF16 contexts

@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_bf16_beside_int8(dut):
    """A BF16 interval and an INT8 interval of another context run split, both bit-exact."""
    await _pair(dut, 1301, _bf16_long, _int8_short)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_int8_then_bf16(dut):
    """A BF16 interval that arrives while an INT8 interval is in combination runs split beside it."""
    await _pair(dut, 1311, lambda env, context, seed: gcn_int8(env, context, 160, 400, 128, seed),
                _bf16_short)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_two_bf16(dut):
    """Two BF16 intervals of two contexts run split, both bit-exact."""
    await _pair(dut, 1321, _bf16_long, _bf16_short)


# Joined, split and joined again

@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_join_split_switch(dut):
    """BF16 intervals run joined alone, split beside an INT8 interval, then joined again."""
    env, tiles, beats, writes, requests = await _start(dut, 1331)
    long_context = env.context(2, stream=0xE12, qos=1, weight=1)
    short_context = env.context(6, stream=0xE16, qos=2, weight=1)
    long_layers = [bf16_layer(env, long_context, 128, 128, 128, 1331 + index) for index in (0, 1)]
    short_layer = gcn_int8(env, short_context, 96, 256, 128, 1333)
    await env.open(long_context)
    await env.open(short_context)
    await env.post(long_context, long_layers)
    await _post_in_combination(env, tiles, long_context, short_context, [short_layer])
    for context in (short_context, long_context):
        await env.wait_done(context, LAYER_CYCLES)
    problems = await _check_all(env, writes, [long_context, short_context])
    problems += _split_seen(env, tiles, beats, requests, long_context, short_context,
                            "BF16 beside INT8")

    # Check that the BF16 context ran alone before and after the INT8 interval
    short_beats = [cycle for cycle, ctx in beats.beats if ctx == short_context.ctx]
    long_beats = [cycle for cycle, ctx in beats.beats if ctx == long_context.ctx]
    if short_beats:
        before = sum(1 for cycle in long_beats if cycle < short_beats[0])
        after = sum(1 for cycle in long_beats if cycle > short_beats[-1])
        env.log.info("BF16 tile beats alone: %d before the INT8 interval, %d after", before, after)
        if not before:
            problems.append("the BF16 context had no tile beat before the INT8 interval")
        if not after:
            problems.append("the BF16 context had no tile beat after the INT8 interval")
    else:
        problems.append("the INT8 context had no tile beat")
    _finish(env, problems)


# Abort of one BF16 side

# Tile beats of the aborted layer: 192 vertices, two 64-wide tiles
STALE_BEATS = 192 * 2

@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_bf16_side(dut):
    """Abort one of two BF16 contexts in split combination; the other stays exact."""
    env, tiles, beats, writes, requests = await _start(dut, 1341)
    aborted = env.context(1, stream=0xE21, qos=1, weight=1)
    survivor = env.context(4, stream=0xE24, qos=2, weight=1)
    stale = bf16_layer(env, aborted, 192, 256, 128, 1341)
    steady = bf16_layer(env, survivor, 96, 128, 128, 1342)
    fresh = bf16_layer(env, aborted, 64, 64, 64, 1343)
    await env.open(aborted)
    await env.open(survivor)
    await env.post(aborted, [stale])
    await _post_in_combination(env, tiles, aborted, survivor, [steady])

    # Abort once the survivor has tile beats, or once the aborted interval is well advanced
    deadline = env.cycle + 30_000
    while env.cycle < deadline:
        counts = {ctx: sum(1 for _, owner in beats.beats if owner == ctx)
                  for ctx in (aborted.ctx, survivor.ctx)}
        if counts[survivor.ctx] >= 16 or counts[aborted.ctx] >= STALE_BEATS * 3 // 4:
            break
        await ClockCycles(dut.clk, 16)
    kill = env.cycle
    env.log.info("aborting context %d at cycle %d; tile beats %s", aborted.ctx, kill, counts)
    problems = []
    if counts[survivor.ctx] < 16:
        problems.append(f"the survivor had {counts[survivor.ctx]} tile beats when the aborted "
                        f"context had {counts[aborted.ctx]} of {STALE_BEATS}, so the two did "
                        f"not run split")
    await env.write_ok(regs.ctx_reg(aborted.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    taken, status = await env.wait_quiesced(aborted, 10_000)
    taken = None if taken is None else env.cycle - kill
    env.log.info("context %d quiesced %s cycles after the abort, STATUS %#x", aborted.ctx, taken,
                 status)
    if taken is None or taken > regs.QUIESCE_CYCLES:
        problems.append(f"context {aborted.ctx} quiesced after {taken} cycles, limit "
                        f"{regs.QUIESCE_CYCLES}")
    outstanding = sum(port.outstanding(aborted.stream) for port in env.ports)
    if outstanding:
        problems.append(f"context {aborted.ctx} quiesced with {outstanding} transactions outstanding")
    done = await env.read_ok(regs.ctx_reg(aborted.ctx, regs.DONE_COUNT))
    assert done == 0, "the aborted layer completed before the abort; make it larger"
    aborted.expect_kill(regs.FAULT_ABORT, (0, 1), [(stale.x_out, stale.nv * stale.flen_out * 2)])

    # The survivor goes on alone, then the reopened context runs a fresh layer
    await env.wait_done(survivor, LAYER_CYCLES)
    problems += await _check_all(env, writes, [aborted, survivor], traced=[survivor])
    await env.write_ok(regs.ctx_reg(aborted.ctx, regs.CTRL), 0)
    await env.open(aborted)
    await env.post(aborted, [fresh])
    await env.wait_done(aborted, LAYER_CYCLES)
    problems += await _check_all(env, writes, [aborted], traced=[])
    _finish(env, problems)


# BF16 NaN and infinity under MAX

def _bf16_specials_max(env, context, seed, nv=128, flen_in=128, flen_out=64):
    """A BF16 MAX layer with NaN (one of them negative and not canonical), infinities and -0 in
    its features, no activation and a MAX readout over every vertex."""
    rng = np.random.default_rng(seed)
    colptr, rowidx = citation_like(nv, 4.0, seed)
    features = _bf16(rng.standard_normal((nv, flen_in)))
    rows = rng.choice(nv, size=12, replace=False)
    columns = rng.integers(0, flen_in, size=12)
    features[rows[:2], columns[:2]] = BF16_NAN
    features[rows[2], columns[2]] = 0xFF81
    features[rows[3:7], columns[3:7]] = BF16_POS_INF
    features[rows[7:9], columns[7:9]] = BF16_NEG_INF
    features[rows[9:], columns[9:]] = 0x8000
    weights = _bf16(rng.standard_normal((flen_in, flen_out)) / np.sqrt(flen_in))
    bias = (rng.standard_normal(flen_out) * 0.1).astype(np.float32)
    desc = Descriptor(agg=regs.AGG_MAX, fmt=regs.FMT_BF16, self_loop=1, nv=nv, flen_in=flen_in,
                      flen_out=flen_out, act=regs.ACT_NONE, readout=regs.RO_MAX, ro_first=0,
                      ro_last=nv - 1)
    return env.layer(context, desc, colptr=colptr, rowidx=rowidx, features=features,
                     weights=weights, bias=bias.view(np.uint32))


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_bf16_max_specials_split(dut):
    """BF16 MAX over NaN, infinities and -0 on one side of the split array, beside INT8."""
    env, tiles, beats, writes, requests = await _start(dut, 1351)
    running = env.context(0, stream=0xE30, qos=1, weight=1)
    special = env.context(7, stream=0xE37, qos=2, weight=1)
    int8 = gcn_int8(env, running, 160, 400, 128, 1351)
    desc = _bf16_specials_max(env, special, 1352, nv=160)
    await env.open(running)
    await env.open(special)
    await env.post(running, [int8])
    await _post_in_combination(env, tiles, running, special, [desc])

    # Check that the model's outputs hold the canonical NaN and both infinities
    outputs = np.frombuffer(bytes(special.mirror[regs.WIN_FEAT_OUT][
        desc.x_out:desc.x_out + 2 * desc.nv * desc.flen_out]), dtype="<u2")
    found = {name: int(np.count_nonzero(outputs == value)) for name, value in
             (("NaN", BF16_NAN), ("+inf", BF16_POS_INF), ("-inf", BF16_NEG_INF))}
    env.log.info("expected outputs hold %s", found)
    assert all(found.values()), f"the model's outputs lack a special value: {found}"

    for context in (running, special):
        await env.wait_done(context, LAYER_CYCLES)
    problems = await _check_all(env, writes, [running, special])
    problems += _split_seen(env, tiles, beats, requests, running, special, "INT8 and BF16 MAX")
    _finish(env, problems)
