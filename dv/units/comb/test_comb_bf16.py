"""bw_comb BF16 layers, mixed formats and the combination rates"""

import cocotb

import comb_env
from comb_env import CombBench, FloatInterval, Interval
from model import regs


def checker_failures(dut):
    return int(dut.u_comb_checker.failures.value)


def finish(dut, bench):
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert checker_failures(dut) == 0, "checker assertions failed"


async def run_float(dut, seed, shapes, limit=400000, specials=0.0, agg=regs.AGG_SUM, **knobs):
    bench = CombBench(dut, seed, **knobs)
    await bench.start()
    for index, (flen_in, flen_out, vertices) in enumerate(shapes):
        interval = FloatInterval(bench.rng, ctx=index % 8, seq=index, flen_in=flen_in, flen_out=flen_out,
                                 vertices=vertices, iv_base=41 * index, w=0x1000 + 0x100000 * index,
                                 bias=0x80 * index, specials=specials, agg=agg)
        bench.offer(interval, half=index % 2)
        dut._log.info("BF16 interval %d: flen_in %d, flen_out %d, %d vertices", index, flen_in, flen_out, vertices)
    cycles = await bench.run_until_done(limit, dut._log)
    dut._log.info("all beats matched after %d cycles, %d weight reads", cycles, bench.memory.reads)
    finish(dut, bench)
    return bench


@cocotb.test()
async def test_bf16_smoke(dut):
    """One small BF16 interval"""
    await run_float(dut, 11, [(17, 63, 5)])


@cocotb.test()
async def test_bf16_sizes(dut):
    """BF16 input lengths 1 to 500 and output lengths that end inside a word, a tile and a pass"""
    shapes = [(1, 1, 3), (16, 130, 33), (17, 130, 33), (20, 33, 33), (33, 65, 40), (128, 128, 33), (500, 100, 9), (64, 250, 12)]
    await run_float(dut, 12, shapes)


@cocotb.test()
async def test_bf16_streamed(dut):
    """BF16 matrices that stream pass by pass: eight, four and sixteen words per k"""
    await run_float(dut, 13, [(300, 600, 20), (700, 130, 9), (200, 1024, 5)], limit=600000)


@cocotb.test()
async def test_bf16_mean_specials(dut):
    """MEAN by the binary32 reciprocal, NaN, infinities, signed zeros and subnormals in rows and weights"""
    await run_float(dut, 14, [(40, 70, 40), (96, 64, 33)], specials=0.02, agg=regs.AGG_MEAN)
    dut._log.info("MEAN with specials matched")


@cocotb.test()
async def test_mixed_formats(dut):
    """INT8 and BF16 intervals of several contexts in turn, with repeated layers and backpressure"""
    bench = CombBench(dut, 15, cr_ready=0.6, rd_ready=0.6, tile_ready=0.5)
    await bench.start()
    rng = bench.rng
    layers = {}
    for index in range(8):
        ctx = rng.randrange(4)
        bf16 = index % 2 == 0
        key = (ctx, bf16)
        if key in layers and rng.random() < 0.5:
            flen_in, flen_out, seq, w, bias, weights, bias_values = layers[key]
        else:
            flen_in, flen_out = rng.randint(1, 200), rng.randint(1, 200)
            seq, w, bias = rng.randrange(256), 0x100000 * (index + 1), 0x1000 * index
            weights = bias_values = None
        kind = FloatInterval if bf16 else Interval
        interval = kind(rng, ctx=ctx, seq=seq, flen_in=flen_in, flen_out=flen_out, vertices=rng.randint(1, 40),
                        iv_base=rng.randrange(1 << 20), w=w, bias=bias, weights=weights, bias_values=bias_values)
        layers[key] = (flen_in, flen_out, seq, w, bias, interval.weights, interval.bias_values)
        bench.offer(interval, half=index % 2)
        dut._log.info("interval %d: %s ctx %d, seq %d, %d x %d, %d vertices", index, "BF16" if bf16 else "INT8",
                      ctx, seq, flen_in, flen_out, interval.vertices)
    cycles = await bench.run_until_done(400000, dut._log)
    dut._log.info("all beats matched after %d cycles", cycles)
    finish(dut, bench)


