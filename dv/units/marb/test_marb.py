"""Memory arbiter tests"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NCTX = 8
NRD = 5
NWR = 2
LANE_CLASS = [0, 0, 0, 1, 2]
ADDR_W = 48


def parity(value):
    return bin(value).count("1") & 1


def port_of(addr, mask):
    return parity(((addr >> 7) & 0xFFFF_FFFF) & mask)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, rng, read_rate=0.5, write_rate=0.05, ready_rate=0.8, ctxs=range(NCTX)):
        self.dut = dut
        self.rng = rng
        self.read_rate = read_rate
        self.write_rate = write_rate
        self.ready_rate = ready_rate
        self.ctxs = list(ctxs)
        self.port_mask = 1
        self.kill = 0
        self.cycle = 0
        self.serial = 0
        self.traffic = True
        self.rd = [None] * NRD
        self.wr = [None] * NWR
        self.wd = [deque() for _ in range(NWR)]
        self.wd_beat = [None] * NWR
        self.reads_expected = {}
        self.reads_optional = {}
        self.bursts_expected = [deque(), deque()]
        self.bursts_open = [deque(), deque()]
        self.beats_expected = [deque(), deque()]
        self.issued_beats = [0] * NCTX
        self.written_beats = [0] * NCTX
        self.read_issues = []
        self.waits = []
        self.stats = {"reads": 0, "read_issued": 0, "bursts": 0, "burst_issued": 0, "beats": 0, "dropped": 0}

    def address(self):
        return (0x40_0000_0000 + self.serial * 128 + self.rng.choice([0, 64])) & ((1 << ADDR_W) - 1)

    def drive(self):
        dut, rng = self.dut, self.rng
        dut.ctx_kill.value = self.kill

        # Read lanes
        for lane in range(NRD):
            if self.rd[lane] is None and self.traffic and rng.random() < self.read_rate:
                self.serial += 1
                self.rd[lane] = dict(serial=self.serial, lane=lane, ctx=rng.choice(self.ctxs), addr=self.address(),
                                     two=rng.getrandbits(1), tag=rng.getrandbits(16), qos=rng.getrandbits(4),
                                     stream=rng.getrandbits(16))
        reqs = self.rd
        dut.s_rd_valid.value = pack([int(r is not None) for r in reqs], 1)
        dut.s_rd_ctx.value = pack([r["ctx"] if r else 0 for r in reqs], 3)
        dut.s_rd_addr.value = pack([r["addr"] if r else 0 for r in reqs], ADDR_W)
        dut.s_rd_two.value = pack([r["two"] if r else 0 for r in reqs], 1)
        dut.s_rd_tag.value = pack([r["tag"] if r else 0 for r in reqs], 16)
        dut.s_rd_qos.value = pack([r["qos"] if r else 0 for r in reqs], 4)
        dut.s_rd_stream.value = pack([r["stream"] if r else 0 for r in reqs], 16)

        # Write lanes and their data, which may run ahead of the burst request
        for lane in range(NWR):
            if self.wr[lane] is None and self.traffic and rng.random() < self.write_rate:
                self.serial += 1
                length = rng.randrange(16)
                burst = dict(serial=self.serial, lane=lane, ctx=rng.choice(self.ctxs), addr=self.address() & ~63,
                             len=length, tag=rng.getrandbits(16), qos=rng.getrandbits(4), stream=rng.getrandbits(16),
                             beats=[(rng.getrandbits(512), rng.getrandbits(64), i == length) for i in range(length + 1)])
                self.wr[lane] = burst
                self.wd[lane].extend(burst["beats"])
            if self.wd_beat[lane] is None and self.wd[lane] and rng.random() < 0.9:
                self.wd_beat[lane] = self.wd[lane].popleft()
        bursts = self.wr
        dut.s_wr_valid.value = pack([int(b is not None) for b in bursts], 1)
        dut.s_wr_ctx.value = pack([b["ctx"] if b else 0 for b in bursts], 3)
        dut.s_wr_addr.value = pack([b["addr"] if b else 0 for b in bursts], ADDR_W)
        dut.s_wr_len.value = pack([b["len"] if b else 0 for b in bursts], 4)
        dut.s_wr_tag.value = pack([b["tag"] if b else 0 for b in bursts], 16)
        dut.s_wr_qos.value = pack([b["qos"] if b else 0 for b in bursts], 4)
        dut.s_wr_stream.value = pack([b["stream"] if b else 0 for b in bursts], 16)
        beats = self.wd_beat
        dut.s_wd_valid.value = pack([int(b is not None) for b in beats], 1)
        dut.s_wd_data.value = pack([b[0] if b else 0 for b in beats], 512)
        dut.s_wd_strb.value = pack([b[1] if b else 0 for b in beats], 64)
        dut.s_wd_last.value = pack([int(b[2]) if b else 0 for b in beats], 1)

        # Trackers take data only for bursts they already took
        for port in range(2):
            getattr(dut, f"m_ar{port}_ready").value = int(rng.random() < self.ready_rate)
            getattr(dut, f"m_aw{port}_ready").value = int(rng.random() < self.ready_rate)
            getattr(dut, f"m_w{port}_ready").value = int(bool(self.bursts_open[port]) and rng.random() < self.ready_rate)

    def sample(self):
        dut = self.dut
        n = self.cycle
        rd_ready = int(dut.s_rd_ready.value)
        wr_ready = int(dut.s_wr_ready.value)
        wd_ready = int(dut.s_wd_ready.value)

        # Requests taken from the lanes
        for lane in range(NRD):
            req = self.rd[lane]
            if req is not None and (rd_ready >> lane) & 1:
                self.stats["reads"] += 1
                if (self.kill >> req["ctx"]) & 1:
                    self.stats["dropped"] += 1
                else:
                    req["accept"] = n
                    req["port"] = port_of(req["addr"], self.port_mask)
                    self.reads_expected[(req["lane"], req["tag"], req["addr"])] = req
                self.rd[lane] = None
        assert bin(wr_ready).count("1") <= 1, "two bursts accepted in one cycle"
        for lane in range(NWR):
            burst = self.wr[lane]
            if burst is not None and (wr_ready >> lane) & 1:
                burst["accept"] = n
                burst["port"] = port_of(burst["addr"], self.port_mask)
                self.bursts_expected[burst["port"]].append(burst)
                self.stats["bursts"] += 1
                self.wr[lane] = None

        # Requests issued to the trackers
        for port in range(2):
            if int(getattr(dut, f"m_ar{port}_valid").value) and int(getattr(dut, f"m_ar{port}_ready").value):
                lane = int(getattr(dut, f"m_ar{port}_req").value)
                key = (lane, int(getattr(dut, f"m_ar{port}_tag").value), int(getattr(dut, f"m_ar{port}_addr").value))
                if key in self.reads_optional:
                    self.reads_expected[key] = self.reads_optional.pop(key)
                assert key in self.reads_expected, f"port {port}: read {key} was never accepted or went twice"
                req = self.reads_expected.pop(key)
                got = (port, int(getattr(dut, f"m_ar{port}_ctx").value), int(getattr(dut, f"m_ar{port}_two").value),
                       int(getattr(dut, f"m_ar{port}_qos").value), int(getattr(dut, f"m_ar{port}_stream").value))
                want = (req["port"], req["ctx"], req["two"], req["qos"], req["stream"])
                assert got == want, f"read {req['serial']}: issued {got}, expected {want}"
                self.waits.append(n - req["accept"])
                self.read_issues.append((n, port))
                self.issued_beats[req["ctx"]] += 1 + req["two"]
                self.stats["read_issued"] += 1
            if int(getattr(dut, f"m_aw{port}_valid").value) and int(getattr(dut, f"m_aw{port}_ready").value):
                assert self.bursts_expected[port], f"port {port}: burst never accepted"
                burst = self.bursts_expected[port].popleft()
                got = (int(getattr(dut, f"m_aw{port}_addr").value), int(getattr(dut, f"m_aw{port}_len").value),
                       int(getattr(dut, f"m_aw{port}_ctx").value), int(getattr(dut, f"m_aw{port}_req").value),
                       int(getattr(dut, f"m_aw{port}_tag").value))
                want = (burst["addr"], burst["len"], burst["ctx"], burst["lane"], burst["tag"])
                assert got == want, f"port {port}: burst {got}, expected {want} in acceptance order"
                burst["issue"] = n
                self.written_beats[burst["ctx"]] += burst["len"] + 1
                self.bursts_open[port].append(burst)
                self.beats_expected[port].extend(burst["beats"])
                self.stats["burst_issued"] += 1
            if int(getattr(dut, f"m_w{port}_valid").value) and int(getattr(dut, f"m_w{port}_ready").value):
                assert self.beats_expected[port], f"port {port}: data beat with no burst issued"
                data, strb, last = self.beats_expected[port].popleft()
                got = (int(getattr(dut, f"m_w{port}_data").value), int(getattr(dut, f"m_w{port}_strb").value),
                       int(getattr(dut, f"m_w{port}_last").value))
                assert got == (data, strb, int(last)), f"port {port}: data beat out of place"
                if last:
                    self.bursts_open[port].popleft()
                self.stats["beats"] += 1

        # Beats taken from the write lanes
        for lane in range(NWR):
            if self.wd_beat[lane] is not None and (wd_ready >> lane) & 1:
                self.wd_beat[lane] = None
        self.cycle += 1

    def pending(self):
        return (self.reads_expected or any(self.bursts_expected) or any(self.beats_expected)
                or any(r is not None for r in self.rd) or any(b is not None for b in self.wr)
                or any(self.wd) or any(b is not None for b in self.wd_beat))


def set_config(dut, rate=0, depth=512, aging=512, floor=4096, port_mask=1, wr_rates=None, wr_depths=None):
    dut.cfg_rd_rate.value = pack([rate] * NCTX, 6)
    dut.cfg_wr_rate.value = pack(wr_rates or [rate] * NCTX, 6)
    dut.cfg_rd_depth.value = pack([depth] * NCTX, 16)
    dut.cfg_wr_depth.value = pack(wr_depths or [depth] * NCTX, 16)
    dut.cfg_port_mask.value = port_mask
    dut.cfg_bank_mask0.value = 2
    dut.cfg_bank_mask1.value = 4
    dut.cfg_aging.value = aging
    dut.cfg_debt_floor.value = floor


def quiet(dut):
    dut.ctx_kill.value = 0
    for name in ("s_rd_valid", "s_wr_valid", "s_wd_valid", "m_ar0_ready", "m_ar1_ready", "m_aw0_ready",
                 "m_aw1_ready", "m_w0_ready", "m_w1_ready"):
        getattr(dut, name).value = 0


def checker_failures(dut):
    return (int(dut.u_marb_checker.failures.value) + int(dut.u_port0.u_port_checker.failures.value)
            + int(dut.u_port1.u_port_checker.failures.value))


FAILURES_AT_START = [0]


async def start(dut, seed, **config):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    set_config(dut, **config)
    quiet(dut)
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut._log.info("seed %d", seed)
    FAILURES_AT_START[0] = checker_failures(dut)
    return random.Random(seed)


async def run(bench, cycles):
    for _ in range(cycles):
        await RisingEdge(bench.dut.clk)
        bench.drive()
        await ReadOnly()
        bench.sample()


async def run_with_floor(bench, floor):
    """Run one cycle in which DEBT_FLOOR takes a new value and return its number."""
    await RisingEdge(bench.dut.clk)
    bench.drive()
    bench.dut.cfg_debt_floor.value = floor
    await ReadOnly()
    cycle = bench.cycle
    bench.sample()
    return cycle


async def finish(bench, limit=3000):
    bench.traffic = False
    for _ in range(limit):
        if not bench.pending():
            break
        await run(bench, 1)
    assert not bench.pending(), "requests never issued"
    await run(bench, 4)
    dut = bench.dut
    assert int(dut.idle.value) == 0xFF, f"idle {int(dut.idle.value):#04x} after drain"
    dut._log.info("stats %s, longest wait %d", bench.stats, max(bench.waits or [0]))
    assert checker_failures(dut) == FAILURES_AT_START[0], "bound checker reported failures"


@cocotb.test()
async def test_random_traffic(dut):
    """Reads on five lanes and bursts on two, random tracker backpressure, unlimited buckets."""
    rng = await start(dut, 3)
    bench = Bench(dut, rng, read_rate=0.4, write_rate=0.05, ready_rate=0.7)
    await run(bench, 3000)
    await finish(bench)
    assert bench.stats["read_issued"] > 1000 and bench.stats["burst_issued"] > 50


@cocotb.test()
async def test_port_mask(dut):
    """Another port mask spreads requests by other address bits."""
    rng = await start(dut, 5, port_mask=0x0000_0006)
    bench = Bench(dut, rng, read_rate=0.5, write_rate=0.05, ready_rate=0.9)
    bench.port_mask = 6
    await run(bench, 1500)
    await finish(bench)


@cocotb.test()
async def test_aging(dut):
    """With a short aging bound and a saturated port, no read waits far past the bound."""
    rng = await start(dut, 7, aging=40)
    bench = Bench(dut, rng, read_rate=1.0, write_rate=0.02, ready_rate=0.6)
    await run(bench, 2500)
    await finish(bench)
    dut._log.info("longest read wait %d cycles", max(bench.waits))


@cocotb.test()
async def test_read_bucket(dut):
    """A rate of 4 beats per 16 cycles with no debt allowed holds a context near that rate."""
    rng = await start(dut, 9, rate=4, depth=64, floor=0)
    bench = Bench(dut, rng, read_rate=1.0, write_rate=0.0, ready_rate=1.0, ctxs=[2])
    await run(bench, 400)
    before = bench.issued_beats[2]
    debt_cycles = 0
    for _ in range(3200):
        await run(bench, 1)
        debt_cycles += (int(dut.rd_debt.value) >> 2) & 1
    rate = (bench.issued_beats[2] - before) / 3200 * 16
    dut._log.info("context 2 read %.2f beats per 16 cycles, in debt %d cycles", rate, debt_cycles)
    assert 3.5 <= rate <= 4.5, f"rate {rate:.2f} beats per 16 cycles"
    assert debt_cycles > 0
    await finish(bench)


@cocotb.test()
async def test_kill(dut):
    """Reads of a killed context are dropped, its bursts and their data still drain."""
    rng = await start(dut, 13)
    bench = Bench(dut, rng, read_rate=0.8, write_rate=0.1, ready_rate=0.3)
    await run(bench, 500)
    bench.kill = 0x21
    # Reads queued before the kill may be dropped, or issued once if already presented
    await run(bench, 1)
    for key in [k for k, r in bench.reads_expected.items() if (0x21 >> r["ctx"]) & 1]:
        bench.reads_optional[key] = bench.reads_expected.pop(key)
    await run(bench, 800)
    bench.kill = 0
    await finish(bench)
    assert bench.stats["dropped"] > 0


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic, no handshake in reset, a read accepted in the first cycle after."""
    rng = await start(dut, 17)
    bench = Bench(dut, rng, read_rate=0.6, write_rate=0.1, ready_rate=0.5)
    await run(bench, 400)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.s_rd_ready.value) == 0 and int(dut.s_wr_ready.value) == 0
        assert int(dut.m_ar0_valid.value) == 0 and int(dut.m_aw1_valid.value) == 0
    await RisingEdge(dut.clk)
    quiet(dut)
    dut.rst_n.value = 1
    bench = Bench(dut, rng, read_rate=1.0, write_rate=0.1, ready_rate=0.8)
    bench.drive()
    await ReadOnly()
    assert int(dut.s_rd_ready.value) == 0x1F, "reads refused in the first cycle after reset"
    bench.sample()
    await run(bench, 500)
    await finish(bench)


