"""bw_comb chained layers: a second pass over the hidden rows with the chained descriptor"""

import cocotb

import comb_env
from comb_env import ChainedInterval, CombBench, FloatInterval, Interval
from model import regs


def checker_failures(dut):
    return int(dut.u_comb_checker.failures.value)


def finish(dut, bench):
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert checker_failures(dut) == 0, "checker assertions failed"


def chained(rng, kind, ctx, seq, flen_in, hidden, flen_out2, vertices, iv_base, w, reuse=None):
    """A chained interval; reuse takes the weights and biases of an earlier interval of the same layer."""
    if reuse is None:
        base = kind(rng, ctx=ctx, seq=seq, flen_in=flen_in, flen_out=hidden, vertices=vertices, iv_base=iv_base,
                    w=w, bias=w + 0x80000)
        return ChainedInterval(rng, base, flen_out2, w2=w + 0x40000, bias2=w + 0x90000)
    base = kind(rng, ctx=ctx, seq=seq, flen_in=flen_in, flen_out=hidden, vertices=vertices, iv_base=iv_base,
                w=w, bias=w + 0x80000, weights=reuse.base.weights, bias_values=reuse.base.bias_values)
    return ChainedInterval(rng, base, flen_out2, w2=w + 0x40000, bias2=w + 0x90000,
                           weights2=reuse.second.weights, bias2_values=reuse.second.bias_values)


