"""bw_comb unit tests of split mode against NumPy matrix products"""

import cocotb

from comb_env import CombBench, FloatInterval, Interval


class ModeTrace:
    """Cycles spent in split mode and the mode changes, read from the array mode register."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.split_cycles = 0
        self.changes = []
        self.last = 0

    def sample(self):
        value = int(self.dut.split_reg.value)
        self.split_cycles += value
        if value != self.last:
            self.changes.append((self.bench.cycle, value))
            self.last = value


class SplitBench(CombBench):
    """The combination bench with the array mode sampled every cycle."""

    def __init__(self, dut, seed, **ready):
        super().__init__(dut, seed, **ready)
        self.trace = ModeTrace(dut, self)

    async def cycle_traced(self):
        await self.step()
        self.trace.sample()

    async def run_for(self, cycles):
        for _ in range(cycles):
            await self.cycle_traced()

    async def run_while(self, busy, limit, what):
        """Step while busy() holds; the cycle limit is the watchdog."""
        start = self.cycle
        while busy():
            await self.cycle_traced()
            assert self.cycle - start < limit, f"watchdog: {what} after {limit} cycles"
            assert not self.errors, "\n".join(self.errors[:10])
        return self.cycle - start

    async def drain(self, limit):
        """Run until every offered interval is drained, then 30 cycles more."""
        start = self.cycle
        while self.offers or self.outstanding():
            await self.cycle_traced()
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: {self.outstanding()} beats still expected after {limit} cycles")
            if self.errors:
                break
        await self.run_for(30)
        self.dut._log.info("split for %d cycles, mode changes %s", self.trace.split_cycles,
                           self.trace.changes[:8])

    def check_clean(self):
        """Every beat exact and no checker assertion failed."""
        assert not self.errors, "\n".join(self.errors[:10])
        assert int(self.dut.u_comb_checker.failures.value) == 0, "checker assertions failed"

    def span_of(self, ctx):
        cycles = [cycle for cycle, beat_ctx, *_ in self.received if beat_ctx == ctx]
        return min(cycles), max(cycles)


async def split_bench(dut, seed, **ready):
    bench = SplitBench(dut, seed, **ready)
    await bench.start()
    return bench


async def join_split_join(bench, long, short, reach_limit, drain_limit):
    """Run long alone, offer short on the other half after 1,500 cycles, and check that long ran
    alone, split beside short and joined again"""
    dut = bench.dut
    bench.offer(long, half=0)
    await bench.run_while(lambda: not any(ctx == long.ctx for _, ctx, *_ in bench.received), reach_limit,
                          f"ctx {long.ctx} never reached the array")
    await bench.run_for(1500)
    dut._log.info("offering ctx %d at cycle %d", short.ctx, bench.cycle)
    bench.offer(short, half=1)
    await bench.drain(drain_limit)
    assert not bench.errors, "\n".join(bench.errors[:10])
    short_span = bench.span_of(short.ctx)
    long_cycles = [cycle for cycle, ctx, *_ in bench.received if ctx == long.ctx]
    before = [cycle for cycle in long_cycles if cycle < short_span[0]]
    after = [cycle for cycle in long_cycles if cycle > short_span[1]]
    during = [cycle for cycle in long_cycles if short_span[0] <= cycle <= short_span[1]]
    dut._log.info("ctx %d beats before ctx %d: %d, during: %d, after: %d", long.ctx, short.ctx, len(before),
                  len(during), len(after))
    assert before and during and after, \
        f"ctx {long.ctx} did not run alone, beside ctx {short.ctx} and alone again"
    assert [value for _, value in bench.trace.changes] == [1, 0], f"mode changes {bench.trace.changes}"
    bench.check_clean()


async def pair_rates(bench, make, flen_in, flen_out, vertices):
    """Two contexts, each with two intervals of one shape on its own half, and the cycles per vertex
    of each context's second interval"""
    dut = bench.dut
    rng = bench.rng
    shapes = {}
    bases = {1: 0x4000, 2: 0x100000}
    for ctx, w in bases.items():
        shapes[ctx] = make(rng, ctx=ctx, seq=ctx, flen_in=flen_in, flen_out=flen_out, vertices=vertices, w=w,
                           bias=0x100 * ctx, iv_base=10000 * ctx)
    bench.offer(shapes[1], half=0)
    bench.offer(shapes[2], half=1)
    for ctx in (1, 2):
        again = make(rng, ctx=ctx, seq=ctx, flen_in=flen_in, flen_out=flen_out, vertices=vertices, w=bases[ctx],
                     bias=0x100 * ctx, iv_base=10000 * ctx + vertices, weights=shapes[ctx].weights,
                     bias_values=shapes[ctx].bias_values)
        bench.offer(again, half=ctx - 1)
    await bench.drain(800000)
    assert not bench.errors, "\n".join(bench.errors[:10])
    rates = []
    for ctx in (1, 2):
        ends = [cycle for cycle, beat_ctx, _, _, last, _ in bench.received if last and beat_ctx == ctx]
        assert len(ends) == 2, f"ctx {ctx}: expected two interval ends, saw {len(ends)}"
        per_vertex = (ends[1] - ends[0]) / vertices
        rates.append(per_vertex)
        dut._log.info("ctx %d: %.2f cycles per vertex, %.0f MACs per cycle on its pair", ctx, per_vertex,
                      flen_in * flen_out / per_vertex)
    bench.check_clean()
    return rates