def reads_for_span(start, nbytes):
    beat, last, reads = start // 64, (start + nbytes - 1) // 64, 0
    while beat <= last:
        beat += 2 if beat % 2 == 0 and beat != last else 1
        reads += 1
    return reads


@cocotb.test()
async def test_bf16_preload(dut):
    """BF16 weights of the next context load while the current one computes; a matching half is reused"""
    bench = CombBench(dut, 20)
    await bench.start()
    rng = bench.rng
    first = FloatInterval(rng, ctx=1, seq=3, flen_in=500, flen_out=128, vertices=64, w=0x4000, bias=0x100)
    other = FloatInterval(rng, ctx=2, seq=7, flen_in=128, flen_out=128, vertices=64, w=0x8000, bias=0x200)
    again = FloatInterval(rng, ctx=1, seq=3, flen_in=500, flen_out=128, vertices=50, w=0x4000, bias=0x100,
                          weights=first.weights, bias_values=first.bias_values)
    for number, interval in enumerate((first, other, again)):
        bench.offer(interval, half=number % 2)
    cycles = await bench.run_until_done(400000, dut._log)
    finish(dut, bench)
    one_load = reads_for_span(0x100, 4 * 128) + reads_for_span(0x4000, 500 * 256)
    dut._log.info("ctx 1 issued %d reads, one load is %d; %d cycles", bench.reads_by_ctx.get(1, 0), one_load, cycles)
    assert bench.reads_by_ctx.get(1, 0) == one_load, "the second interval of ctx 1 reloaded its weights"
    first_ctx1_beats = [cycle for cycle, ctx, vertex, col, last, _ in bench.received if ctx == 1 and vertex < 64]
    assert bench.first_read.get(2) < max(first_ctx1_beats), "ctx 2 weights were not preloaded during ctx 1 compute"


@cocotb.test()
async def test_bf16_kill(dut):
    """Kill of a BF16 context in mid-interval while an INT8 context completes"""
    bench = CombBench(dut, 16)
    await bench.start()
    rng = bench.rng
    victim = FloatInterval(rng, ctx=3, seq=1, flen_in=128, flen_out=128, vertices=96, w=0x4000, bias=0x100)
    other = Interval(rng, ctx=5, seq=2, flen_in=64, flen_out=65, vertices=70, w=0x9000, bias=0x300)
    bench.offer(victim, half=0)
    bench.offer(other, half=1)
    for _ in range(4000):
        await bench.step()
    beats_before = sum(1 for _, ctx, *_ in bench.received if ctx == 3)
    assert beats_before, "no BF16 beat before the kill"
    dut._log.info("killing ctx 3 at cycle %d after %d of its beats", bench.cycle, beats_before)
    kill_cycle = bench.cycle
    bench.kill = 1 << 3
    idle_cycle = None
    while bench.outstanding() or idle_cycle is None:
        await bench.step()
        if idle_cycle is None and bench.cycle > kill_cycle + 2 and (int(dut.idle.value) >> 3) & 1:
            idle_cycle = bench.cycle
        assert bench.cycle - kill_cycle < 100000, "watchdog: ctx 5 did not finish after the kill"
    late = [cycle for cycle, ctx, *_ in bench.received if ctx == 3 and cycle > kill_cycle + 1]
    assert not late, f"ctx 3 beats offered after the kill at cycles {late[:4]}"
    dut._log.info("ctx 3 idle %d cycles after the kill", idle_cycle - kill_cycle)
    assert idle_cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"
    finish(dut, bench)


