"""bw_comb unit tests against NumPy matrix products"""

from collections import deque

import cocotb

import comb_env
from comb_env import CombBench, Interval
from model import regs

FIELD_CTX = comb_env.FIELDS["BW_WUI_CTX"]

# Cycles for two one-tile intervals on an open stream, reads and drain included, with room to spare
REOPEN_BOUND = 1000


def checker_failures(dut):
    return int(dut.u_comb_checker.failures.value)


async def run_intervals(dut, seed, shapes, limit=200000, **knobs):
    bench = CombBench(dut, seed, **knobs)
    await bench.start()
    for index, (flen_in, flen_out, vertices) in enumerate(shapes):
        interval = Interval(bench.rng, ctx=index % 8, seq=index, flen_in=flen_in, flen_out=flen_out,
                            vertices=vertices, iv_base=37 * index, w=0x1000 + 0x100000 * index,
                            bias=0x80 * index)
        bench.offer(interval, half=index % 2)
        dut._log.info("interval %d: flen_in %d, flen_out %d, %d vertices", index, flen_in, flen_out, vertices)
    cycles = await bench.run_until_done(limit, dut._log)
    dut._log.info("all beats matched after %d cycles, %d weight reads", cycles, bench.memory.reads)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert checker_failures(dut) == 0, "checker assertions failed"
    return bench


@cocotb.test()
async def test_smoke(dut):
    """One small interval"""
    await run_intervals(dut, 1, [(17, 63, 5)])


@cocotb.test()
async def test_sizes(dut):
    """Odd input and output lengths, two groups with a partial second group"""
    shapes = [(flen_in, flen_out, 33) for flen_in in (1, 17, 500, 602, 1024) for flen_out in (1, 63, 65, 128)]
    await run_intervals(dut, 2, shapes, limit=400000)


@cocotb.test()
async def test_weights_past_4g(dut):
    """A weight matrix from 0xFFFFFF80 and a bias row from 0xFFFFFF80 are read past 4 GB"""
    bench = CombBench(dut, 21)
    await bench.start()
    for index, (flen_in, flen_out, w, bias) in enumerate(((128, 128, 0xFFFFFF80, 0x1000),
                                                          (33, 100, 0x2000, 0xFFFFFF80))):
        interval = Interval(bench.rng, ctx=index, seq=index, flen_in=flen_in, flen_out=flen_out,
                            vertices=40, iv_base=0, w=w, bias=bias)
        bench.offer(interval, half=index)
        dut._log.info("interval %d: w %#x, bias %#x", index, w, bias)
    cycles = await bench.run_until_done(200000, dut._log)
    dut._log.info("all beats matched after %d cycles, %d weight reads", cycles, bench.memory.reads)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_gcn_layer(dut):
    """INT8 GCN shapes at full interval size"""
    await run_intervals(dut, 3, [(128, 128, 1024), (500, 128, 250)], limit=400000)


@cocotb.test()
async def test_mean(dut):
    """MEAN reduction with empty rows, one, few and many terms"""
    bench = CombBench(dut, 4)
    await bench.start()
    interval = Interval(bench.rng, ctx=2, seq=1, flen_in=500, flen_out=65, vertices=40,
                        agg=regs.AGG_MEAN, iv_base=1000)
    bench.offer(interval, half=1)
    cycles = await bench.run_until_done(100000, dut._log)
    dut._log.info("MEAN interval matched after %d cycles", cycles)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert checker_failures(dut) == 0, "checker assertions failed"


def reads_for_span(start, nbytes):
    beat, last, reads = start // 64, (start + nbytes - 1) // 64, 0
    while beat <= last:
        beat += 2 if beat % 2 == 0 and beat != last else 1
        reads += 1
    return reads


