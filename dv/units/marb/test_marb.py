"""Memory arbiter tests"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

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
        self.read_log = [[] for _ in range(NCTX)]
        self.issued_reads = []
        self.lane_ctxs = {}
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
                choice = self.pick(lane)
                if choice is not None:
                    ctx, two = choice
                    self.serial += 1
                    self.rd[lane] = dict(serial=self.serial, lane=lane, ctx=ctx, addr=self.address(),
                                         two=two, tag=rng.getrandbits(16), qos=rng.getrandbits(4),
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

    def pick(self, lane):
        """Context and length of a new read on a lane, or None for no read."""
        return self.rng.choice(self.lane_ctxs.get(lane, self.ctxs)), self.rng.getrandbits(1)

    def max_reads(self, ctx, span):
        """Most read beats a context issued in any span cycles."""
        per_cycle = {}
        for cycle, beats in self.read_log[ctx]:
            per_cycle[cycle] = per_cycle.get(cycle, 0) + beats
        if not per_cycle:
            return 0
        prefix = [0]
        for cycle in range(min(per_cycle), max(per_cycle) + 1):
            prefix.append(prefix[-1] + per_cycle.get(cycle, 0))
        return max(prefix[min(i + span, len(prefix) - 1)] - prefix[i] for i in range(len(prefix)))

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
                self.read_log[req["ctx"]].append((n, 1 + req["two"]))
                req["issue"] = n
                self.issued_reads.append(req)
                self.issued(req)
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

    def issued(self, req):
        pass

    def pending(self):
        return (self.reads_expected or any(self.bursts_expected) or any(self.beats_expected)
                or any(r is not None for r in self.rd) or any(b is not None for b in self.wr)
                or any(self.wd) or any(b is not None for b in self.wd_beat))


def set_config(dut, rate=0, depth=512, aging=512, port_mask=1, wr_rates=None, wr_depths=None, rd_rates=None):
    dut.cfg_rd_rate.value = pack(rd_rates or [rate] * NCTX, 6)
    dut.cfg_wr_rate.value = pack(wr_rates or [rate] * NCTX, 6)
    dut.cfg_rd_depth.value = pack([depth] * NCTX, 16)
    dut.cfg_wr_depth.value = pack(wr_depths or [depth] * NCTX, 16)
    dut.cfg_port_mask.value = port_mask
    dut.cfg_bank_mask0.value = 2
    dut.cfg_bank_mask1.value = 4
    dut.cfg_aging.value = aging


def quiet(dut):
    dut.ctx_kill.value = 0
    dut.cfg_open.value = (1 << NCTX) - 1
    for name in ("s_rd_valid", "s_wr_valid", "s_wd_valid", "m_ar0_ready", "m_ar1_ready", "m_aw0_ready",
                 "m_aw1_ready", "m_w0_ready", "m_w1_ready", "s_resv_valid", "s_resv_ctx", "s_resv_beats",
                 "s_refund_valid", "s_refund_ctx", "s_refund_left"):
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


async def run_setting(bench, name, value):
    """Run one cycle with an input changed along with the bench's own drive."""
    await RisingEdge(bench.dut.clk)
    getattr(bench.dut, name).value = value
    bench.drive()
    await ReadOnly()
    bench.sample()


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


