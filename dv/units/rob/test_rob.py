"""Read and write tracker tests"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NCTX = 8
NREQ = 5
NWREQ = 2
IDS = 32
SLOTS = 128
OKAY, SLVERR, DECERR = 0, 2, 3
WR_HOST = 1
FAULT_RD_ERR = 0x0C
FAULT_WR_ERR = 0x0D
ADDR_MASK = (1 << 48) - 1

# Latency of each path through the tracker, in cycles
RSP_DELAY = 2
WB_DELAY = 1
# Every pending fault leaves within one cycle per context plus the output register
FAULT_BOUND = NCTX + 3


class Read:
    def __init__(self, serial, rng, ctx):
        self.serial = serial
        self.ctx = ctx
        self.req = rng.randrange(NREQ)
        self.tag = rng.getrandbits(16)
        self.two = rng.random() < 0.6
        self.addr = (0x10_0000_0000 + serial * 128) & ADDR_MASK
        self.qos = rng.getrandbits(4)
        self.stream = rng.getrandbits(16)
        self.accept = None
        self.first_kill = None
        self.done = None
        self.arid = None

    def beats(self):
        return 2 if self.two else 1


class Write:
    def __init__(self, serial, rng, ctx):
        self.serial = serial
        self.ctx = ctx
        self.req = rng.randrange(NWREQ)
        self.tag = rng.getrandbits(16)
        self.len = rng.randrange(16)
        self.addr = (0x20_0000_0000 + serial * 1024) & ADDR_MASK
        self.qos = rng.getrandbits(4)
        self.stream = rng.getrandbits(16)
        self.beats = [(rng.getrandbits(512), rng.getrandbits(64)) for _ in range(self.len + 1)]
        self.accept = None
        self.done = None
        self.dropped = False


class Memory:
    """AXI slave: reads of one ID return in order, beats of different IDs interleave."""

    def __init__(self, rng, latency, ready_rate=1.0, gap_rate=0.0, err_rate=0.0):
        self.rng = rng
        self.latency = latency
        self.ready_rate = ready_rate
        self.gap_rate = gap_rate
        self.err_rate = err_rate
        self.reads = {}
        self.beat = None
        self.aw = deque()
        self.w_bursts = deque()
        self.w_current = []
        self.b_queue = deque()
        self.b = None

    def delay(self):
        low, high = self.latency
        return self.rng.randint(low, high)

    def take_ar(self, cycle, arid, read):
        self.reads.setdefault(arid, deque()).append([cycle + self.delay(), read, 0])

    def next_beat(self, cycle):
        """Pick the beat shown in this cycle, holding one not yet taken."""
        if self.beat is not None:
            return self.beat
        ready = [i for i, q in self.reads.items() if q and q[0][0] <= cycle]
        if not ready or self.rng.random() < self.gap_rate:
            return None
        arid = self.rng.choice(ready)
        entry = self.reads[arid][0]
        read, index = entry[1], entry[2]
        resp = OKAY
        if self.rng.random() < self.err_rate:
            resp = self.rng.choice([SLVERR, DECERR])
        last = index == read.beats() - 1
        self.beat = (arid, read, index, self.rng.getrandbits(512), resp, last)
        return self.beat

    def beat_taken(self):
        arid, read, index, _, _, last = self.beat
        entry = self.reads[arid][0]
        entry[2] += 1
        if last:
            self.reads[arid].popleft()
        self.beat = None

    def take_aw(self, cycle, awid, write):
        self.aw.append((cycle, awid, write))
        self.pair(cycle)

    def take_w(self, cycle, data, strb, last):
        self.w_current.append((data, strb, last))
        if last:
            self.w_bursts.append((cycle, self.w_current))
            self.w_current = []
        self.pair(cycle)

    def pair(self, cycle):
        # A write answers once its address and its last beat are both in
        while self.aw and self.w_bursts:
            _, awid, write = self.aw.popleft()
            _, beats = self.w_bursts.popleft()
            assert len(beats) == write.len + 1, f"write {write.serial}: {len(beats)} beats for awlen {write.len}"
            resp = OKAY
            if self.rng.random() < self.err_rate:
                resp = self.rng.choice([SLVERR, DECERR])
            self.b_queue.append([cycle + self.delay(), awid, write, resp])

    def next_b(self, cycle):
        if self.b is not None:
            return self.b
        if self.b_queue and self.b_queue[0][0] <= cycle and self.rng.random() >= self.gap_rate:
            self.b = self.b_queue[0]
        return self.b

    def b_taken(self):
        self.b_queue.popleft()
        self.b = None

    def busy(self):
        return any(self.reads.values()) or self.aw or self.w_bursts or self.b_queue or self.w_current


class Bench:
    def __init__(self, dut, rng, memory, read_rate=0.5, write_rate=0.05, kill_rate=0.0,
                 two_rate=0.6, ctx_mask=0xFF):
        self.dut = dut
        self.rng = rng
        self.mem = memory
        self.read_rate = read_rate
        self.write_rate = write_rate
        self.kill_rate = kill_rate
        self.two_rate = two_rate
        self.ctxs = [c for c in range(NCTX) if (ctx_mask >> c) & 1]
        self.cycle = 0
        self.serial = 0
        self.kill = 0
        self.kill_prev = 0
        self.ar = None
        self.aw = None
        self.w_queue = deque()
        self.w_beat = None
        self.ar_expect = deque()
        self.aw_expect = deque()
        self.w_expect = deque()
        self.b_expect = deque()
        self.burst_ctx = deque()
        self.rsp_due = deque()
        self.wb_due = deque()
        self.live_reads = []
        self.live_writes = []
        self.outstanding = 0
        self.error_events = {c: [] for c in range(NCTX)}
        self.events_at = {}
        self.pending = {}
        self.faults = {c: [] for c in range(NCTX)}
        self.stats = {"reads": 0, "dropped_reads": 0, "beats": 0, "routed": 0, "writes": 0,
                      "b": 0, "ar": 0, "faults": 0, "killed_beats": 0, "dropped_records": 0,
                      "kept_records": 0}
        self.traffic = True

    # Stimulus
    def new_read(self):
        ctx = self.rng.choice(self.ctxs)
        read = Read(self.serial, self.rng, ctx)
        read.two = self.rng.random() < self.two_rate
        self.serial += 1
        return read

    def new_write(self):
        ctx = self.rng.choice(self.ctxs)
        write = Write(self.serial, self.rng, ctx)
        self.serial += 1
        for index, (data, strb) in enumerate(write.beats):
            self.w_queue.append((write, data, strb, index == write.len))
        return write

    def drive(self):
        dut = self.dut
        rng = self.rng

        # Toggle kills
        if self.kill_rate and rng.random() < self.kill_rate:
            self.kill ^= 1 << rng.choice(self.ctxs)
        dut.ctx_kill.value = self.kill

        # Offer a read
        if self.ar is None and self.traffic and rng.random() < self.read_rate:
            self.ar = self.new_read()
        ar = self.ar
        dut.s_ar_valid.value = int(ar is not None)
        if ar is not None:
            dut.s_ar_addr.value = ar.addr
            dut.s_ar_two.value = int(ar.two)
            dut.s_ar_ctx.value = ar.ctx
            dut.s_ar_req.value = ar.req
            dut.s_ar_tag.value = ar.tag
            dut.s_ar_qos.value = ar.qos
            dut.s_ar_stream.value = ar.stream

        # Offer a burst, its beats may be shown ahead of it
        if self.aw is None and self.traffic and rng.random() < self.write_rate:
            self.aw = self.new_write()
        aw = self.aw
        dut.s_aw_valid.value = int(aw is not None)
        if aw is not None:
            dut.s_aw_addr.value = aw.addr
            dut.s_aw_len.value = aw.len
            dut.s_aw_ctx.value = aw.ctx
            dut.s_aw_req.value = aw.req
            dut.s_aw_tag.value = aw.tag
            dut.s_aw_qos.value = aw.qos
            dut.s_aw_stream.value = aw.stream
        if self.w_beat is None and self.w_queue and rng.random() < 0.8:
            self.w_beat = self.w_queue.popleft()
        dut.s_w_valid.value = int(self.w_beat is not None)
        if self.w_beat is not None:
            _, data, strb, last = self.w_beat
            dut.s_w_data.value = data
            dut.s_w_strb.value = strb
            dut.s_w_last.value = int(last)

        # Memory side
        dut.m_axi_arready.value = int(rng.random() < self.mem.ready_rate)
        dut.m_axi_awready.value = int(rng.random() < self.mem.ready_rate)
        dut.m_axi_wready.value = int(rng.random() < self.mem.ready_rate)
        beat = self.mem.next_beat(self.cycle)
        dut.m_axi_rvalid.value = int(beat is not None)
        if beat is not None:
            arid, _, _, data, resp, last = beat
            dut.m_axi_rid.value = arid
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = int(last)
        b = self.mem.next_b(self.cycle)
        dut.m_axi_bvalid.value = int(b is not None)
        if b is not None:
            dut.m_axi_bid.value = b[1]
            dut.m_axi_bresp.value = b[3]

    # Checks, at ReadOnly of the current cycle
    def sample(self):
        dut = self.dut
        n = self.cycle
        kill = self.kill

        # Mark reads whose context is killed while outstanding
        if kill:
            for read in self.live_reads:
                if read.first_kill is None and n > read.accept and (kill >> read.ctx) & 1:
                    read.first_kill = n

        # Read request
        if self.ar is not None and int(dut.s_ar_ready.value):
            read = self.ar
            read.accept = n
            self.ar = None
            self.stats["reads"] += 1
            if (kill >> read.ctx) & 1:
                self.stats["dropped_reads"] += 1
            else:
                self.ar_expect.append(read)
                self.live_reads.append(read)
                self.outstanding += 1
                assert self.outstanding <= SLOTS, "more reads accepted than slots"

        # Address issued on the port
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            assert self.ar_expect, "AR with no accepted read"
            read = self.ar_expect.popleft()
            got = (int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value), int(dut.m_axi_arsize.value),
                   int(dut.m_axi_arburst.value), int(dut.m_axi_arcache.value), int(dut.m_axi_arprot.value),
                   int(dut.m_axi_arqos.value), int(dut.m_axi_aruser.value))
            want = (read.addr, int(read.two), 6, 1, 3, 0, read.qos, read.stream)
            assert got == want, f"read {read.serial}: AR {got}, expected {want}"
            read.arid = int(dut.m_axi_arid.value)
            self.mem.take_ar(n, read.arid, read)
            self.stats["ar"] += 1

        # Returning beat
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
            arid, read, index, data, resp, last = self.mem.beat
            self.mem.beat_taken()
            self.rsp_due.append((n + RSP_DELAY, read, index, data, resp))
            self.stats["beats"] += 1
            if last:
                read.done = n
                self.live_reads.remove(read)
                self.outstanding -= 1

        # Routed beat
        expect = None
        if self.rsp_due and self.rsp_due[0][0] == n:
            expect = self.rsp_due.popleft()
        valid = int(dut.m_rsp_valid.value)
        if expect is None:
            assert not valid, "m_rsp beat with no port beat behind it"
        else:
            _, read, index, data, resp, = expect
            dropped = read.first_kill is not None and read.first_kill <= n - RSP_DELAY + 1
            dropped = dropped or bool((self.kill_prev >> read.ctx) & 1)
            if dropped:
                assert not valid, f"read {read.serial} beat {index}: killed context {read.ctx} routed"
                self.stats["killed_beats"] += 1
            else:
                assert valid, f"read {read.serial} beat {index}: lost"
                got = (int(dut.m_rsp_req.value), int(dut.m_rsp_ctx.value), int(dut.m_rsp_tag.value),
                       int(dut.m_rsp_beat.value), int(dut.m_rsp_err.value))
                want = (read.req, read.ctx, read.tag, index, int(resp >= SLVERR))
                assert got == want, f"read {read.serial} beat {index}: routed {got}, expected {want}"
                assert int(dut.m_rsp_data.value) == data, f"read {read.serial} beat {index}: data differs"
                self.stats["routed"] += 1
                if resp >= SLVERR:
                    self.add_error(read.ctx, (n, 0, FAULT_RD_ERR, read.addr))

        # Burst request. A completion record of a killed context is dropped whole, and one taken
        # before the kill keeps its strobes.
        if self.aw is not None and int(dut.s_aw_ready.value):
            write = self.aw
            write.accept = n
            self.aw = None
            write.dropped = write.req == WR_HOST and bool((kill >> write.ctx) & 1)
            if write.dropped:
                self.stats["dropped_records"] += 1
            else:
                self.aw_expect.append(write)
                self.b_expect.append(write)
            self.burst_ctx.append(write)
            self.live_writes.append(write)
            self.stats["writes"] += 1

        # Data beat accepted
        if self.w_beat is not None and int(dut.s_w_ready.value):
            write, data, strb, last = self.w_beat
            assert self.burst_ctx and self.burst_ctx[0] is write, "beat accepted ahead of its burst"
            if (kill >> write.ctx) & 1 and write.req == WR_HOST and not write.dropped and last:
                self.stats["kept_records"] += 1
            if (kill >> write.ctx) & 1 and write.req != WR_HOST:
                strb = 0
            if not write.dropped:
                self.w_expect.append((write, data, strb, last))
            elif last:
                self.live_writes.remove(write)
            if last:
                self.burst_ctx.popleft()
            self.w_beat = None

        # Burst on the port
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            assert self.aw_expect, "AW with no accepted burst"
            write = self.aw_expect.popleft()
            got = (int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value), int(dut.m_axi_awsize.value),
                   int(dut.m_axi_awburst.value), int(dut.m_axi_awcache.value), int(dut.m_axi_awprot.value),
                   int(dut.m_axi_awqos.value), int(dut.m_axi_awuser.value))
            want = (write.addr, write.len, 6, 1, 3, 0, write.qos, write.stream)
            assert got == want, f"write {write.serial}: AW {got}, expected {want}"
            self.mem.take_aw(n, int(dut.m_axi_awid.value), write)
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            assert self.w_expect, "W beat with none accepted"
            write, data, strb, last = self.w_expect.popleft()
            got = (int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value), int(dut.m_axi_wlast.value))
            assert got == (data, strb, int(last)), f"write {write.serial}: W beat differs"
            self.mem.take_w(n, data, strb, last)

        # Write response
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            _, bid, write, resp = self.mem.b
            self.mem.b_taken()
            assert self.b_expect and self.b_expect[0] is write, "B out of order"
            self.b_expect.popleft()
            self.wb_due.append((n + WB_DELAY, write, resp, (kill >> write.ctx) & 1))
            write.done = n
            self.live_writes.remove(write)
            self.stats["b"] += 1
        expect = None
        if self.wb_due and self.wb_due[0][0] == n:
            expect = self.wb_due.popleft()
        valid = int(dut.m_wb_valid.value)
        if expect is None:
            assert not valid, "m_wb with no B behind it"
        else:
            _, write, resp, killed = expect
            assert valid, f"write {write.serial}: response lost"
            got = (int(dut.m_wb_req.value), int(dut.m_wb_ctx.value), int(dut.m_wb_tag.value), int(dut.m_wb_err.value))
            want = (write.req, write.ctx, write.tag, int(resp >= SLVERR))
            assert got == want, f"write {write.serial}: response {got}, expected {want}"
            if resp >= SLVERR and not killed:
                self.add_error(write.ctx, (n - WB_DELAY, 1, FAULT_WR_ERR, write.addr))

        # Fault port: one fault held per context, later errors of that context dropped until it leaves
        for cycle, _, code, addr, ctx in sorted(self.events_at.pop(n - 2, [])):
            if ctx not in self.pending:
                self.pending[ctx] = (code, addr, cycle)
        if int(dut.fault_valid.value):
            ctx = int(dut.fault_ctx.value)
            got = (int(dut.fault_code.value), int(dut.fault_addr.value))
            self.faults[ctx].append((n,) + got)
            self.stats["faults"] += 1
            assert ctx in self.pending, f"context {ctx}: fault {got[0]:#x} at {got[1]:#x} with none held"
            code, addr, cycle = self.pending.pop(ctx)
            assert got == (code, addr), \
                f"context {ctx}: fault {got[0]:#x} at {got[1]:#x}, expected {code:#x} at {addr:#x}"
            assert n - cycle <= FAULT_BOUND, f"context {ctx}: fault {n - cycle} cycles late"

        # A context with a read or write in flight is never idle
        idle = int(dut.idle.value)
        for read in self.live_reads:
            if read.accept <= n - 1:
                assert not (idle >> read.ctx) & 1, f"idle[{read.ctx}] with read {read.serial} outstanding"
        for write in self.live_writes:
            if write.accept <= n - 1:
                assert not (idle >> write.ctx) & 1, f"idle[{write.ctx}] with write {write.serial} outstanding"

        self.kill_prev = kill
        self.cycle += 1

    def add_error(self, ctx, event):
        self.error_events[ctx].append(event)
        self.events_at.setdefault(event[0], []).append(event + (ctx,))

    def check_faults(self):
        """The first error of every context is reported, and every fault has an error behind it."""
        assert not self.pending, f"faults never reported: {self.pending}"
        for ctx in range(NCTX):
            events = sorted(self.error_events[ctx])
            faults = self.faults[ctx]
            if events:
                assert faults, f"context {ctx}: {len(events)} errors and no fault"
                cycle, _, code, addr = events[0]
                first = faults[0]
                assert (first[1], first[2]) == (code, addr), \
                    f"context {ctx}: first fault {first[1]:#x} at {first[2]:#x}, expected {code:#x} at {addr:#x}"
                assert first[0] - cycle <= FAULT_BOUND, f"context {ctx}: fault {first[0] - cycle} cycles late"
            for cycle, code, addr in faults:
                assert any(e[2] == code and e[3] == addr and e[0] < cycle for e in events), \
                    f"context {ctx}: fault {code:#x} at {addr:#x} with no error behind it"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = random.Random(seed)
    await reset(dut)
    dut._log.info("seed %d", seed)
    FAILURES_AT_START[0] = checker_failures(dut)
    return rng


def quiet_inputs(dut):
    for name in ("s_ar_valid", "s_aw_valid", "s_w_valid", "m_axi_rvalid", "m_axi_bvalid",
                 "m_axi_arready", "m_axi_awready", "m_axi_wready"):
        getattr(dut, name).value = 0
    dut.ctx_kill.value = 0


async def reset(dut, cycles=4):
    dut.rst_n.value = 0
    quiet_inputs(dut)
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def run(bench, cycles):
    for _ in range(cycles):
        await RisingEdge(bench.dut.clk)
        bench.drive()
        await ReadOnly()
        bench.sample()


async def drain(bench, limit=3000):
    bench.traffic = False
    bench.kill_rate = 0.0
    for _ in range(limit):
        if not (bench.live_reads or bench.live_writes or bench.ar or bench.aw or bench.w_queue
                or bench.w_beat or bench.mem.busy() or bench.rsp_due or bench.wb_due):
            break
        await run(bench, 1)
    assert not bench.live_reads, f"{len(bench.live_reads)} reads never finished"
    assert not bench.live_writes, f"{len(bench.live_writes)} writes never finished"
    await run(bench, 16)


async def offer(bench, read, limit=64):
    bench.ar = read
    for _ in range(limit):
        if bench.ar is None:
            return
        await run(bench, 1)
    assert bench.ar is None, f"read {read.serial} not accepted within {limit} cycles"


async def await_done(bench, read, ctx, limit=500):
    for _ in range(limit):
        if read.done is not None:
            return
        await run(bench, 1)
        assert not (int(bench.dut.idle.value) >> ctx) & 1, f"idle[{ctx}] high with the read outstanding"
    assert read.done is not None, f"read {read.serial} not finished within {limit} cycles"


def checker_failures(dut):
    return int(dut.u_rob_checker.failures.value)


# The bound checker counts over the whole run, so each test looks at its own share
FAILURES_AT_START = [0]


async def finish(bench, idle_expected=True):
    dut = bench.dut
    await drain(bench)
    bench.check_faults()
    if idle_expected:
        assert int(dut.idle.value) == 0xFF, f"idle {int(dut.idle.value):#04x} after drain"
    dut._log.info("stats %s", bench.stats)
    assert checker_failures(dut) == FAILURES_AT_START[0], "bound checker reported failures"


@cocotb.test()
async def test_random_interleave(dut):
    """Random IDs, latency and backpressure, one and two beat reads, bursts."""
    rng = await start(dut, 11)
    mem = Memory(rng, latency=(4, 60), ready_rate=0.7, gap_rate=0.2)
    bench = Bench(dut, rng, mem, read_rate=0.6, write_rate=0.08)
    await run(bench, 3000)
    await finish(bench)
    assert bench.stats["routed"] > 500


@cocotb.test()
async def test_error_responses(dut):
    """SLVERR and DECERR on reads and writes fault the context with the first address."""
    rng = await start(dut, 23)
    mem = Memory(rng, latency=(2, 40), ready_rate=0.8, gap_rate=0.1, err_rate=0.03)
    bench = Bench(dut, rng, mem, read_rate=0.5, write_rate=0.1)
    await run(bench, 2500)
    await finish(bench)
    assert bench.stats["faults"] > 0


@cocotb.test()
async def test_fault_storm(dut):
    """Errors on most beats of every context keep one fault pending per context, the first of each kept."""
    rng = await start(dut, 29)
    mem = Memory(rng, latency=(2, 12), ready_rate=1.0, err_rate=0.5)
    bench = Bench(dut, rng, mem, read_rate=1.0, write_rate=0.2, two_rate=0.3)
    await run(bench, 1500)
    await finish(bench)
    late = [len(f) for f in bench.faults.values()]
    dut._log.info("faults per context %s", late)
    assert min(late) > 1, "some context reported at most one fault"


@cocotb.test()
async def test_kills(dut):
    """Kills drop reads at the door and beats in flight, zero the strobes of output bursts and drop late records."""
    rng = await start(dut, 37)
    mem = Memory(rng, latency=(10, 120), ready_rate=0.8, gap_rate=0.1, err_rate=0.02)
    bench = Bench(dut, rng, mem, read_rate=0.7, write_rate=0.08, kill_rate=0.02)
    await run(bench, 3000)
    bench.kill = 0
    await finish(bench)
    assert bench.stats["killed_beats"] > 0 and bench.stats["dropped_reads"] > 0
    assert bench.stats["dropped_records"] > 0 and bench.stats["kept_records"] > 0


async def offer_write(bench, write, limit=64):
    bench.aw = write
    for _ in range(limit):
        if bench.aw is None:
            return
        await run(bench, 1)
    assert bench.aw is None, f"burst {write.serial} not accepted within {limit} cycles"


def new_record(bench):
    """A one-beat completion record whose beat the test hands over itself."""
    write = bench.new_write()
    write.req = WR_HOST
    for _ in write.beats:
        bench.w_queue.pop()
    write.len = 0
    write.beats = write.beats[:1]
    data, strb = write.beats[0]
    return write, [(write, data, strb, True)]


@cocotb.test()
async def test_record_after_kill(dut):
    """A record taken before its context's kill is written whole, and one offered after it is dropped."""
    rng = await start(dut, 47)
    mem = Memory(rng, latency=(10, 10), ready_rate=0.0)
    bench = Bench(dut, rng, mem, read_rate=0.0, write_rate=0.0, ctx_mask=1 << 2)

    dut._log.info("record taken with AW stalled, then the kill, then its beat")
    record, beats = new_record(bench)
    await offer_write(bench, record)
    bench.kill = 1 << 2
    await run(bench, 4)
    bench.w_queue.extend(beats)
    await run(bench, 8)
    mem.ready_rate = 1.0
    for _ in range(100):
        if record.done is not None:
            break
        await run(bench, 1)
    assert record.done is not None, "the record taken before the kill got no response"
    assert bench.stats["kept_records"] == 1, "the record's beat did not keep its strobes"

    dut._log.info("record offered while killed, its beat late")
    dropped, beats = new_record(bench)
    await offer_write(bench, dropped)
    for _ in range(10):
        await run(bench, 1)
        assert not (int(dut.idle.value) >> 2) & 1, "idle[2] high while the dropped record owes its beat"
    bench.w_queue.extend(beats)
    await run(bench, 40)
    assert dropped.dropped and dropped not in bench.live_writes, "the dropped record's beat was not taken"
    assert (int(dut.idle.value) >> 2) & 1, "idle[2] low after the dropped record's beat"
    assert bench.stats["dropped_records"] == 1 and bench.stats["b"] == 1
    dut._log.info("stats %s", bench.stats)
    bench.kill = 0
    await finish(bench)