@cocotb.test()
async def test_preload(dut):
    """Weights of the next context load while the current one computes; a matching half is reused"""
    bench = CombBench(dut, 5)
    await bench.start()
    rng = bench.rng
    first = Interval(rng, ctx=1, seq=3, flen_in=500, flen_out=128, vertices=64, w=0x4000, bias=0x100)
    other = Interval(rng, ctx=2, seq=7, flen_in=128, flen_out=128, vertices=64, w=0x8000, bias=0x200)
    again = Interval(rng, ctx=1, seq=3, flen_in=500, flen_out=128, vertices=50, w=0x4000, bias=0x100,
                     weights=first.weights, bias_values=first.bias_values)
    for number, interval in enumerate((first, other, again)):
        bench.offer(interval, half=number % 2)
    cycles = await bench.run_until_done(200000, dut._log)
    assert not bench.errors, "\n".join(bench.errors[:10])
    one_load = reads_for_span(0x100, 4 * 128) + reads_for_span(0x4000, 500 * 128)
    dut._log.info("ctx 1 issued %d reads, one load is %d; %d cycles", bench.reads_by_ctx.get(1, 0), one_load, cycles)
    assert bench.reads_by_ctx.get(1, 0) == one_load, "the second interval of ctx 1 reloaded its weights"
    ctx2_first_read = bench.first_read.get(2)
    first_ctx1_beats = [cycle for cycle, ctx, vertex, col, last, _ in bench.received if ctx == 1 and vertex < 64]
    assert ctx2_first_read < max(first_ctx1_beats), "ctx 2 weights were not preloaded during ctx 1 compute"
    assert checker_failures(dut) == 0, "checker assertions failed"
    dut._log.info("ctx 2 load began at cycle %d, ctx 1 first interval ended at cycle %d",
                  ctx2_first_read, max(first_ctx1_beats))


@cocotb.test()
async def test_streamed(dut):
    """Matrices larger than a half stream pass by pass per group"""
    await run_intervals(dut, 6, [(300, 600, 40), (700, 300, 33), (600, 520, 20)], limit=400000)