@cocotb.test()
async def test_write_bucket(dut):
    """A write rate of 8 beats per 16 cycles and a depth of 64 with no debt allowed hold context 5."""
    rate, depth, ctx = 8, 64, 5
    rates = [rate if c == ctx else 0 for c in range(NCTX)]
    depths = [depth if c == ctx else 512 for c in range(NCTX)]
    rng = await start(dut, 19, floor=0, wr_rates=rates, wr_depths=depths)
    bench = Bench(dut, rng, read_rate=0.0, write_rate=1.0, ready_rate=1.0, ctxs=[ctx])

    # Fill the bucket to its depth
    bench.traffic = False
    await run(bench, 200)
    assert int(dut.wr_debt.value) == 0, "a write bucket in debt before any write"

    # Spend the depth in one rush
    # A burst issued in the cycle the level crosses zero and those of the next two cycles on both
    # ports still go, because the charge and the hold each take a register stage.
    slack = 3 * NWR * 16
    bench.traffic = True
    await run(bench, 48)
    rush = bench.written_beats[ctx]
    refill = rate * 3
    dut._log.info("context %d wrote %d beats in its first 48 cycles", ctx, rush)
    assert depth <= rush <= depth + refill + slack, f"{rush} beats in 48 cycles from a full bucket"

    # Measure the steady rate
    window = 3200
    before = bench.written_beats[ctx]
    debt_cycles = 0
    for _ in range(window):
        await run(bench, 1)
        debt = int(dut.wr_debt.value)
        assert debt & ~(1 << ctx) == 0, f"wr_debt {debt:#04x} for an unlimited context"
        debt_cycles += (debt >> ctx) & 1
    written = bench.written_beats[ctx] - before
    expected = rate * window // 16
    dut._log.info("context %d wrote %.2f beats per 16 cycles, in debt %d cycles", ctx,
                  written / window * 16, debt_cycles)
    assert abs(written - expected) <= depth + slack + 16, f"{written} beats in {window} cycles, expected {expected}"
    assert debt_cycles > 0
    await finish(bench)