@cocotb.test()
async def test_idle_before_kill(dut):
    """A read accepted in the cycle before its context is killed keeps idle low until its beats return."""
    rng = await start(dut, 43)
    mem = Memory(rng, latency=(30, 30), ready_rate=1.0)
    bench = Bench(dut, rng, mem, read_rate=0.0, write_rate=0.0, ctx_mask=1 << 3)
    bench.ar = bench.new_read()
    bench.ar.two = True
    while bench.ar is not None:
        await run(bench, 1)
    read = bench.live_reads[0]
    bench.kill = 1 << 3
    while read.done is None:
        await run(bench, 1)
        assert not (int(dut.idle.value) >> 3) & 1, "idle[3] high with the read outstanding"
    await run(bench, 4)
    assert (int(dut.idle.value) >> 3) & 1, "idle[3] low after the killed read returned"
    assert bench.stats["killed_beats"] == 2, "beats of the killed read were routed"
    bench.kill = 0
    await finish(bench)


@cocotb.test()
async def test_full_table(dut):
    """Long latency fills all 128 slots, and reads wait for a free ID."""
    rng = await start(dut, 41)
    mem = Memory(rng, latency=(300, 400), ready_rate=1.0)
    bench = Bench(dut, rng, mem, read_rate=1.0, write_rate=0.0)
    full_seen = 0
    for _ in range(600):
        await run(bench, 1)
        if bench.outstanding == SLOTS:
            full_seen += 1
            assert bench.ar is None or not int(dut.s_ar_ready.value), "read accepted with every slot in use"
    assert full_seen > 100, "table never filled"
    await finish(bench)