@cocotb.test()
async def test_split_two_contexts(dut):
    """Two contexts ready together combine at once on the two pairs, each exact"""
    bench = await split_bench(dut, 21)
    rng = bench.rng
    first = Interval(rng, ctx=1, seq=4, flen_in=500, flen_out=128, vertices=70, w=0x4000, bias=0x100)
    second = Interval(rng, ctx=2, seq=9, flen_in=300, flen_out=65, vertices=90, w=0x80000, bias=0x200,
                      iv_base=5000)
    bench.offer(first, half=0)
    bench.offer(second, half=1)
    await bench.drain(200000)
    assert not bench.errors, "\n".join(bench.errors[:10])
    first_span, second_span = bench.span_of(1), bench.span_of(2)
    dut._log.info("ctx 1 beats %s, ctx 2 beats %s", first_span, second_span)
    assert first_span[0] < second_span[1] and second_span[0] < first_span[1], "the two contexts did not overlap"
    streams = {(ctx, lane) for _, ctx, _, _, _, lane in bench.received}
    assert streams == {(1, 0), (2, 1)}, f"beats left on the wrong streams: {sorted(streams)}"
    assert bench.trace.split_cycles > 0, "the array never split"
    bench.check_clean()


@cocotb.test()
async def test_split_join_switch(dut):
    """A lone context runs joined, a second one splits the array, and the first joins again"""
    bench = await split_bench(dut, 22)
    rng = bench.rng
    long = Interval(rng, ctx=3, seq=1, flen_in=500, flen_out=128, vertices=256, w=0x4000, bias=0x100)
    # The second context runs longer than two split tiles of the first, so their beats interleave
    short = Interval(rng, ctx=6, seq=2, flen_in=128, flen_out=64, vertices=200, w=0x90000, bias=0x300,
                     iv_base=9000)
    await join_split_join(bench, long, short, 50000, 200000)


@cocotb.test()
async def test_split_streamed(dut):
    """A matrix too big for a weight half streams on one pair while another context runs on the other"""
    bench = await split_bench(dut, 23)
    rng = bench.rng
    big = Interval(rng, ctx=4, seq=1, flen_in=600, flen_out=520, vertices=40, w=0x4000, bias=0x100)
    small = Interval(rng, ctx=5, seq=2, flen_in=200, flen_out=100, vertices=100, w=0x200000, bias=0x300,
                     iv_base=777)
    bench.offer(big, half=0)
    bench.offer(small, half=1)
    await bench.drain(600000)
    bench.check_clean()


@cocotb.test()
async def test_split_preload(dut):
    """A third context's weights wait for a free weight half while both pairs run, then load"""
    bench = await split_bench(dut, 24, cr_ready=1.0, rd_ready=1.0, tile_ready=1.0)
    rng = bench.rng
    first = Interval(rng, ctx=1, seq=1, flen_in=256, flen_out=128, vertices=96, w=0x4000, bias=0x100)
    second = Interval(rng, ctx=2, seq=2, flen_in=256, flen_out=128, vertices=192, w=0x40000, bias=0x200,
                      iv_base=400)
    third = Interval(rng, ctx=7, seq=3, flen_in=100, flen_out=64, vertices=50, w=0x80000, bias=0x300,
                     iv_base=800)
    bench.offer(first, half=0)
    bench.offer(second, half=1)
    bench.offer(third, half=0)
    await bench.drain(300000)
    assert not bench.errors, "\n".join(bench.errors[:10])
    first_end = bench.span_of(1)[1]
    second_start = bench.span_of(2)[0]
    third_read = bench.first_read[7]
    dut._log.info("ctx 2 first beat %d, ctx 7 weights from %d, ctx 1 last beat %d", second_start, third_read,
                  first_end)
    assert third_read > second_start, "ctx 7 weights loaded before both pairs held a weight half"
    assert bench.trace.split_cycles > 0, "the array never split"
    bench.check_clean()