@cocotb.test()
async def test_slot_count_change(dut):
    """Rows above and below 512 elements follow each other on one side, so its slot count changes"""
    bench = CombBench(dut, 41)
    await bench.start()
    shapes = [(600, 64, 70), (64, 64, 70), (40, 130, 50), (520, 64, 40), (512, 64, 40), (513, 33, 20)]
    for index, (flen_in, flen_out, vertices) in enumerate(shapes):
        interval = Interval(bench.rng, ctx=index % 8, seq=index, flen_in=flen_in, flen_out=flen_out,
                            vertices=vertices, iv_base=100 * index, w=0x1000 + 0x100000 * index,
                            bias=0x80 * index)
        bench.offer(interval, half=0)
        dut._log.info("interval %d on half 0: flen_in %d, flen_out %d, %d vertices", index, flen_in,
                      flen_out, vertices)
    cycles = await bench.run_until_done(300000, dut._log)
    dut._log.info("all beats matched after %d cycles", cycles)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_hub_intervals(dut):
    """Intervals of a hub's earlier pieces hold no rows and are released without a beat"""
    bench = CombBench(dut, 41)
    await bench.start()
    rng = bench.rng
    before = Interval(rng, ctx=5, seq=3, flen_in=16, flen_out=16, vertices=40, agg=regs.AGG_SUM_COEF,
                      iv_base=3072, w=0x2000, bias=0x400)
    shared = dict(ctx=5, seq=3, flen_in=16, flen_out=16, agg=regs.AGG_SUM_COEF, iv_base=4096, w=0x2000,
                  bias=0x400, agg_mult=before.desc.agg_mult, agg_shift=before.desc.agg_shift,
                  weights=before.weights, bias_values=before.bias_values)
    pieces = [Interval(rng, vertices=0, **shared), Interval(rng, vertices=0, **shared)]
    last = Interval(rng, vertices=33, **shared)
    other = Interval(rng, ctx=6, seq=1, flen_in=100, flen_out=65, vertices=20, iv_base=5096, w=0x9000,
                     bias=0x300)
    for index, interval in enumerate([before] + pieces + [last, other]):
        bench.offer(interval, half=index % 2)
        dut._log.info("interval %d: ctx %d, IV_BASE %d, %d vertices", index, interval.ctx, interval.iv_base,
                      interval.vertices)
    cycles = await bench.run_until_done(100000, dut._log)
    assert not bench.errors, "\n".join(bench.errors[:10])

    # Wait for the release of every half taken
    while len(bench.releases) < 5:
        await bench.step()
        assert bench.cycle < 200000, f"watchdog: releases {bench.releases}"
    dut._log.info("all beats matched after %d cycles, releases %s", cycles, bench.releases)
    empty = [beat for beat in bench.received if beat[1] == 5 and beat[2] >= 4096 + 33]
    assert not empty, f"beats past the hub interval: {empty[:4]}"
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_kill(dut):
    """A killed context is dropped and its half released while another context completes"""
    bench = CombBench(dut, 7)
    await bench.start()
    rng = bench.rng
    victim = Interval(rng, ctx=3, seq=1, flen_in=500, flen_out=128, vertices=200, w=0x4000, bias=0x100)
    other = Interval(rng, ctx=5, seq=2, flen_in=64, flen_out=65, vertices=70, w=0x9000, bias=0x300)
    bench.offer(victim, half=0)
    bench.offer(other, half=1)
    for _ in range(3000):
        await bench.step()
    beats_before = sum(1 for _, ctx, *_ in bench.received if ctx == 3)
    dut._log.info("killing ctx 3 at cycle %d after %d of its beats", bench.cycle, beats_before)
    kill_cycle = bench.cycle
    bench.kill = 1 << 3
    idle_cycle = None
    while bench.outstanding() or idle_cycle is None:
        await bench.step()
        if idle_cycle is None and bench.cycle > kill_cycle + 2 and (int(dut.idle.value) >> 3) & 1:
            idle_cycle = bench.cycle
        assert bench.cycle - kill_cycle < 100000, "watchdog: ctx 5 did not finish after the kill"
    assert not bench.errors, "\n".join(bench.errors[:10])
    late = [cycle for cycle, ctx, *_ in bench.received if ctx == 3 and cycle > kill_cycle + 1]
    assert not late, f"ctx 3 beats offered after the kill at cycles {late[:4]}"
    assert 0 in [half for _, half in bench.releases], "half of the killed interval was not released"
    dut._log.info("ctx 3 idle %d cycles after the kill, releases %s", idle_cycle - kill_cycle, bench.releases)
    assert idle_cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_kill_behind(dut):
    """A killed interval waiting behind another context's long interval on the same side is idle at once"""
    bench = CombBench(dut, 27)
    await bench.start()
    rng = bench.rng
    long = Interval(rng, ctx=5, seq=1, flen_in=500, flen_out=128, vertices=200, w=0x4000, bias=0x100)
    waiting = Interval(rng, ctx=3, seq=2, flen_in=128, flen_out=256, vertices=100, w=0x9000, bias=0x300)
    bench.offer(long, half=0)
    bench.offer(waiting, half=0)

    # Kill once the waiting interval has been taken behind the long one
    while not bench.releases:
        await bench.step()
        assert bench.cycle < 50000, "watchdog: the long interval never released its half"
    for _ in range(300):
        await bench.step()
    assert not bench.offers, "the waiting interval was not taken by bw_comb"
    beats_before = sum(1 for _, ctx, *_ in bench.received if ctx == 3)
    dut._log.info("killing ctx 3 at cycle %d with %d of its beats, %d beats of ctx 5 left",
                  bench.cycle, beats_before, bench.outstanding())
    kill_cycle = bench.cycle
    bench.kill = 1 << 3
    idle_cycle = None
    while bench.outstanding() or idle_cycle is None:
        await bench.step()
        if idle_cycle is None and bench.cycle > kill_cycle + 2 and (int(dut.idle.value) >> 3) & 1:
            idle_cycle = bench.cycle
        assert bench.cycle - kill_cycle < 100000, "watchdog: ctx 5 did not finish after the kill"
    assert not bench.errors, "\n".join(bench.errors[:10])
    late = [cycle for cycle, ctx, *_ in bench.received if ctx == 3 and cycle > kill_cycle + 1]
    assert not late, f"ctx 3 beats offered after the kill at cycles {late[:4]}"
    dut._log.info("ctx 3 idle %d cycles after the kill, ctx 5 done at cycle %d, releases %s",
                  idle_cycle - kill_cycle, bench.cycle, bench.releases)
    assert idle_cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-traffic, then an interval taken in the first cycle after reset"""
    bench = CombBench(dut, 8)
    await bench.start()
    rng = bench.rng
    bench.offer(Interval(rng, ctx=4, seq=1, flen_in=300, flen_out=128, vertices=100, w=0x4000, bias=0x100), half=0)
    for _ in range(1500):
        await bench.step()
    dut._log.info("reset at cycle %d", bench.cycle)
    bench.reset(3)
    for _ in range(3):
        await bench.step()
    assert int(dut.s_iv_ready.value) == 0 and int(dut.m_rd_valid.value) == 0 and int(dut.m_tile_valid.value) == 0, \
        "handshake active in reset"
    release_cycle = bench.cycle
    bench.first_offer_cycle = None
    bench.offer(Interval(rng, ctx=6, seq=2, flen_in=100, flen_out=65, vertices=40, w=0x8000, bias=0x300), half=1)
    cycles = await bench.run_until_done(100000, dut._log)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert bench.first_offer_cycle == release_cycle + 1, \
        f"interval taken at cycle {bench.first_offer_cycle}, reset ended at {release_cycle}"
    dut._log.info("interval after reset matched in %d cycles", cycles)
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_random(dut):
    """Random shapes, contexts, reductions and layer reuse on a fixed seed"""
    bench = CombBench(dut, 9, cr_ready=0.6, rd_ready=0.6, tile_ready=0.5)
    await bench.start()
    rng = bench.rng
    layers = {}
    for index in range(8):
        ctx = rng.randrange(8)
        if ctx in layers and rng.random() < 0.5:
            flen_in, flen_out, seq, w, bias, weights, bias_values = layers[ctx]
        else:
            flen_in, flen_out = rng.randint(1, 400), rng.randint(1, 300)
            seq, w, bias = rng.randrange(256), 0x10000 * (index + 1), 0x80 * index
            weights = bias_values = None
        agg = rng.choice([regs.AGG_SUM, regs.AGG_SUM_COEF, regs.AGG_MEAN, regs.AGG_MAX])
        interval = Interval(rng, ctx=ctx, seq=seq, flen_in=flen_in, flen_out=flen_out,
                            vertices=rng.randint(1, 70), agg=agg, iv_base=rng.randrange(1 << 20),
                            w=w, bias=bias, weights=weights, bias_values=bias_values)
        layers[ctx] = (flen_in, flen_out, seq, w, bias, interval.weights, interval.bias_values)
        bench.offer(interval, half=index % 2)
        dut._log.info("interval %d: ctx %d, seq %d, %d x %d, %d vertices, agg %d", index, ctx, seq,
                      flen_in, flen_out, interval.vertices, agg)
    cycles = await bench.run_until_done(400000, dut._log)
    dut._log.info("all beats matched after %d cycles, %d weight reads", cycles, bench.memory.reads)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert checker_failures(dut) == 0, "checker assertions failed"



@cocotb.test()
async def test_order_after_many(dut):
    """An interval that waits on side 1 while four intervals of other contexts pass on side 0 still
    runs before the next interval of its context, which arrives on side 0"""
    bench = CombBench(dut, 43)
    await bench.start()
    rng = bench.rng
    bench.open_reads(limited=(0,))
    first = Interval(rng, ctx=0, seq=1, flen_in=64, flen_out=64, vertices=12, iv_base=100, w=0x4000, bias=0x100)
    others = [Interval(rng, ctx=ctx, seq=ctx, flen_in=32, flen_out=64, vertices=6, iv_base=200 * ctx,
                       w=0x8000, bias=0x200) for ctx in (1, 2, 3, 4)]
    second = Interval(rng, ctx=0, seq=2, flen_in=64, flen_out=64, vertices=12, iv_base=300, w=0xC000, bias=0x300)
    bench.offer(first, half=1)
    for interval in others:
        bench.offer(interval, half=0)
    bench.offer(second, half=0)

    # Give ctx 0 its read beats once both of its intervals are in the unit
    while bench.offers:
        await bench.step()
        assert bench.cycle < 30000, "watchdog: the intervals of the other contexts did not pass"
        assert not bench.errors, "\n".join(bench.errors[:10])
    dut._log.info("both ctx 0 intervals taken by cycle %d, reads opened", bench.cycle)
    bench.open_reads()
    cycles = await bench.run_until_done(30000, dut._log)
    assert not bench.errors, "\n".join(bench.errors[:10])
    order = [vertex for _, ctx, vertex, *_ in bench.received if ctx == 0]
    dut._log.info("ctx 0 beats in the order of vertices %s, done after %d cycles", order[:4] + order[-4:], cycles)
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_kill_behind_stalled_tiles(dut):
    """Tiles of a killed context queued behind another context's tiles that bw_post does not take: the
    killed context is idle at once, its tiles never leave, and after a reopen only its new work does"""
    bench = CombBench(dut, 45)
    await bench.start()
    rng = bench.rng

    # One tile each, so that both fit the sum FIFO of three tiles at either array size
    vertices = min(20, comb_env.ROWS)
    stalled = Interval(rng, ctx=2, seq=1, flen_in=16, flen_out=64, vertices=vertices, iv_base=100, w=0x4000, bias=0x100)
    killed = Interval(rng, ctx=6, seq=1, flen_in=16, flen_out=64, vertices=vertices, iv_base=200, w=0x8000, bias=0x200)
    bench.tile_gate = lambda: 0b10
    bench.offer(stalled, half=0)
    bench.offer(killed, half=0)

    # Kill ctx 6 once both tiles wait in stream 0, well after its half was released
    while len(bench.releases) < 2:
        await bench.step()
        assert bench.cycle < 20000, f"watchdog: releases {bench.releases}"
    for _ in range(600):
        await bench.step()
    assert not bench.received, "a beat left the stalled stream"
    kill_cycle = bench.cycle
    bench.kill = 1 << 6
    idle_cycle = None
    while bench.cycle - kill_cycle < 2000:
        await bench.step()
        if idle_cycle is None and bench.cycle > kill_cycle + 2 and (int(dut.idle.value) >> 6) & 1:
            idle_cycle = bench.cycle
    dut._log.info("ctx 6 killed at cycle %d behind a stalled stream, idle %s cycles later", kill_cycle,
                  None if idle_cycle is None else idle_cycle - kill_cycle)
    assert idle_cycle is not None and idle_cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"

    # Reopen ctx 6 with new work on the same side, then let the stream go
    bench.kill = 0
    bench.expected.pop((6, 0), None)
    again = Interval(rng, ctx=6, seq=2, flen_in=16, flen_out=64, vertices=vertices, iv_base=300, w=0xC000, bias=0x300)
    bench.offer(again, half=0)
    for _ in range(300):
        await bench.step()
    bench.tile_gate = None
    cycles = await bench.run_until_done(20000, dut._log)
    assert not bench.errors, "\n".join(bench.errors[:10])
    old = [vertex for _, ctx, vertex, *_ in bench.received if ctx == 6 and vertex < 300]
    assert not old, f"beats of the killed work of ctx 6 left after the reopen: {old[:4]}"
    dut._log.info("ctx 2 and the reopened ctx 6 matched after %d more cycles", cycles)
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_reopen_beside_stalled_tiles(dut):
    """A context killed with tiles queued on stream 0 behind another context's tile that bw_post does
    not take is reopened on side 1: its new tiles and those of a context behind it leave stream 1 within
    a bound while stream 0 stays stalled"""
    bench = CombBench(dut, 47)
    await bench.start()
    rng = bench.rng

    # Fill the sum FIFO of stream 0 with one tile of ctx 2 and two of ctx 6
    rows = comb_env.ROWS
    stalled = Interval(rng, ctx=2, seq=1, flen_in=16, flen_out=comb_env.TILE, vertices=rows, iv_base=100,
                       w=0x4000, bias=0x100)
    killed = Interval(rng, ctx=6, seq=1, flen_in=16, flen_out=2 * comb_env.TILE, vertices=rows, iv_base=200,
                      w=0x8000, bias=0x200)
    bench.tile_gate = lambda: 0b10
    bench.offer(stalled, half=0)
    bench.offer(killed, half=0)
    while len(bench.releases) < 2:
        await bench.step()
        assert bench.cycle < 20000, f"watchdog: releases {bench.releases}"
    for _ in range(600):
        await bench.step()
    assert not bench.received, "a beat left the stalled stream"
    head = (int(dut.m_tile_info.value) >> FIELD_CTX[1]) & ((1 << (FIELD_CTX[0] - FIELD_CTX[1] + 1)) - 1)
    assert int(dut.m_tile_valid.value) & 1 and head == 2, "stream 0 does not offer the tile of ctx 2"

    # Kill ctx 6 and hold the kill until it is idle
    kill_cycle = bench.cycle
    bench.kill = 1 << 6
    while not (bench.cycle > kill_cycle + 2 and (int(dut.idle.value) >> 6) & 1):
        await bench.step()
        assert bench.cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"
    dut._log.info("ctx 6 killed at cycle %d, idle after %d cycles", kill_cycle, bench.cycle - kill_cycle)
    for _ in range(10):
        await bench.step()
    bench.kill = 0
    bench.expected.pop((6, 0), None)

    # Reopen ctx 6 on side 1, with an interval of ctx 4 queued behind it
    again = Interval(rng, ctx=6, seq=2, flen_in=16, flen_out=comb_env.TILE, vertices=rows, iv_base=300,
                     w=0xC000, bias=0x300)
    behind = Interval(rng, ctx=4, seq=1, flen_in=16, flen_out=comb_env.TILE, vertices=rows, iv_base=400,
                      w=0x10000, bias=0x400)
    bench.offer(again, half=1)
    bench.offer(behind, half=1)
    reopen_cycle = bench.cycle
    first = {}
    while bench.offers or any(bench.expected.get((ctx, 0)) for ctx in (4, 6)):
        await bench.step()
        for cycle, ctx, _, _, _, lane in bench.received:
            if lane == 1:
                first.setdefault(ctx, cycle)
        assert not bench.errors, "\n".join(bench.errors[:10])
        assert bench.cycle - reopen_cycle <= REOPEN_BOUND, \
            (f"watchdog: {len(bench.expected.get((6, 0)) or ())} beats of the reopened ctx 6 and "
             f"{len(bench.expected.get((4, 0)) or ())} of ctx 4 not offered on stream 1 within "
             f"{REOPEN_BOUND} cycles, first beats {first}")
    dut._log.info("reopened ctx 6 first offered %d cycles after its offer, ctx 4 done after %d",
                  first[6] - reopen_cycle, bench.cycle - reopen_cycle)
    assert all(ctx != 2 for _, ctx, *_ in bench.received), "a beat of ctx 2 left the stalled stream"
    assert int(dut.m_tile_valid.value) & 1, "stream 0 no longer offers the tile of ctx 2"

    # Let stream 0 go: ctx 2 completes and no beat of the killed work of ctx 6 leaves
    bench.tile_gate = None
    cycles = await bench.run_until_done(20000, dut._log)
    assert not bench.errors, "\n".join(bench.errors[:10])
    old = [vertex for _, ctx, vertex, *_ in bench.received if ctx == 6 and vertex < 300]
    assert not old, f"beats of the killed work of ctx 6 left after the reopen: {old[:4]}"
    dut._log.info("ctx 2 matched %d cycles after stream 0 was opened", cycles)
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_reopen_beside_offered_beat(dut):
    """A context killed while its beat is offered on stream 0 and not taken is reopened on side 1: its
    new beats wait until the offered beat is taken, so it is never offered on both streams at once"""
    bench = CombBench(dut, 49)
    await bench.start()
    rng = bench.rng
    rows = comb_env.ROWS
    killed = Interval(rng, ctx=6, seq=1, flen_in=16, flen_out=comb_env.TILE, vertices=rows, iv_base=200,
                      w=0x8000, bias=0x200)
    bench.tile_gate = lambda: 0b10
    bench.offer(killed, half=0)

    # Wait for the first beat of ctx 6 on the stalled stream
    while not (int(dut.m_tile_valid.value) & 1):
        await bench.step()
        assert bench.cycle < 20000, "watchdog: no beat offered on stream 0"
    head = (int(dut.m_tile_info.value) >> FIELD_CTX[1]) & ((1 << (FIELD_CTX[0] - FIELD_CTX[1] + 1)) - 1)
    assert head == 6, f"stream 0 offers ctx {head}"

    # Kill for a few cycles; only the offered beat of the old work may still leave
    kill_cycle = bench.cycle
    bench.kill = 1 << 6
    for _ in range(8):
        await bench.step()
    bench.kill = 0
    bench.expected[(6, 0)] = deque(list(bench.expected[(6, 0)])[:1])
    dut._log.info("ctx 6 killed at cycle %d with a beat offered on stream 0", kill_cycle)

    # Reopen on side 1 and hold stream 0 while the new tile ends
    again = Interval(rng, ctx=6, seq=2, flen_in=16, flen_out=comb_env.TILE, vertices=rows, iv_base=300,
                     w=0xC000, bias=0x300)
    bench.offer(again, half=1)
    both = 0
    for _ in range(REOPEN_BOUND):
        await bench.step()
        valid = int(dut.m_tile_valid.value)
        both += valid == 0b11
        assert valid & 1, "the offered beat of the killed work was withdrawn"
    assert not bench.offers, "the reopened interval was not taken"
    assert not [ctx for _, ctx, *_ in bench.received if ctx == 6], "a beat of ctx 6 left beside the offered one"
    dut._log.info("%d cycles with both streams offering while the old beat was held", both)
    assert both == 0, "ctx 6 offered on both tile streams"

    # Let stream 0 go: the old beat leaves first, then the new work exactly
    bench.tile_gate = None
    cycles = await bench.run_until_done(20000, dut._log)
    assert not bench.errors, "\n".join(bench.errors[:10])
    old = [vertex for _, ctx, vertex, *_ in bench.received if ctx == 6 and vertex < 300]
    assert len(old) == 1, f"beats of the killed work of ctx 6: {old[:4]}"
    dut._log.info("the old beat and the reopened ctx 6 matched after %d more cycles", cycles)
    assert checker_failures(dut) == 0, "checker assertions failed"