@cocotb.test()
async def test_full_rate(dut):
    """A fixed 170-cycle memory with two-beat reads keeps the R channel busy every cycle."""
    rng = await start(dut, 53)
    mem = Memory(rng, latency=(170, 170), ready_rate=1.0)
    bench = Bench(dut, rng, mem, read_rate=1.0, write_rate=0.0, two_rate=1.0)
    await run(bench, 600)
    beats = bench.stats["beats"]
    await run(bench, 1000)
    rate = (bench.stats["beats"] - beats) / 1000
    dut._log.info("R beats per cycle at 170-cycle latency: %.3f", rate)
    assert rate >= 0.99, f"R channel carried {rate:.3f} beats per cycle"
    await finish(bench)


@cocotb.test()
async def test_one_beat_rate(dut):
    """One-beat reads issue one AR per cycle while the round trip fits the table."""
    rng = await start(dut, 59)
    mem = Memory(rng, latency=(110, 110), ready_rate=1.0)
    bench = Bench(dut, rng, mem, read_rate=1.0, write_rate=0.0, two_rate=0.0)
    await run(bench, 400)
    issued = bench.stats["ar"]
    await run(bench, 1000)
    rate = (bench.stats["ar"] - issued) / 1000
    dut._log.info("AR per cycle at 110-cycle latency: %.3f", rate)
    assert rate >= 0.99, f"AR channel carried {rate:.3f} requests per cycle"
    await finish(bench)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic with the memory, quiet ports in reset, a read in the first cycle after."""
    rng = await start(dut, 67)
    mem = Memory(rng, latency=(5, 50), ready_rate=0.8, gap_rate=0.1)
    bench = Bench(dut, rng, mem, read_rate=0.6, write_rate=0.1)
    await run(bench, 700)
    assert bench.live_reads, "no reads in flight at reset"

    dut._log.info("reset with %d reads and %d writes in flight", len(bench.live_reads), len(bench.live_writes))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    quiet_inputs(dut)
    # Keep the memory offering a beat to check that nothing is accepted
    dut.m_axi_rvalid.value = 1
    dut.m_axi_bvalid.value = 1
    dut.s_ar_valid.value = 1
    dut.s_aw_valid.value = 1
    dut.s_w_valid.value = 1
    for _ in range(5):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("s_ar_ready", "s_aw_ready", "s_w_ready", "m_axi_rready", "m_axi_bready",
                     "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_rsp_valid", "m_wb_valid",
                     "fault_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await RisingEdge(dut.clk)
    quiet_inputs(dut)
    dut.rst_n.value = 1

    mem = Memory(rng, latency=(5, 50), ready_rate=0.8, gap_rate=0.1)
    bench = Bench(dut, rng, mem, read_rate=1.0, write_rate=0.1)
    bench.drive()
    await ReadOnly()
    assert int(dut.s_ar_ready.value), "read refused in the first cycle after reset"
    bench.sample()
    await run(bench, 600)
    await finish(bench)


@cocotb.test()
async def test_input_register_stall(dut):
    """Back-to-back reads fill the input register and the AR slice under a stalled port, then resume in order."""
    rng = await start(dut, 71)
    mem = Memory(rng, latency=(20, 40), ready_rate=1.0)
    bench = Bench(dut, rng, mem, read_rate=1.0, write_rate=0.0)
    await run(bench, 100)

    dut._log.info("stall AR for 20 cycles")
    mem.ready_rate = 0.0
    accepted = bench.stats["reads"]
    await run(bench, 20)
    held = bench.stats["reads"] - accepted
    dut._log.info("%d reads accepted while AR was stalled", held)
    assert held <= 3, f"{held} reads accepted with AR stalled, only the input register and AR slice can hold them"
    assert not int(dut.s_ar_ready.value), "read still accepted after the stall filled the input"

    dut._log.info("release AR")
    mem.ready_rate = 1.0
    issued = bench.stats["ar"]
    await run(bench, 300)
    rate = (bench.stats["ar"] - issued) / 300
    dut._log.info("AR per cycle after the stall: %.3f", rate)
    assert rate >= 0.45, f"AR channel carried {rate:.3f} requests per cycle after the stall"
    await finish(bench)


@cocotb.test()
async def test_kill_in_input_register(dut):
    """A read killed two cycles after acceptance under a stalled AR channel still issues its AR, keeps idle low and has its beats dropped."""
    rng = await start(dut, 73)
    mem = Memory(rng, latency=(30, 30), ready_rate=0.0)
    bench = Bench(dut, rng, mem, read_rate=0.0, write_rate=0.0, ctx_mask=1 << 5)
    read = bench.new_read()
    read.two = True
    await offer(bench, read)
    await run(bench, 1)
    dut._log.info("kill context 5 with its read held before the port")
    bench.kill = 1 << 5
    await run(bench, 5)
    assert not (int(dut.idle.value) >> 5) & 1, "idle[5] high with a read waiting for the port"
    mem.ready_rate = 1.0
    await await_done(bench, read, 5)
    await run(bench, 4)
    assert (int(dut.idle.value) >> 5) & 1, "idle[5] low after the killed read returned"
    assert bench.stats["killed_beats"] == 2, "beats of the killed read were routed"
    bench.kill = 0
    await finish(bench)


@cocotb.test()
async def test_kill_waiting_in_input_register(dut):
    """A read of a context without slots, killed while it waits behind a full AR slice, keeps idle low until its beats are dropped."""
    rng = await start(dut, 79)
    mem = Memory(rng, latency=(30, 30), ready_rate=0.0)
    bench = Bench(dut, rng, mem, read_rate=0.0, write_rate=0.0, ctx_mask=1 << 4)

    dut._log.info("fill the AR slice with two reads of context 4")
    for _ in range(2):
        await offer(bench, bench.new_read())
    await run(bench, 2)

    dut._log.info("offer a read of context 5, which must wait in the input register")
    bench.ctxs = [5]
    read = bench.new_read()
    read.two = True
    await offer(bench, read)
    await run(bench, 1)
    assert int(dut.in_valid_reg.value), "the read of context 5 is not waiting in the input register"
    assert int(dut.rd_out_reg[5].value) == 0, "context 5 already holds a slot"

    dut._log.info("kill context 5 while its read waits")
    bench.kill = 1 << 5
    for _ in range(6):
        await run(bench, 1)
        assert not (int(dut.idle.value) >> 5) & 1, "idle[5] high with a read in the input register"
    assert int(dut.in_valid_reg.value), "the read left the input register with the AR slice full"

    dut._log.info("release AR")
    mem.ready_rate = 1.0
    await await_done(bench, read, 5)
    await run(bench, 4)
    assert (int(dut.idle.value) >> 5) & 1, "idle[5] low after the killed read returned"
    assert bench.stats["killed_beats"] == 2, "beats of the killed read were routed"
    bench.kill = 0
    await finish(bench)