@cocotb.test()
async def test_split_rate(dut):
    """Two pairs at 1,024 MACs per cycle each: 500 x 128 takes 62.5 cycles per vertex on each side"""
    bench = await split_bench(dut, 25, cr_ready=1.0, rd_ready=1.0, tile_ready=1.0)
    rates = await pair_rates(bench, Interval, 500, 128, 256)
    # Each group adds the sequencer's four state cycles
    for ctx, per_vertex in zip((1, 2), rates):
        assert per_vertex <= 62.5 + 4 / 32 + 0.2, f"ctx {ctx} took {per_vertex:.2f} cycles per vertex split"


@cocotb.test()
async def test_limited_load_beside_open(dut):
    """A context without free read beats keeps its half and its loader idle, and another context loads and
    combines on the other side meanwhile"""
    bench = await split_bench(dut, 26)
    rng = bench.rng
    bench.open_reads(limited=(3,))
    limited = Interval(rng, ctx=3, seq=1, flen_in=500, flen_out=128, vertices=8, w=0x4000, bias=0x100)
    other = Interval(rng, ctx=5, seq=2, flen_in=500, flen_out=128, vertices=70, w=0x80000, bias=0x200,
                     iv_base=3000)
    bench.offer(limited, half=0)
    await bench.run_for(1500)
    assert not bench.offers, "the limited context's interval was not taken"
    assert not any(half == 0 for _, half in bench.releases), "half 0 released before its weights were resident"

    # Run the other context to its end while the limited one waits
    bench.offer(other, half=1)
    cycles = await bench.run_while(
        lambda: bench.offers or any(queue for (ctx, _), queue in bench.expected.items() if ctx == 5),
        100000, "ctx 5 did not finish beside the limited context")
    dut._log.info("ctx 5 finished in %d cycles beside the limited context", cycles)
    assert bench.reads_by_ctx.get(3, 0) == 0, "a weight read of the limited context was offered"
    assert not any(half == 0 for _, half in bench.releases), "half 0 released before its weights were resident"

    # Give the limited context its beats and let it finish
    bench.open_reads()
    await bench.drain(200000)
    assert any(half == 0 for _, half in bench.releases), "half 0 was never released"
    bench.check_clean()


class FormatTrace(ModeTrace):
    """The mode trace with the format of each pair in every split cycle."""

    def __init__(self, dut, bench):
        super().__init__(dut, bench)
        self.formats = set()

    def sample(self):
        super().sample()
        if self.last:
            self.formats.add(int(self.dut.pair_bf16_reg.value))


async def format_bench(dut, seed, **ready):
    bench = SplitBench(dut, seed, **ready)
    bench.trace = FormatTrace(dut, bench)
    await bench.start()
    return bench


def overlap(bench, first, second):
    first_span, second_span = bench.span_of(first), bench.span_of(second)
    bench.dut._log.info("ctx %d beats %s, ctx %d beats %s", first, first_span, second, second_span)
    return first_span[0] < second_span[1] and second_span[0] < first_span[1]


@cocotb.test()
async def test_split_bf16_beside_int8(dut):
    """A BF16 interval and an INT8 interval of another context combine at once, one pair each, both exact"""
    bench = await format_bench(dut, 41)
    rng = bench.rng
    float_iv = FloatInterval(rng, ctx=1, seq=4, flen_in=200, flen_out=100, vertices=70, w=0x4000, bias=0x100,
                             specials=0.01)
    int_iv = Interval(rng, ctx=2, seq=9, flen_in=500, flen_out=128, vertices=90, w=0x80000, bias=0x200,
                      iv_base=5000)
    bench.offer(float_iv, half=0)
    bench.offer(int_iv, half=1)
    await bench.drain(400000)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert overlap(bench, 1, 2), "the two contexts did not overlap"
    dut._log.info("pair formats while split: %s", sorted(bench.trace.formats))
    assert 0b01 in bench.trace.formats, "the array never split with BF16 on the top pair and INT8 below"
    bench.check_clean()