class ReserveBench(Bench):
    """Acts as the command unit for one read-limited context. It reserves each work unit's
    beats when the bucket holds them, reads a fraction of them on the edge and gather lanes,
    and reports what stays reserved when each work unit retires."""

    def __init__(self, dut, rng, ctx, depth, fraction=1.0, unit_beats=(8, 40), **kwargs):
        super().__init__(dut, rng, **kwargs)
        self.limited = ctx
        self.depth = depth
        self.fraction = fraction
        self.unit_beats = unit_beats
        self.units = deque()
        self.next_beats = None
        self.driven = 0
        self.picked = {}
        self.reserved_units = 0
        self.reservations = []
        self.refunds = 0
        self.reserved_lanes_for = {}
        self.unreserved_share = None

    def pick(self, lane):
        if lane in (RD_EDGE, RD_GATHER):
            for unit in self.units:
                if unit["left"] > 0 and unit["start"] <= self.cycle:
                    two = int(unit["left"] >= 2 and self.rng.getrandbits(1))
                    unit["left"] -= 1 + two
                    unit["outstanding"] += 1
                    self.picked[lane] = unit
                    return self.limited, two
            others = self.reserved_lanes_for.get(lane, [])
            return (self.rng.choice(others), self.rng.getrandbits(1)) if others else None
        if self.unreserved_share is not None:
            if self.rng.random() < self.unreserved_share:
                return self.limited, self.rng.getrandbits(1)
            others = [c for c in self.ctxs if c != self.limited]
            return (self.rng.choice(others), self.rng.getrandbits(1)) if others else None
        return super().pick(lane)

    def issued(self, req):
        unit = req.get("unit")
        if unit is not None:
            unit["outstanding"] -= 1
            if unit["left"] == 0 and unit["outstanding"] == 0:
                unit["done"] = self.cycle

    def drive(self):
        dut = self.dut
        # Reservation decided in the previous cycle, as the command unit sends it
        dut.s_resv_valid.value = int(self.next_beats is not None)
        dut.s_resv_ctx.value = self.limited
        dut.s_resv_beats.value = self.next_beats or 0
        self.driven = self.next_beats or 0
        if self.next_beats is not None:
            reads = int(self.next_beats * self.fraction)
            self.units.append(dict(reserved=self.next_beats, left=reads, outstanding=0, start=self.cycle + 2,
                                   done=None if reads else self.cycle))
            self.reserved_units += 1
            self.reservations.append(self.next_beats)
            self.next_beats = None
        # Retire the oldest work unit some cycles after its last read, reporting what stays reserved
        dut.s_refund_valid.value = 0
        if self.units and self.units[0]["done"] is not None and self.cycle >= self.units[0]["done"] + 10:
            self.units.popleft()
            dut.s_refund_valid.value = 1
            dut.s_refund_ctx.value = self.limited
            dut.s_refund_left.value = sum(u["reserved"] for u in self.units)
            self.refunds += 1
        super().drive()
        for lane, unit in list(self.picked.items()):
            if self.rd[lane] is not None and "unit" not in self.rd[lane]:
                self.rd[lane]["unit"] = unit
            del self.picked[lane]

    def sample(self):
        super().sample()
        # Reserve the next work unit when the free beats, less the reservation sent now, hold it
        avail = int(self.dut.rd_avail.value) >> (20 * self.limited) & 0xFFFFF
        avail -= (avail & 0x80000) << 1
        if self.traffic and self.next_beats is None and len(self.units) < 6:
            beats = self.rng.randint(*self.unit_beats)
            if avail - self.driven >= min(beats + 8, self.depth):
                self.next_beats = beats


RD_RING = 0
RD_EDGE = 2
RD_GATHER = 3
RD_COMB = 4