async def measure_rate(dut, seed, kind, flen_in, flen_out, vertices):
    """Run one layer twice without backpressure and time the second interval, whose weights are loaded."""
    bench = CombBench(dut, seed, cr_ready=1.0, rd_ready=1.0, tile_ready=1.0)
    await bench.start()
    rng = bench.rng
    first = kind(rng, ctx=1, seq=1, flen_in=flen_in, flen_out=flen_out, vertices=vertices, w=0x4000, bias=0x100)
    second = kind(rng, ctx=1, seq=1, flen_in=flen_in, flen_out=flen_out, vertices=vertices, w=0x4000,
                  bias=0x100, iv_base=vertices, weights=first.weights, bias_values=first.bias_values)
    bench.offer(first, half=0)
    bench.offer(second, half=1)
    await bench.run_until_done(800000, dut._log)
    finish(dut, bench)
    ends = [cycle for cycle, ctx, vertex, col, last, _ in bench.received if last]
    assert len(ends) == 2, f"expected two interval ends, saw {len(ends)}"
    cycles = ends[1] - ends[0]
    macs = vertices * flen_in * flen_out / cycles
    dut._log.info("%s %d x %d: %d vertices in %d cycles, %.2f cycles per vertex, %.0f MACs per cycle",
                  kind.__name__, flen_in, flen_out, vertices, cycles, cycles / vertices, macs)
    return cycles / vertices, macs


@cocotb.test()
async def test_rate_int8(dut):
    """Steady-state INT8 rate at 500 x 128: 2 x 500 cycles per group of 32 vertices is 31.25 per vertex"""
    per_vertex, _ = await measure_rate(dut, 17, Interval, 500, 128, 256)
    # Each group adds the sequencer's four state cycles
    assert per_vertex <= 31.25 + 4 / 32 + 0.1, f"INT8 500 x 128 took {per_vertex:.2f} cycles per vertex"


@cocotb.test()
async def test_rate_int8_short(dut):
    """INT8 128 x 128, where the input stage reads four blocks per vertex in eight array cycles"""
    per_vertex, _ = await measure_rate(dut, 18, Interval, 128, 128, 256)
    assert per_vertex <= 8 + 4 / 32 + 0.1, f"INT8 128 x 128 took {per_vertex:.2f} cycles per vertex"


@cocotb.test()
async def test_rate_bf16(dut):
    """BF16 at a quarter of the INT8 rate: 128 x 128 takes 32 cycles per vertex"""
    per_vertex, _ = await measure_rate(dut, 19, FloatInterval, 128, 128, 128)
    assert per_vertex <= 32 + 4 / 32 + 0.1, f"BF16 128 x 128 took {per_vertex:.2f} cycles per vertex"


async def check_int8_rate(dut, seed, flen_in, flen_out):
    """INT8 at 2,048 MACs per cycle: max(flen_in, 66) cycles per 64-wide tile, and four state cycles per group"""
    per_vertex, _ = await measure_rate(dut, seed, Interval, flen_in, flen_out, 128)
    tiles = (flen_out + 63) // 64
    limit = (tiles * max(flen_in, 66) + 4) / 32 + 0.1
    assert per_vertex <= limit, f"INT8 {flen_in} x {flen_out} took {per_vertex:.2f} cycles per vertex, limit {limit:.2f}"


@cocotb.test()
async def test_rate_int8_66(dut):
    """INT8 66 x 128, the shortest tile of the 66-cycle rule, back to back"""
    await check_int8_rate(dut, 22, 66, 128)


@cocotb.test()
async def test_rate_int8_80(dut):
    """INT8 80 x 128"""
    await check_int8_rate(dut, 23, 80, 128)


@cocotb.test()
async def test_rate_int8_256_64(dut):
    """INT8 256 x 64, one tile per group, where the input stage reads as many cycles as the array runs"""
    await check_int8_rate(dut, 24, 256, 64)


async def check_short_rate(dut, seed, flen_in):
    """BF16 at 512 MACs per cycle on short tiles: 4 * flen_in cycles per 64-wide tile, two tiles per group."""
    per_vertex, _ = await measure_rate(dut, seed, FloatInterval, flen_in, 128, 128)
    limit = (2 * 4 * flen_in + 4) / 32 + 0.1
    assert per_vertex <= limit, f"BF16 {flen_in} x 128 took {per_vertex:.2f} cycles per vertex, limit {limit:.2f}"


@cocotb.test()
async def test_rate_bf16_17(dut):
    """BF16 17 x 128, the shortest tile above the 66-cycle rule"""
    await check_short_rate(dut, 20, 17)