@cocotb.test()
async def test_chain_int8(dut):
    """Two chained INT8 intervals of one layer around a plain interval of another context, every hidden row read once"""
    bench = CombBench(dut, 21)
    await bench.start()
    rng = bench.rng
    first = chained(rng, Interval, 2, 5, 100, 128, 40, 70, 0, 0x10000)
    plain = Interval(rng, ctx=4, seq=1, flen_in=64, flen_out=65, vertices=40, w=0x8000, bias=0x300)
    again = chained(rng, Interval, 2, 5, 100, 128, 40, 50, 70, 0x10000, reuse=first)
    for number, interval in enumerate((first, plain, again)):
        bench.offer(interval, half=number % 2)
    cycles = await bench.run_until_done(200000, dut._log)
    dut._log.info("chained INT8 intervals matched after %d cycles, %d hidden reads, hdone %s",
                  cycles, bench.hidden_reads, bench.hdone_sent)
    finish(dut, bench)
    # An INT8 row read takes two blocks
    reads = -(-128 // (2 * comb_env.ROWS))
    assert bench.hidden_reads == (70 + 50) * reads, f"{bench.hidden_reads} hidden row reads"
    assert len(bench.hdone_sent) == 2


def reads_for_span(start, nbytes):
    beat, last, reads = start // 64, (start + nbytes - 1) // 64, 0
    while beat <= last:
        beat += 2 if beat % 2 == 0 and beat != last else 1
        reads += 1
    return reads


@cocotb.test()
async def test_chain_reuse(dut):
    """Three chained intervals of one layer load each matrix once, one per weight half"""
    bench = CombBench(dut, 26)
    await bench.start()
    rng = bench.rng
    first = chained(rng, Interval, 6, 4, 200, 96, 70, 40, 0, 0x10000)
    bench.offer(first, half=0)
    bench.offer(chained(rng, Interval, 6, 4, 200, 96, 70, 40, 40, 0x10000, reuse=first), half=1)
    bench.offer(chained(rng, Interval, 6, 4, 200, 96, 70, 30, 80, 0x10000, reuse=first), half=0)
    cycles = await bench.run_until_done(200000, dut._log)
    finish(dut, bench)
    one_each = (reads_for_span(0x90000, 4 * 96) + reads_for_span(0x10000, 200 * 96) +
                reads_for_span(0xA0000, 4 * 70) + reads_for_span(0x50000, 96 * 70))
    dut._log.info("matched after %d cycles, %d weight reads, one load of each matrix is %d",
                  cycles, bench.reads_by_ctx.get(6, 0), one_each)
    assert bench.reads_by_ctx.get(6, 0) == one_each, "a matrix of the chain was loaded more than once"


@cocotb.test()
async def test_chain_bf16(dut):
    """Chained BF16 intervals, 500 to 128 to 40 and a wide second matrix"""
    bench = CombBench(dut, 22)
    await bench.start()
    rng = bench.rng
    bench.offer(chained(rng, FloatInterval, 1, 9, 500, 128, 40, 33, 0, 0x20000), half=1)
    bench.offer(chained(rng, FloatInterval, 6, 3, 40, 300, 65, 20, 900, 0x60000), half=0)
    cycles = await bench.run_until_done(400000, dut._log)
    dut._log.info("chained BF16 intervals matched after %d cycles, %d hidden reads", cycles, bench.hidden_reads)
    finish(dut, bench)


@cocotb.test()
async def test_chain_late_hdone(dut):
    """A late hidden-row report holds the half while the other half serves another context"""
    bench = CombBench(dut, 23)
    bench.hdone_delay = 3000
    await bench.start()
    rng = bench.rng
    bench.offer(chained(rng, Interval, 3, 1, 64, 64, 64, 40, 0, 0x10000), half=0)
    plain = Interval(rng, ctx=5, seq=2, flen_in=128, flen_out=128, vertices=64, w=0x8000, bias=0x300)
    bench.offer(plain, half=1)
    bench.offer(Interval(rng, ctx=5, seq=2, flen_in=128, flen_out=128, vertices=64, w=0x8000, bias=0x300,
                         iv_base=64, weights=plain.weights, bias_values=plain.bias_values), half=1)
    cycles = await bench.run_until_done(200000, dut._log)
    finish(dut, bench)
    releases = [half for _, half in bench.releases]
    dut._log.info("matched after %d cycles, releases %s, hdone %s", cycles, bench.releases, bench.hdone_sent)
    assert releases.count(0) == 1, "half 0 released more or less than once"
    hdone_cycle = bench.hdone_sent[0][0]
    release0 = [cycle for cycle, half in bench.releases if half == 0][0]
    assert release0 > hdone_cycle, "half released before the hidden rows were read"


async def kill_chain(dut, seed, delay, kill_when):
    bench = CombBench(dut, seed)
    bench.hdone_delay = delay
    await bench.start()
    rng = bench.rng
    victim = chained(rng, Interval, 3, 1, 128, 128, 64, 64, 0, 0x10000)
    other = Interval(rng, ctx=5, seq=2, flen_in=64, flen_out=65, vertices=70, w=0x9000, bias=0x300)
    bench.offer(victim, half=0)
    bench.offer(other, half=1)
    while not kill_when(bench):
        await bench.step()
        assert bench.cycle < 50000, "watchdog: the kill point never came"
    kill_cycle = bench.cycle
    dut._log.info("killing ctx 3 at cycle %d, hdone sent %s", kill_cycle, bench.hdone_sent)
    bench.kill = 1 << 3
    idle_cycle = None
    while bench.outstanding() or idle_cycle is None:
        await bench.step()
        if idle_cycle is None and bench.cycle > kill_cycle + 2 and (int(dut.idle.value) >> 3) & 1:
            idle_cycle = bench.cycle
        assert bench.cycle - kill_cycle < 100000, "watchdog: ctx 5 did not finish after the kill"
    for _ in range(50):
        await bench.step()
    finish(dut, bench)
    late = [cycle for cycle, ctx, *_ in bench.received if ctx == 3 and cycle > kill_cycle + 1]
    assert not late, f"ctx 3 beats offered after the kill at cycles {late[:4]}"
    releases = [half for _, half in bench.releases]
    dut._log.info("ctx 3 idle %d cycles after the kill, releases %s", idle_cycle - kill_cycle, bench.releases)
    assert releases.count(0) == 1, "the killed chain's half was not released exactly once"
    assert idle_cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"
    return bench


def second_pass_started(bench):
    return bench.hidden_reads >= 40


@cocotb.test()
async def test_chain_kill_waiting(dut):
    """Kill while the first pass is done and the half waits for the hidden rows"""
    # The reduced array has a quarter of the MACs, so its first pass ends later
    bench = await kill_chain(dut, 24, delay=100000,
                             kill_when=lambda bench: bench.cycle == 3000 * 2048 // (comb_env.ROWS * comb_env.TILE))
    assert any(ctx == 3 and last for _, ctx, _, _, last, _ in bench.received), "the first pass had not ended"
    assert not bench.hdone_sent
    assert [half for _, half in bench.releases][-1] == 0, "the held half was not released after the kill"


@cocotb.test()
async def test_chain_kill_second(dut):
    """Kill during the second pass"""
    bench = await kill_chain(dut, 25, delay=10, kill_when=second_pass_started)
    assert bench.hidden_reads, "the kill came before the second pass"


@cocotb.test()
async def test_chain_kill_at_hdone(dut):
    """Kill in the cycle after the hidden-row report, when the second pass would enter"""
    bench = await kill_chain(dut, 27, delay=10, kill_when=lambda bench: bool(bench.hdone_sent))
    assert not bench.hidden_reads, "the second pass read hidden rows after the kill"


@cocotb.test()
async def test_chain_reset(dut):
    """Reset while a chained BF16 half waits for its hidden rows, then an interval in the first cycle after reset"""
    bench = CombBench(dut, 28)
    bench.hdone_delay = 100000
    await bench.start()
    rng = bench.rng
    bench.offer(chained(rng, FloatInterval, 2, 1, 40, 64, 33, 40, 0, 0x10000), half=0)
    while not any(ctx == 2 and last for _, ctx, _, _, last, _ in bench.received):
        await bench.step()
        assert bench.cycle < 20000, "watchdog: the first pass did not end"
    for _ in range(20):
        await bench.step()
    dut._log.info("reset at cycle %d with half 0 kept", bench.cycle)
    bench.reset(3)
    for _ in range(3):
        await bench.step()
    assert int(dut.s_iv_ready.value) == 0 and int(dut.m_release_valid.value) == 0, "handshake active in reset"
    release_cycle = bench.cycle
    bench.first_offer_cycle = None
    bench.offer(Interval(rng, ctx=6, seq=2, flen_in=100, flen_out=65, vertices=40, w=0x8000, bias=0x300), half=0)
    cycles = await bench.run_until_done(100000, dut._log)
    finish(dut, bench)
    assert bench.first_offer_cycle == release_cycle + 1, \
        f"interval taken at cycle {bench.first_offer_cycle}, reset ended at {release_cycle}"
    assert (int(dut.idle.value) >> 2) & 1, "context 2 not idle after the reset"
    dut._log.info("interval after reset matched in %d cycles", cycles)