@cocotb.test()
async def test_aging_limit(dut):
    """A burst held past 65,535 cycles counts as aged under the largest AGING and passes its batch."""
    ctx, reader, floor = 6, 1, 5000
    rates = [1 if c == ctx else 0 for c in range(NCTX)]
    rng = await start(dut, 23, aging=0xFFFF, floor=floor, wr_rates=rates, wr_depths=[16] * NCTX)
    bench = Bench(dut, rng, read_rate=0.0, write_rate=1.0, ready_rate=1.0, ctxs=[ctx])

    # Run the write bucket deep into debt
    last_issue = 0
    while bench.cycle - last_issue < 100:
        assert bench.cycle < 10000, "context 6 never reached its debt floor"
        written = bench.written_beats[ctx]
        await run(bench, 1)
        if bench.written_beats[ctx] != written:
            last_issue = bench.cycle
    dut._log.info("context %d wrote %d beats and is held at cycle %d", ctx, bench.written_beats[ctx], bench.cycle)

    # Hold its bursts from now on
    bench.traffic = False
    await run_with_floor(bench, 0)
    await run(bench, 100)
    heads = {port: bench.bursts_expected[port][0] for port in range(2) if bench.bursts_expected[port]}
    assert heads, "no held burst at the head of a write queue"

    # Wait until every held head has aged past 65,535 cycles
    ready = max(burst["accept"] for burst in heads.values()) + 65536 + 20
    dut._log.info("waiting until cycle %d with bursts held on ports %s", ready, sorted(heads))
    await run(bench, ready - 100 - bench.cycle)
    bench.ctxs = [reader]
    bench.read_rate = 1.0
    bench.write_rate = 0.0
    bench.traffic = True
    await run(bench, ready - bench.cycle)
    assert all("issue" not in burst for burst in heads.values()), "a held burst issued"
    assert (int(dut.wr_debt.value) >> ctx) & 1, "context 6 left debt before the release"

    # Release the hold with reads queued on both ports
    pending = [sum(r["port"] == port for r in bench.reads_expected.values()) for port in range(2)]
    assert all(pending[port] >= 4 for port in heads), f"reads pending per port {pending}"
    release = await run_with_floor(bench, 0xFFFF)
    for _ in range(200):
        if all("issue" in burst for burst in heads.values()):
            break
        await run(bench, 1)
    for port, burst in heads.items():
        assert "issue" in burst, f"port {port}: aged burst not issued after the release"
        reads = sum(1 for cycle, p in bench.read_issues if p == port and release < cycle < burst["issue"])
        dut._log.info("port %d: burst aged %d cycles issued %d cycles after the release, %d reads before it",
                      port, release - burst["accept"], burst["issue"] - release, reads)
        # Allow one cycle for the hold flag, which is registered
        assert burst["issue"] - release <= 2 and reads <= 1, \
            f"port {port}: aged burst waited behind {reads} reads of its batch"
    await finish(bench)