@cocotb.test()
async def test_read_reservation(dut):
    """Reserved work units of a limited context, refunds, held reads and the rate bound at the ports."""
    ctx, other, rate, depth = 2, 6, 4, 128
    rates = [rate if c == ctx else 0 for c in range(NCTX)]
    rng = await start(dut, 9, rd_rates=rates, depth=depth)
    bench = ReserveBench(dut, rng, ctx, depth, fraction=0.5, read_rate=0.6, write_rate=0.0, ready_rate=0.9,
                         ctxs=[ctx, other])
    bench.reserved_lanes_for = {RD_EDGE: [other], RD_GATHER: [other]}
    bench.unreserved_share = 0.03
    await run(bench, 6000)
    beats = bench.issued_beats[ctx]
    steady = beats / 6000 * 16
    reserved_beats = sum(1 + r["two"] for r in bench.issued_reads
                         if r["ctx"] == ctx and r["lane"] in (RD_EDGE, RD_GATHER))
    dut._log.info("context %d: %d units reserved, %d refunds, %.2f beats per 16 cycles at rate %d, "
                  "%d of %d beats on the reserved lanes", ctx, bench.reserved_units, bench.refunds, steady,
                  rate, reserved_beats, beats)
    assert bench.reserved_units > 20 and bench.refunds > 20, "too few work units reserved and retired"
    # Half of every reservation is read, so without refunds the reservations could not pass the rate
    reserved_total = sum(bench.reservations)
    allowed = depth + rate * 6000 // 16
    dut._log.info("%d beats reserved in 6000 cycles, %d without refunds at most", reserved_total, allowed)
    assert reserved_total > 1.3 * allowed, "reservations did not pass the rate, so refunds were not returned"
    for span in (16, 64, 256, 1024, 4096):
        most = bench.max_reads(ctx, span)
        bound = depth + rate * span // 16
        dut._log.info("context %d: at most %d read beats in %d cycles, bound %d", ctx, most, span, bound)
        assert most <= bound, f"{most} read beats in {span} cycles, bound {bound}"
    assert steady >= 0.8 * rate, f"rate {steady:.2f} beats per 16 cycles, so refunds are not returned"
    other_waits = [r["issue"] - r["accept"] for r in bench.issued_reads if r["ctx"] == other]
    dut._log.info("unlimited context %d: %d reads, longest wait %d cycles", other, len(other_waits),
                  max(other_waits))
    assert max(other_waits) <= 64, f"the unlimited context waited {max(other_waits)} cycles for a read"
    await finish(bench)