@cocotb.test()
async def test_split_two_bf16(dut):
    """Two BF16 intervals of two contexts combine at once, one pair each, both exact"""
    bench = await format_bench(dut, 42)
    rng = bench.rng
    first = FloatInterval(rng, ctx=3, seq=1, flen_in=128, flen_out=130, vertices=64, w=0x4000, bias=0x100,
                          specials=0.01)
    second = FloatInterval(rng, ctx=6, seq=2, flen_in=300, flen_out=64, vertices=50, w=0x80000, bias=0x200,
                           iv_base=900)
    bench.offer(first, half=1)
    bench.offer(second, half=0)
    await bench.drain(400000)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert overlap(bench, 3, 6), "the two contexts did not overlap"
    assert 0b11 in bench.trace.formats, "the array never split with BF16 on both pairs"
    bench.check_clean()


@cocotb.test()
async def test_split_join_switch_bf16(dut):
    """A lone BF16 context runs joined, an INT8 context splits the array, and the first joins again"""
    bench = await format_bench(dut, 43)
    rng = bench.rng
    long = FloatInterval(rng, ctx=2, seq=1, flen_in=128, flen_out=256, vertices=96, w=0x4000, bias=0x100)
    short = Interval(rng, ctx=5, seq=2, flen_in=128, flen_out=64, vertices=200, w=0x90000, bias=0x300,
                     iv_base=9000)
    await join_split_join(bench, long, short, 80000, 400000)


@cocotb.test()
async def test_split_kill_bf16(dut):
    """Kill of a BF16 context in split mode: no beat after the kill, idle within 1,500 cycles, the INT8 side exact"""
    bench = await format_bench(dut, 44)
    rng = bench.rng
    victim = FloatInterval(rng, ctx=3, seq=1, flen_in=128, flen_out=128, vertices=96, w=0x4000, bias=0x100)
    other = Interval(rng, ctx=5, seq=2, flen_in=300, flen_out=128, vertices=120, w=0x9000, bias=0x300,
                     iv_base=2000)
    bench.offer(victim, half=0)
    bench.offer(other, half=1)
    await bench.run_while(lambda: not (any(ctx == 3 for _, ctx, *_ in bench.received) and bench.trace.last),
                          80000, "ctx 3 never ran split")
    await bench.run_for(300)
    kill_cycle = bench.cycle
    dut._log.info("killing ctx 3 at cycle %d", kill_cycle)
    bench.kill = 1 << 3
    idle_cycle = None
    while bench.outstanding() or idle_cycle is None:
        await bench.cycle_traced()
        if idle_cycle is None and bench.cycle > kill_cycle + 2 and (int(dut.idle.value) >> 3) & 1:
            idle_cycle = bench.cycle
        assert bench.cycle - kill_cycle < 200000, "watchdog: ctx 5 did not finish after the kill"
    late = [cycle for cycle, ctx, *_ in bench.received if ctx == 3 and cycle > kill_cycle + 1]
    assert not late, f"ctx 3 beats offered after the kill at cycles {late[:4]}"
    dut._log.info("ctx 3 idle %d cycles after the kill", idle_cycle - kill_cycle)
    assert idle_cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"
    bench.check_clean()


@cocotb.test()
async def test_split_reset_mixed(dut):
    """Reset while BF16 and INT8 run split, then a BF16 interval taken in the first cycle after reset"""
    bench = await format_bench(dut, 45)
    rng = bench.rng
    bench.offer(FloatInterval(rng, ctx=1, seq=1, flen_in=128, flen_out=128, vertices=64, w=0x4000, bias=0x100),
                half=0)
    bench.offer(Interval(rng, ctx=2, seq=2, flen_in=300, flen_out=128, vertices=90, w=0x80000, bias=0x200,
                         iv_base=500), half=1)
    await bench.run_while(lambda: not bench.trace.last, 80000, "the array never split")
    await bench.run_for(500)
    dut._log.info("reset at cycle %d while split", bench.cycle)
    bench.reset(3)
    for _ in range(3):
        await bench.cycle_traced()
    release_cycle = bench.cycle
    bench.first_offer_cycle = None
    bench.offer(FloatInterval(rng, ctx=6, seq=3, flen_in=60, flen_out=70, vertices=40, w=0x8000, bias=0x300,
                              specials=0.01), half=1)
    await bench.drain(200000)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert bench.first_offer_cycle == release_cycle + 1, \
        f"interval taken at cycle {bench.first_offer_cycle}, reset ended at {release_cycle}"
    assert int(dut.pair_bf16_reg.value) in (0b00, 0b11), "pairs of different formats after a joined interval"
    bench.check_clean()