@cocotb.test()
async def test_rate_bf16_24(dut):
    """BF16 24 x 128"""
    await check_short_rate(dut, 21, 24)


class WideGroupGate:
    """Output buffer of bw_post for groups wider than one of its halves: such a group takes the whole
    buffer with its first beat and holds it until its last beat, and the other stream waits meanwhile"""

    def __init__(self, bench, wide):
        self.bench = bench
        self.wide = wide
        self.owner = None
        self.seen = 0

    def __call__(self):
        for _, ctx, vertex, col, _, lane in self.bench.received[self.seen:]:
            if ctx in self.wide:
                flen_out, vertices, base = self.wide[ctx]
                row = vertex - base
                group_end = min(comb_env.ROWS * (row // comb_env.ROWS + 1), vertices) - 1
                last_col = comb_env.TILE * ((flen_out - 1) // comb_env.TILE)
                self.owner = None if (row == group_end and col == last_col) else lane
        self.seen = len(self.bench.received)
        return 0b11 if self.owner is None else 1 << self.owner


@cocotb.test()
async def test_wide_groups_beside(dut):
    """Two contexts whose BF16 groups are wider than an output-buffer half, streamed in two passes on
    both sides, while each group holds the whole output buffer: every layer completes"""
    bench = CombBench(dut, 47, tile_ready=0.9)
    await bench.start()
    rng = bench.rng
    shapes = [(2, 4, 992, 96, 0, 0x10000), (1, 2, 591, 64, 1, 0x200000)]
    for layer in range(2):
        for ctx, flen_in, flen_out, vertices, half, w in shapes:
            interval = FloatInterval(rng, ctx=ctx, seq=layer, flen_in=flen_in, flen_out=flen_out,
                                     vertices=vertices, iv_base=1000 * ctx + 200 * layer,
                                     w=w + 0x40000 * layer, bias=0x100000 + 0x10000 * layer)
            bench.offer(interval, half=half)
            dut._log.info("ctx %d layer %d: BF16 %d x %d, %d vertices on half %d", ctx, layer, flen_in,
                          flen_out, vertices, half)
    gate = WideGroupGate(bench, {})
    bench.tile_gate = gate

    # Follow each context to the interval its beats come from
    def current_wide():
        for ctx, _, flen_out, vertices, _, _ in shapes:
            last = next((vertex for _, beat_ctx, vertex, *_ in reversed(bench.received) if beat_ctx == ctx), 0)
            base = 1000 * ctx + (200 if last >= 1000 * ctx + 200 else 0)
            gate.wide[ctx] = (flen_out, vertices, base)

    current_wide()
    start = bench.cycle
    while bench.offers or bench.outstanding():
        await bench.step()
        current_wide()
        assert not bench.errors, "\n".join(bench.errors[:10])
        assert bench.cycle - start < 40000, \
            f"watchdog: {bench.outstanding()} beats still expected after 40,000 cycles, owner {gate.owner}"
    dut._log.info("all four layers completed after %d cycles", bench.cycle - start)
    finish(dut, bench)


def stall_state(dut):
    """Weight-half users and planner states, for the watchdog message."""
    try:
        wbuf = dut.u_wbuf
        users = [int(wbuf.half_users_reg[half].value) for half in (0, 1)]
        sides = [int(wbuf.side_users_reg[index].value) for index in range(4)]
        plans = [int(dut.g_side[side].u_side.u_plan.plan_state_reg.value) for side in (0, 1)]
        opens = int(wbuf.group_open.value)
    except (AttributeError, IndexError, ValueError) as error:
        return f"internal state not readable ({error})"
    return (f"half users {users}, side users (side 0 half 0, 0/1, 1/0, 1/1) {sides}, "
            f"planner states {plans}, group_open {opens:02b}")


async def run_follow_case(dut, seed, groups, offer_late):
    """Context 3 (INT8, fits one weight half) on side 0 with its tiles not taken, then a BF16 128 x 600
    interval of context 1 on side 1, streamed in two passes, and the next interval of context 1 on
    side 0, whose planner follows side 1's load of pass 0. Side 0's stream takes no beat until the
    first interval of context 1 has left, as when bw_post holds the buffer for the wide groups."""
    bench = CombBench(dut, seed)
    await bench.start()
    rng = bench.rng
    rows = comb_env.ROWS
    stalled = Interval(rng, ctx=3, seq=2, flen_in=64, flen_out=320, vertices=2 * rows, w=0x4000, bias=0x100)
    first = FloatInterval(rng, ctx=1, seq=5, flen_in=128, flen_out=600, vertices=groups * rows,
                          w=0x100000, bias=0x80000)
    second = FloatInterval(rng, ctx=1, seq=5, flen_in=128, flen_out=600, vertices=rows, iv_base=groups * rows,
                           w=0x100000, bias=0x80000, weights=first.weights, bias_values=first.bias_values)
    first_beats = len(first.expected_beats())
    last_col = comb_env.TILE * ((first.flen_out - 1) // comb_env.TILE)
    bench.offer(stalled, half=0)
    bench.offer(first, half=1)
    if not offer_late:
        bench.offer(second, half=0)
    dut._log.info("ctx 3 INT8 64 x 320 on side 0, ctx 1 BF16 128 x 600 of %d groups on side 1, the next "
                  "interval of ctx 1 on side 0 %s", groups, "after the first group" if offer_late else "at once")

    def first_taken():
        return sum(1 for _, ctx, vertex, *_ in bench.received if ctx == 1 and vertex < groups * rows)

    bench.tile_gate = lambda: 0b11 if first_taken() == first_beats else 0b10

    limit = 20000 + 20000 * groups
    start = bench.cycle
    second_entered = None
    group_end_seen = None
    while bench.offers or bench.outstanding() or second_entered is None:
        await bench.step()
        if offer_late and group_end_seen is None and any(
                ctx == 1 and vertex == rows - 1 and col == last_col for _, ctx, vertex, col, *_ in bench.received):
            group_end_seen = bench.cycle
            dut._log.info("cycle %d: first group of ctx 1 has left, offering the next interval", bench.cycle)
            bench.offer(second, half=0)
        if second_entered is None and hasattr(second, "half"):
            second_entered = bench.cycle
            dut._log.info("cycle %d: next interval of ctx 1 entered side 0", bench.cycle)
        assert not bench.errors, "\n".join(bench.errors[:10])
        if (bench.cycle - start) % 5000 == 0:
            dut._log.info("cycle %d, %d beats outstanding", bench.cycle, bench.outstanding())
        if bench.cycle - start > limit:
            left = {ctx: len(queue) for (ctx, _), queue in bench.expected.items() if queue}
            raise AssertionError(
                f"watchdog: beats still expected after {limit} cycles by context {left}, ctx 1 first interval "
                f"{first_taken()} of {first_beats} beats taken, last beat at cycle "
                f"{bench.received[-1][0] if bench.received else None}; {stall_state(dut)}")
    for _ in range(30):
        await bench.step()
    dut._log.info("all three intervals completed after %d cycles", bench.cycle - start)
    finish(dut, bench)

    # The case needs the next interval to arrive before the group whose load it follows has issued
    beat_cycles = [cycle for cycle, ctx, vertex, *_ in bench.received if ctx == 1 and vertex < groups * rows]
    group_first = [cycle for cycle, ctx, vertex, *_ in bench.received
                   if ctx == 1 and (groups - 1) * rows <= vertex < groups * rows]
    assert second_entered < min(group_first), "the next interval arrived only after its group had started"
    stalled_last = max(cycle for cycle, ctx, *_ in bench.received if ctx == 3)
    assert stalled_last > max(beat_cycles), "ctx 3 finished before ctx 1, so its job did not hold a half"


@cocotb.test()
async def test_follow_beside_stalled_job(dut):
    """A planner that follows the other side's load of a streamed pass, while its own stalled job holds
    the other weight half, must not take the loaded half before the group starts"""
    await run_follow_case(dut, 48, groups=1, offer_late=False)


@cocotb.test()
async def test_follow_between_groups(dut):
    """The same between two groups of a streamed interval, where the next group's pass 0 is reloaded"""
    await run_follow_case(dut, 49, groups=2, offer_late=True)