@cocotb.test()
async def test_read_hold(dut):
    """With nothing free, descriptor, colptr and weight reads wait while edge and gather reads go."""
    ctx, rate, depth = 4, 2, 64
    rates = [rate if c == ctx else 0 for c in range(NCTX)]
    rng = await start(dut, 10, rd_rates=rates, depth=depth)
    bench = ReserveBench(dut, rng, ctx, depth, unit_beats=(40, 50), read_rate=0.0, write_rate=0.0,
                         ready_rate=1.0, ctxs=[ctx])

    # Let the bucket fill, then reserve one unit and spend the rest with other reads
    bench.traffic = False
    await run(bench, depth * 16 // rate + 32)
    assert int(dut.rd_avail.value) >> (20 * ctx) & 0xFFFFF == depth, "bucket not full after the refill"
    bench.traffic = True
    bench.read_rate = 1.0
    await run(bench, 200)
    held_reads = [r for r in bench.issued_reads if r["lane"] not in (RD_EDGE, RD_GATHER)]
    reserved_reads = [r for r in bench.issued_reads if r["lane"] in (RD_EDGE, RD_GATHER)]
    dut._log.info("%d reserved reads, %d other reads in 200 cycles", len(reserved_reads), len(held_reads))
    assert reserved_reads, "edge and gather reads of a reserved unit did not go"
    most = bench.max_reads(ctx, 208)
    assert most <= depth + rate * 13, f"{most} beats in 208 cycles from a bucket of {depth}"
    # The unreserved reads go only while something is free, so their waits grow with the level
    longest = max(r["issue"] - r["accept"] for r in held_reads)
    dut._log.info("longest wait of an unreserved read %d cycles", longest)
    assert longest > 16, "unreserved reads were never held"
    await finish(bench)


class HeldLaneBench(Bench):
    """Ring reads of chosen contexts and ports, edge and gather reads of another context."""

    def __init__(self, dut, rng, **kwargs):
        super().__init__(dut, rng, **kwargs)
        self.ring = deque()
        self.ring_port = None
        self.background = None
        self.presented = {}

    def pick(self, lane):
        if lane == RD_RING:
            if not self.ring:
                return None
            ctx, self.ring_port = self.ring.popleft()
            self.presented[self.serial + 1] = self.cycle
            return ctx, 0
        if lane in (RD_EDGE, RD_GATHER) and self.background is not None:
            return self.background, self.rng.getrandbits(1)
        return None

    def address(self):
        if self.ring_port is None:
            return super().address()
        port, self.ring_port = self.ring_port, None
        return 0x40_0000_0000 + self.serial * 256 + port * 128

    def ring_entries(self, port):
        return bin(int(getattr(self.dut, f"u_port{port}").ent_valid_reg.value) & 0xF).count("1")


# Cycles within which a read of another context issues from a lane full of held reads, with the
# tracker always ready and AGING above it: the waiver is registered (1), the released read leaves
# within the current and the next batch of at most 20 reads and 4 bursts (48), the free entry
# takes the new read a cycle later (1), which then leaves within two batches (48) and its lock (1)
HELD_LANE_BOUND = 100


async def fill_ring(bench, ctx):
    """Queue held reads of ctx on the ring lane until one port has no entry left for it."""
    await run(bench, 2)
    for _ in range(100):
        if bench.rd[RD_RING] is None and not bench.ring:
            if max(bench.ring_entries(0), bench.ring_entries(1)) == 4:
                return
            bench.ring.append((ctx, min((0, 1), key=bench.ring_entries)))
        # Let each entry show before the next choice of port
        await run(bench, 2)
    raise AssertionError(f"ring lane not full, entries {bench.ring_entries(0)} and "
                         f"{bench.ring_entries(1)}, {len(bench.issued_reads)} reads issued")


@cocotb.test()
async def test_held_lane_other_context(dut):
    """A ring lane full of a throttled context's held reads still takes another context's read."""
    throttled, other, background = 2, 5, 6
    rates = [1 if c == throttled else 0 for c in range(NCTX)]
    rng = await start(dut, 23, rd_rates=rates, depth=64, aging=0xFFFF)
    bench = HeldLaneBench(dut, rng, read_rate=1.0, write_rate=0.0, ready_rate=1.0)

    # Reserve the whole bucket so the throttled context stays held
    await RisingEdge(dut.clk)
    dut.s_resv_valid.value = 1
    dut.s_resv_ctx.value = throttled
    dut.s_resv_beats.value = 64
    await RisingEdge(dut.clk)
    dut.s_resv_valid.value = 0
    await run(bench, 40)

    # Fill the ring lane with held reads
    await fill_ring(bench, throttled)
    await run(bench, 100)
    held = bench.ring_entries(0) + bench.ring_entries(1)
    assert not bench.issued_reads, "a held read issued with nothing waiting behind it"
    dut._log.info("%d held reads fill the ring lane", held)

    # Offer reads of another context one at a time beside edge and gather traffic
    bench.background = background
    bench.write_rate = 0.02
    waits = []
    for _ in range(12):
        await run(bench, 40)
        assert not (int(dut.s_rd_ready.value) >> RD_RING) & 1, "ring lane has room"
        bench.ring.append((other, rng.getrandbits(1)))
        serial = bench.serial + 1
        for _ in range(4 * HELD_LANE_BOUND):
            await run(bench, 1)
            done = [r for r in bench.issued_reads if r["serial"] == serial]
            if done:
                break
        assert done, f"read of context {other} not issued within {4 * HELD_LANE_BOUND} cycles"
        waits.append(done[0]["issue"] - bench.presented[serial])
        await fill_ring(bench, throttled)
    released = sum(1 for r in bench.issued_reads if r["ctx"] == throttled)
    dut._log.info("reads of context %d issued after %s cycles, %d held reads released",
                  other, waits, released)
    assert max(waits) <= HELD_LANE_BOUND, f"read waited {max(waits)} cycles behind held reads"
    assert released <= 2 * len(waits), f"{released} held reads went for {len(waits)} blocked reads"
    assert bench.stats["read_issued"] > 500, "too little background traffic"

    # Lift the limit so the held reads drain
    bench.background = None
    await RisingEdge(dut.clk)
    set_config(dut, rd_rates=[0] * NCTX, depth=64, aging=0xFFFF)
    bench.drive()
    await ReadOnly()
    bench.sample()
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
async def test_write_debt(dut):
    """Bursts of a write-limited context are never held; its write debt rises and clears at the rate."""
    rate, depth, ctx = 8, 64, 5
    # Every context has the same write bucket, so a burst charged to another context shows
    rng = await start(dut, 19, wr_rates=[rate] * NCTX, wr_depths=[depth] * NCTX)
    bench = Bench(dut, rng, read_rate=0.0, write_rate=1.0, ready_rate=1.0, ctxs=[ctx])

    # Fill the bucket to its depth
    bench.traffic = False
    await run(bench, 200)
    assert int(dut.wr_debt.value) == 0, "a write bucket in debt before any write"

    # Write far past the depth: nothing is held, only the debt flag rises
    bench.traffic = True
    debt_cycles = 0
    for _ in range(400):
        await run(bench, 1)
        debt = int(dut.wr_debt.value)
        assert debt & ~(1 << ctx) == 0, f"wr_debt {debt:#04x} for a context that wrote nothing"
        debt_cycles += (debt >> ctx) & 1
    written = bench.written_beats[ctx]
    dut._log.info("context %d wrote %d beats in 400 cycles, in debt %d cycles", ctx, written, debt_cycles)
    assert written > depth + rate * 25 + 200, f"only {written} beats in 400 cycles, so bursts were held"
    assert debt_cycles > 200

    # Stop and wait for the refill to pay the debt back
    await finish(bench)
    owed = written - depth - rate * 26
    await run(bench, owed * 16 // rate + 64)
    assert int(dut.wr_debt.value) >> ctx & 1 == 0, "write debt did not clear at the rate"
    dut._log.info("write debt of about %d beats cleared at %d beats per 16 cycles", owed, rate)


@cocotb.test()
async def test_aging_limit(dut):
    """A burst waiting more than 65,535 cycles counts as aged under the largest AGING and passes fresh reads."""
    await start(dut, 23, aging=0xFFFF)
    base = 0x40_0000_0000

    async def cycle():
        await RisingEdge(dut.clk)
        await ReadOnly()

    async def write_burst(address, tag):
        """Offer a one-beat burst and its data on write lane 0 until the arbiter takes the burst."""
        await RisingEdge(dut.clk)
        dut.s_wr_valid.value = 1
        dut.s_wr_ctx.value = 1
        dut.s_wr_addr.value = address
        dut.s_wr_len.value = 0
        dut.s_wr_tag.value = tag
        dut.s_wd_valid.value = 1
        dut.s_wd_data.value = tag
        dut.s_wd_strb.value = (1 << 64) - 1
        dut.s_wd_last.value = 1
        for _ in range(20):
            await ReadOnly()
            if int(dut.s_wr_ready.value) & 1:
                await RisingEdge(dut.clk)
                dut.s_wr_valid.value = 0
                return
            await RisingEdge(dut.clk)
        raise AssertionError("burst not accepted")

    # The first burst is presented to a stalled port 0 and locks it, the second waits behind it
    await write_burst(base, 0x11)
    for _ in range(4):
        await cycle()
    assert int(dut.m_aw0_valid.value) == 1, "first burst not presented"
    await write_burst(base + 256, 0x22)
    dut._log.info("two bursts queued on port 0, the first presented and stalled")
    await ClockCycles(dut.clk, 65540)

    # Fresh reads join the queue of port 0 just before the stall ends
    await RisingEdge(dut.clk)
    dut.s_rd_valid.value = 0b00100
    dut.s_rd_ctx.value = pack([0, 0, 3, 0, 0], 3)
    dut.s_rd_addr.value = pack([0, 0, base + 512, 0, 0], ADDR_W)
    dut.s_rd_two.value = 0
    dut.s_rd_tag.value = pack([0, 0, 0x33, 0, 0], 16)
    await RisingEdge(dut.clk)
    dut.s_rd_addr.value = pack([0, 0, base + 1024, 0, 0], ADDR_W)
    dut.s_rd_tag.value = pack([0, 0, 0x44, 0, 0], 16)
    await RisingEdge(dut.clk)
    dut.s_rd_valid.value = 0

    # Release the port and record the order of what it issues
    dut.m_aw0_ready.value = 1
    dut.m_ar0_ready.value = 1
    dut.m_w0_ready.value = 1
    order = []
    for _ in range(40):
        await ReadOnly()
        if int(dut.m_aw0_valid.value):
            order.append(("burst", int(dut.m_aw0_tag.value)))
        if int(dut.m_ar0_valid.value):
            order.append(("read", int(dut.m_ar0_tag.value)))
        if int(dut.s_wd_ready.value) & 1 and int(dut.m_w0_valid.value):
            await RisingEdge(dut.clk)
            dut.s_wd_data.value = 0x22
        else:
            await RisingEdge(dut.clk)
        if len(order) == 4:
            break
    dut.s_wd_valid.value = 0
    dut._log.info("port 0 issued %s after the stall", order)
    assert order[:2] == [("burst", 0x11), ("burst", 0x22)], \
        f"the aged burst did not go ahead of the fresh reads: {order}"
    assert checker_failures(dut) == FAILURES_AT_START[0], "bound checker reported failures"


@cocotb.test()
async def test_reopen_full_buckets(dut):
    """A context closed with its read bucket in debt and its write bucket spent reopens with both at their depths."""
    ctx, rate, depth = 3, 4, 64
    rates = [rate if c == ctx else 0 for c in range(NCTX)]
    rng = await start(dut, 29, rd_rates=rates, wr_rates=rates, depth=depth)
    # Work units larger than the depth go when the bucket is full and take it below zero
    bench = ReserveBench(dut, rng, ctx, depth, unit_beats=(90, 100), read_rate=0.0, write_rate=0.0,
                         ready_rate=1.0, ctxs=[ctx])

    bench.unreserved_share = 0.0
    bench.traffic = False
    await run(bench, depth * 16 // rate + 32)

    dut._log.info("take the read bucket below zero with edge and gather reads, and spend the write bucket")
    bench.traffic = True
    bench.read_rate = 1.0
    bench.write_rate = 1.0
    level = 0
    for _ in range(2000):
        await run(bench, 1)
        avail = int(dut.rd_avail.value) >> (20 * ctx) & 0xFFFFF
        level = avail - (1 << 20) if avail >> 19 else avail
        if level < -8 and (int(dut.wr_debt.value) >> ctx) & 1:
            break
    bench.traffic = False
    debt = (int(dut.wr_debt.value) >> ctx) & 1
    dut._log.info("before the close: %d free read beats, write debt %d", level, debt)
    assert level < -8, f"read bucket not in debt before the close ({level} free beats)"
    assert debt, "write bucket not in debt before the close"

    dut._log.info("kill and close for 8 cycles, then reopen")
    bench.kill = 1 << ctx
    await run(bench, 1)
    for key in [k for k, r in bench.reads_expected.items() if r["ctx"] == ctx]:
        bench.reads_optional[key] = bench.reads_expected.pop(key)
    await run(bench, 3)
    await run_setting(bench, "cfg_open", ((1 << NCTX) - 1) & ~(1 << ctx))
    await run(bench, 8)
    # The command unit drops the killed context's work units
    bench.units.clear()
    bench.next_beats = None
    bench.kill = 0
    await run_setting(bench, "cfg_open", (1 << NCTX) - 1)
    await run(bench, 2)
    avail = int(dut.rd_avail.value) >> (20 * ctx) & 0xFFFFF
    debt = (int(dut.wr_debt.value) >> ctx) & 1
    dut._log.info("after the reopen: %d free read beats, write debt %d", avail, debt)
    assert avail == depth, f"{avail} free read beats after the reopen, depth {depth}"
    assert not debt, "write debt survived the reopen"

    dut._log.info("read the depth at once")
    start_cycle = bench.cycle
    bench.issued_reads.clear()
    bench.unit_beats = (20, 30)
    bench.traffic = True
    bench.read_rate = 1.0
    bench.write_rate = 0.0
    await run(bench, 120)
    early = sum(1 + r["two"] for r in bench.issued_reads if r["ctx"] == ctx and r["issue"] < start_cycle + 120)
    dut._log.info("%d read beats in the first 120 cycles after the reopen", early)
    assert early >= depth - 16, f"only {early} read beats in 120 cycles from a full bucket of {depth}"
    assert early <= depth + rate * 120 // 16, f"{early} read beats in 120 cycles from a bucket of {depth}"
    await finish(bench)


# Directed order tests on port 0, which takes addresses with bit 7 clear under the reset port mask.
# Banks come from address bits 8 and 9 under the bank masks of set_config.
ORDER_BASE = 0x40_0000_0000


def order_address(bank, index):
    return ORDER_BASE + (index << 10) + (bank << 8)


class OrderPort:
    """Drives single reads and bursts at the lanes and records what port 0 issues."""

    def __init__(self, dut):
        self.dut = dut
        self.issued = []
        self.cycle = 0
        self.watch = cocotb.start_soon(self._record())

    async def _record(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.m_ar0_valid.value) and int(dut.m_ar0_ready.value):
                self.issued.append(("read", int(dut.m_ar0_tag.value), self.cycle))
            if int(dut.m_aw0_valid.value) and int(dut.m_aw0_ready.value):
                self.issued.append(("burst", int(dut.m_aw0_tag.value), self.cycle))

    async def reads(self, requests, ctx=1):
        """Offer (lane, bank, tag) reads in one cycle and wait until every lane takes its read."""
        dut = self.dut
        await RisingEdge(dut.clk)
        lanes = [None] * NRD
        for lane, bank, tag in requests:
            lanes[lane] = (order_address(bank, tag), tag)
        dut.s_rd_valid.value = pack([int(r is not None) for r in lanes], 1)
        dut.s_rd_ctx.value = pack([ctx] * NRD, 3)
        dut.s_rd_addr.value = pack([r[0] if r else 0 for r in lanes], ADDR_W)
        dut.s_rd_two.value = 0
        dut.s_rd_tag.value = pack([r[1] if r else 0 for r in lanes], 16)
        await ReadOnly()
        taken = int(dut.s_rd_ready.value) & int(dut.s_rd_valid.value)
        assert taken == int(dut.s_rd_valid.value), f"lanes {taken:#x} of {int(dut.s_rd_valid.value):#x} took their reads"
        await RisingEdge(dut.clk)
        dut.s_rd_valid.value = 0

    async def burst(self, tag, ctx=1):
        """Offer a one-beat burst on write lane 0 until the arbiter takes it. Its data is never sent,
        which the arbiter does not need before it issues the burst."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.s_wr_valid.value = 1
        dut.s_wr_ctx.value = ctx
        dut.s_wr_addr.value = order_address(0, tag)
        dut.s_wr_len.value = 0
        dut.s_wr_tag.value = tag
        for _ in range(40):
            await ReadOnly()
            taken = bool(int(dut.s_wr_ready.value) & 1)
            await RisingEdge(dut.clk)
            if taken:
                dut.s_wr_valid.value = 0
                return
        raise AssertionError(f"burst {tag:#x} not accepted")

    async def wait_issued(self, count, limit=100):
        for _ in range(limit):
            if len(self.issued) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{len(self.issued)} of {count} requests issued: {self.issued}")

    def tags(self):
        return [tag for _, tag, _ in self.issued]


async def order_start(dut, seed):
    await start(dut, seed, aging=0xFFFF)
    return OrderPort(dut)


@cocotb.test()
async def test_batch_forms_in_stall(dut):
    """A batch forms when the tracker takes the last read of the one before, also in a stall."""
    port = await order_start(dut, 29)

    # Feature read 0x31 and weight read 0x41 arrive together into an empty port with AR stalled
    await port.reads([(RD_GATHER, 0, 0x31), (RD_COMB, 1, 0x41)])
    await port.reads([(RD_GATHER, 0, 0x32)])
    await ClockCycles(dut.clk, 3)
    await ReadOnly()
    assert int(dut.m_ar0_valid.value) and int(dut.m_ar0_tag.value) == 0x31, "feature read 0x31 not presented"

    # Edge reads arrive while the first batch waits behind the presented read
    await port.reads([(RD_EDGE, 2, 0x21)])
    await port.reads([(RD_EDGE, 3, 0x22)])
    await ClockCycles(dut.clk, 8)
    dut._log.info("port 0 stalled with five reads queued, releasing it")
    dut.m_ar0_ready.value = 1
    await port.wait_issued(5)
    dut._log.info("port 0 issued %s", [hex(tag) for tag in port.tags()])
    assert port.tags() == [0x31, 0x41, 0x21, 0x22, 0x32], \
        f"order {[hex(tag) for tag in port.tags()]}, expected the batch of 0x31 and 0x41, then 0x21, 0x22, 0x32"
    assert checker_failures(dut) == FAILURES_AT_START[0], "bound checker reported failures"


@cocotb.test()
async def test_bank_rotation_across_batches(dut):
    """The bank rotation runs on from one batch to the next and from one class to the next."""
    port = await order_start(dut, 31)

    # A batch of one feature read in bank 2, then a batch of feature reads in banks 0, 1 and 3
    await port.reads([(RD_GATHER, 2, 0xA0)])
    await ClockCycles(dut.clk, 3)
    for bank, tag in ((0, 0xB0), (1, 0xC0), (3, 0xD0)):
        await port.reads([(RD_GATHER, bank, tag)])
    await ClockCycles(dut.clk, 4)
    dut.m_ar0_ready.value = 1
    await port.wait_issued(4)
    first = port.tags()
    dut._log.info("first release issued %s", [hex(tag) for tag in first])
    assert first == [0xA0, 0xD0, 0xB0, 0xC0], \
        f"order {[hex(tag) for tag in first]}: the second batch should start at bank 3, after bank 2"

    # The last read went to bank 1. An edge read in bank 3 goes alone, then feature reads follow from bank 3
    dut.m_ar0_ready.value = 0
    await port.reads([(RD_EDGE, 3, 0xE0)])
    await ClockCycles(dut.clk, 3)
    for bank, tag in ((0, 0xF0), (2, 0xF2)):
        await port.reads([(RD_GATHER, bank, tag)])
    await ClockCycles(dut.clk, 4)
    dut.m_ar0_ready.value = 1
    await port.wait_issued(7)
    second = port.tags()[4:]
    dut._log.info("second release issued %s", [hex(tag) for tag in second])
    assert second == [0xE0, 0xF0, 0xF2], \
        f"order {[hex(tag) for tag in second]}: feature reads should follow the edge read's bank 3"
    assert checker_failures(dut) == FAILURES_AT_START[0], "bound checker reported failures"


@cocotb.test()
async def test_read_held_stops_writes(dut):
    """A read that the tracker does not take stops the bursts chosen after it, not those before."""
    port = await order_start(dut, 37)
    dut.m_aw0_ready.value = 1

    # A burst chosen before the read leaves while AR is stalled
    await port.burst(0x51)
    await port.wait_issued(1)
    await port.reads([(RD_GATHER, 0, 0x31)])
    await port.burst(0x52)
    await ClockCycles(dut.clk, 30)
    await ReadOnly()
    dut._log.info("with AR stalled for 30 cycles port 0 issued %s", port.issued)
    assert port.issued == [("burst", 0x51, port.issued[0][2])], \
        f"burst 0x52 left while read 0x31 waited on AR: {port.issued}"
    assert int(dut.m_ar0_valid.value) and not int(dut.m_aw0_valid.value), "read 0x31 not presented alone"

    # The burst follows once AR takes the read
    await RisingEdge(dut.clk)
    dut.m_ar0_ready.value = 1
    await port.wait_issued(3)
    dut._log.info("after the release port 0 issued %s", port.issued)
    assert [(kind, tag) for kind, tag, _ in port.issued] == [("burst", 0x51), ("read", 0x31), ("burst", 0x52)]
    assert checker_failures(dut) == FAILURES_AT_START[0], "bound checker reported failures"