@cocotb.test()
async def test_split_rate_bf16(dut):
    """Two pairs at 256 BF16 MACs per cycle each: 128 x 128 takes 64 cycles per vertex on each side"""
    bench = await format_bench(dut, 46, cr_ready=1.0, rd_ready=1.0, tile_ready=1.0)
    rates = await pair_rates(bench, FloatInterval, 128, 128, 128)
    for ctx, per_vertex in zip((1, 2), rates):
        assert per_vertex <= 64 + 4 / 32 + 0.2, f"ctx {ctx} took {per_vertex:.2f} cycles per vertex split"


class SharedTrace(FormatTrace):
    """The format trace with the cycles in which both sides hold an open interval of one context."""

    def __init__(self, dut, bench, ctx):
        super().__init__(dut, bench)
        self.ctx = ctx
        self.shared_cycles = 0
        checker = dut.u_comb_checker
        self.opens = (checker.ent_open0, checker.ent_open1)
        self.ctxs = (checker.ent_ctx0, checker.ent_ctx1)

    def sample(self):
        super().sample()
        held = []
        for side in (0, 1):
            opened = int(self.opens[side].value)
            ctxs = int(self.ctxs[side].value)
            held.append(any((opened >> entry) & 1 and (ctxs >> (3 * entry)) & 7 == self.ctx for entry in (0, 1)))
        self.shared_cycles += int(all(held))


@cocotb.test()
async def test_split_context_both_sides(dut):
    """Two BF16 intervals of one context on both sides, beside an interval of another context in split
    mode: all exact, and the context's beats leave in interval order"""
    bench = SplitBench(dut, 47)
    bench.trace = SharedTrace(dut, bench, 2)
    await bench.start()
    rng = bench.rng
    first = FloatInterval(rng, ctx=2, seq=1, flen_in=128, flen_out=128, vertices=160, w=0x80000, bias=0x200,
                          iv_base=100, specials=0.01)
    other = FloatInterval(rng, ctx=1, seq=2, flen_in=64, flen_out=64, vertices=64, w=0x4000, bias=0x100,
                          iv_base=3000)
    second = FloatInterval(rng, ctx=2, seq=1, flen_in=128, flen_out=128, vertices=96, w=0x80000, bias=0x200,
                           iv_base=260, weights=first.weights, bias_values=first.bias_values, specials=0.01)

    # Start ctx 2 alone, then let ctx 1 split the array and queue the next ctx 2 interval behind it
    bench.offer(first, half=1)
    await bench.run_while(lambda: not any(ctx == 2 for _, ctx, *_ in bench.received), 80000,
                          "ctx 2 never reached the array")
    dut._log.info("offering ctx 1 and the second ctx 2 interval on half 0 at cycle %d", bench.cycle)
    bench.offer(other, half=0)
    bench.offer(second, half=0)
    await bench.drain(400000)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert overlap(bench, 1, 2), "the two contexts did not overlap"
    dut._log.info("both sides held an interval of ctx 2 for %d cycles", bench.trace.shared_cycles)
    assert bench.trace.shared_cycles > 0, "the two intervals of ctx 2 were never on both sides at once"

    # Check the interval order of ctx 2 over the two streams
    vertices = [vertex for _, ctx, vertex, *_ in bench.received if ctx == 2]
    boundary = next(index for index, vertex in enumerate(vertices) if vertex >= second.iv_base)
    assert all(vertex < second.iv_base for vertex in vertices[:boundary]), "ctx 2 beats of the intervals interleave"
    assert all(vertex >= second.iv_base for vertex in vertices[boundary:]), "ctx 2 beats of the intervals interleave"
    lanes = {lane for _, ctx, vertex, _, _, lane in bench.received if ctx == 2}
    dut._log.info("ctx 2 beats on streams %s, the first interval before the second", sorted(lanes))
    bench.check_clean()
