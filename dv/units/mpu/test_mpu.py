"""Memory protection unit tests"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NCTX = 8
NWIN = 4
NRD = 5
NWR = 2
GRAN_W = 42
WLEN_W = 32
ADDR_W = 48
TAG_W = 16
DATA_W = 512
STRB_W = 64
WINDOW = 0x0B
OFF_W = 36
FOUR_GB_GRANULE = 1 << 26
WIDE_LENGTHS = (FOUR_GB_GRANULE - 2, FOUR_GB_GRANULE, FOUR_GB_GRANULE + 5, (1 << 30) + 3, (1 << 32) - 1)
FEAT_OUT = 3
ADDR_MASK = (1 << ADDR_W) - 1


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(signal, index, width):
    return (int(signal.value) >> (index * width)) & ((1 << width) - 1)


class Config:
    """Windows, QoS and StreamID of every context."""

    def __init__(self, rng, lengths=(0, 1, 2, 3, 17, 64, 200)):
        self.base = [[rng.getrandbits(30) << 6 for _ in range(NWIN)] for _ in range(NCTX)]
        self.length = [[rng.choice(lengths) for _ in range(NWIN)] for _ in range(NCTX)]
        self.qos = [rng.getrandbits(4) for _ in range(NCTX)]
        self.stream = [rng.getrandbits(16) for _ in range(NCTX)]

    def apply(self, dut):
        dut.cfg_win_base.value = pack([b for row in self.base for b in row], GRAN_W)
        dut.cfg_win_len.value = pack([n for row in self.length for n in row], WLEN_W)
        dut.cfg_qos.value = pack(self.qos, 4)
        dut.cfg_stream.value = pack(self.stream, 16)

    def check(self, ctx, win, offset, beats):
        """Return (passes, bus address) by the specification's rule."""
        address = ((self.base[ctx][win] << 6) + offset) & ADDR_MASK
        return (offset // 64) + beats <= self.length[ctx][win], address


class Request:
    def __init__(self, lane, ctx, win, offset, beats, tag, verdict, address, kill_mark, data):
        self.lane = lane
        self.ctx = ctx
        self.win = win
        self.offset = offset
        self.beats = beats
        self.tag = tag
        self.passes = verdict
        self.address = address
        self.kill_mark = kill_mark
        self.data = data


class MpuBench:
    def __init__(self, dut, seed, wide=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.wide = wide
        self.config = Config(self.rng, WIDE_LENGTHS) if wide else Config(self.rng)
        # Requests are driven at the width of the ports, and checked at their own value
        self.offset_w = len(dut.s_rd_offset) // NRD
        self.kill = 0
        self.kill_cycles = [0] * NCTX
        self.pending = [deque() for _ in range(NRD + NWR)]
        self.owed_faults = []
        self.passed_bursts = [deque() for _ in range(NWR)]
        self.data_out = [deque() for _ in range(NWR)]
        self.data_queue = [deque() for _ in range(NWR)]
        self.tag = 0
        self.request_rate = 0.7
        self.ready_rate = 0.7
        self.fail_bias = 0.3
        self.write_beats_max = 16
        self.data_rate = 0.8
        self.drive_requests = True
        self.counts = dict(accepted=0, passed=0, faults=0, dropped=0, passed_past_4g=0)
        self.errors = []
        self.react_to_faults = True
        self.kill_at = {}
        self.reopen_at = {}
        self.cycle = 0
        self.shown = [False] * (NRD + NWR)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.quiet()
        self.config.apply(self.dut)
        await self.reset()
        cocotb.start_soon(self.drive())
        cocotb.start_soon(self.monitor())

    def quiet(self):
        dut = self.dut
        dut.ctx_kill.value = 0
        for name in ("s_rd_valid", "s_wr_valid", "s_wd_valid", "m_rd_ready", "m_wr_ready",
                     "m_wd_ready", "s_rd_ctx", "s_rd_win", "s_rd_offset", "s_rd_two",
                     "s_rd_tag", "s_wr_ctx", "s_wr_offset", "s_wr_len", "s_wr_tag",
                     "s_wd_data", "s_wd_strb", "s_wd_last"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def make_request(self, lane):
        rng = self.rng
        fail = rng.random() < self.fail_bias
        for _ in range(100):
            ctx = rng.randrange(NCTX)
            win = FEAT_OUT if lane >= NRD else rng.randrange(NWIN)
            beats = rng.randint(1, self.write_beats_max) if lane >= NRD else rng.randint(1, 2)
            length = self.config.length[ctx][win]
            if fail or length >= beats:
                break
        if self.wide:
            anchor = rng.choice((FOUR_GB_GRANULE, length - beats, (1 << (OFF_W - 6)) - 1))
            granule = min(max(anchor + rng.randint(-4, 4), 0), (1 << (OFF_W - 6)) - 1)
        elif fail:
            granule = rng.randint(max(0, length - beats + 1), length + 4)
        else:
            granule = rng.randint(0, length - beats)
        offset = (granule << 6) | rng.getrandbits(6)
        if lane < NRD and beats == 2:
            offset &= ~0x7F
            if not fail and not self.wide and (offset >> 6) + beats > length:
                beats = 1
        offset &= (1 << OFF_W) - 1
        self.tag = (self.tag + 1) & 0xFFFF
        return ctx, win, offset, beats, self.tag

    async def drive(self):
        """Offer requests, data and readies with random gaps, on the falling edge."""
        dut = self.dut
        offered = [None] * (NRD + NWR)
        while True:
            await FallingEdge(dut.clk)
            rd_valid = wr_valid = 0
            rd_fields = {name: [0] * NRD for name in ("ctx", "win", "offset", "two", "tag")}
            wr_fields = {name: [0] * NWR for name in ("ctx", "offset", "len", "tag")}
            for lane in range(NRD + NWR):
                if offered[lane] is None and self.drive_requests and \
                        self.rng.random() < self.request_rate:
                    offered[lane] = self.make_request(lane)
                if offered[lane] is None:
                    continue
                ctx, win, offset, beats, tag = offered[lane]
                if lane < NRD:
                    rd_valid |= 1 << lane
                    for name, value in (("ctx", ctx), ("win", win), ("offset", offset),
                                        ("two", beats - 1), ("tag", tag)):
                        rd_fields[name][lane] = value
                else:
                    index = lane - NRD
                    wr_valid |= 1 << index
                    for name, value in (("ctx", ctx), ("offset", offset), ("len", beats - 1),
                                        ("tag", tag)):
                        wr_fields[name][index] = value
            dut.s_rd_valid.value = rd_valid
            dut.s_rd_ctx.value = pack(rd_fields["ctx"], 3)
            dut.s_rd_win.value = pack(rd_fields["win"], 2)
            dut.s_rd_offset.value = pack(rd_fields["offset"], self.offset_w)
            dut.s_rd_two.value = pack(rd_fields["two"], 1)
            dut.s_rd_tag.value = pack(rd_fields["tag"], TAG_W)
            dut.s_wr_valid.value = wr_valid
            dut.s_wr_ctx.value = pack(wr_fields["ctx"], 3)
            dut.s_wr_offset.value = pack(wr_fields["offset"], self.offset_w)
            dut.s_wr_len.value = pack(wr_fields["len"], 4)
            dut.s_wr_tag.value = pack(wr_fields["tag"], TAG_W)

            # Data beats follow accepted bursts in order
            wd_valid = 0
            data = [0] * NWR
            strb = [0] * NWR
            last = [0] * NWR
            for index in range(NWR):
                queue = self.data_queue[index]
                if queue and self.rng.random() < self.data_rate:
                    beat = queue[0]
                    wd_valid |= 1 << index
                    data[index], strb[index], last[index] = beat
            dut.s_wd_valid.value = wd_valid
            dut.s_wd_data.value = pack(data, DATA_W)
            dut.s_wd_strb.value = pack(strb, STRB_W)
            dut.s_wd_last.value = pack(last, 1)

            ready = 0
            for lane in range(NRD):
                ready |= int(self.rng.random() < self.ready_rate) << lane
            dut.m_rd_ready.value = ready
            dut.m_wr_ready.value = sum(int(self.rng.random() < self.ready_rate) << i
                                       for i in range(NWR))
            dut.m_wd_ready.value = sum(int(self.rng.random() < self.ready_rate) << i
                                       for i in range(NWR))

            # Apply kills the test scheduled
            for ctx, when in list(self.kill_at.items()):
                if when <= self.cycle:
                    self.kill |= 1 << ctx
                    del self.kill_at[ctx]
            dut.ctx_kill.value = self.kill

            await ReadOnly()
            if not int(dut.rst_n.value):
                offered = [None] * (NRD + NWR)
                continue
            s_rd_ready = int(dut.s_rd_ready.value)
            s_wr_ready = int(dut.s_wr_ready.value)
            for lane in range(NRD + NWR):
                if offered[lane] is None:
                    continue
                taken = (s_rd_ready >> lane) & 1 if lane < NRD else (s_wr_ready >> (lane - NRD)) & 1
                if taken:
                    self.accept(lane, *offered[lane])
                    offered[lane] = None
            s_wd_ready = int(dut.s_wd_ready.value)
            for index in range(NWR):
                if (wd_valid >> index) & 1 and (s_wd_ready >> index) & 1:
                    self.data_queue[index].popleft()

    def accept(self, lane, ctx, win, offset, beats, tag):
        passes, address = self.config.check(ctx, win, offset, beats)
        data = []
        if lane >= NRD:
            for beat in range(beats):
                data.append((self.rng.getrandbits(DATA_W), self.rng.getrandbits(STRB_W),
                             int(beat == beats - 1)))
            self.data_queue[lane - NRD].extend(data)
        mark = self.kill_cycles[ctx] + ((self.kill >> ctx) & 1)
        self.pending[lane].append(Request(lane, ctx, win, offset, beats, tag, passes, address,
                                          mark, data))
        self.counts["accepted"] += 1

    def killed_since(self, request):
        return self.kill_cycles[request.ctx] + ((self.kill >> request.ctx) & 1) > request.kill_mark

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    def retire_before(self, lane, request):
        """Entries ahead of a passed request left by a fault or were dropped."""
        queue = self.pending[lane]
        while queue and queue[0] is not request:
            head = queue.popleft()
            if head.passes and not self.killed_since(head):
                self.error(f"lane {lane}: request tag {head.tag} of live context {head.ctx} lost")
            elif not head.passes and not self.killed_since(head):
                self.owed_faults.append(head)
            else:
                self.counts["dropped"] += 1
                if lane >= NRD:
                    pass

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue
            for ctx in range(NCTX):
                if (self.kill >> ctx) & 1:
                    self.kill_cycles[ctx] += 1
            self.reopen_contexts()

            # Faults carry WINDOW, the context and the bus address
            if int(dut.fault_valid.value):
                self.counts["faults"] += 1
                self.take_fault(int(dut.fault_ctx.value), int(dut.fault_addr.value),
                                int(dut.fault_code.value))

            m_rd_valid = int(dut.m_rd_valid.value)
            m_rd_ready = int(dut.m_rd_ready.value)
            m_wr_valid = int(dut.m_wr_valid.value)
            m_wr_ready = int(dut.m_wr_ready.value)
            for lane in range(NRD + NWR):
                if lane < NRD:
                    valid = (m_rd_valid >> lane) & 1
                    ready = (m_rd_ready >> lane) & 1
                    prefix, index = "m_rd", lane
                else:
                    valid = (m_wr_valid >> (lane - NRD)) & 1
                    ready = (m_wr_ready >> (lane - NRD)) & 1
                    prefix, index = "m_wr", lane - NRD
                if valid:
                    ctx = unpack(getattr(dut, f"{prefix}_ctx"), index, 3)
                    if not self.shown[lane] and (self.kill >> ctx) & 1:
                        self.error(f"lane {lane}: new request of killed context {ctx} shown")
                self.shown[lane] = bool(valid and not ready)
                if not (valid and ready):
                    continue
                tag = unpack(getattr(dut, f"{prefix}_tag"), index, TAG_W)
                match = next((r for r in self.pending[lane] if r.tag == tag), None)
                if match is None:
                    self.error(f"lane {lane}: unexpected request tag {tag}")
                    continue
                self.retire_before(lane, match)
                self.pending[lane].popleft()
                self.counts["passed"] += 1
                self.counts["passed_past_4g"] += int(match.offset >= 1 << 32)
                self.check_request(prefix, index, match)
                if lane >= NRD:
                    self.passed_bursts[lane - NRD].append(match)

            m_wd_valid = int(dut.m_wd_valid.value)
            m_wd_ready = int(dut.m_wd_ready.value)
            for index in range(NWR):
                if (m_wd_valid >> index) & 1 and (m_wd_ready >> index) & 1:
                    beat = (unpack(dut.m_wd_data, index, DATA_W),
                            unpack(dut.m_wd_strb, index, STRB_W),
                            unpack(dut.m_wd_last, index, 1))
                    self.data_out[index].append(beat)
                    self.check_data(index)

    def check_request(self, prefix, index, request):
        dut = self.dut
        if not request.passes:
            self.error(f"{prefix} {index}: tag {request.tag} outside its window went on")
        address = unpack(getattr(dut, f"{prefix}_addr"), index, ADDR_W)
        if address != request.address:
            self.error(f"{prefix} {index}: address {address:#x}, expected {request.address:#x}")
        qos = unpack(getattr(dut, f"{prefix}_qos"), index, 4)
        stream = unpack(getattr(dut, f"{prefix}_stream"), index, 16)
        if qos != self.config.qos[request.ctx] or stream != self.config.stream[request.ctx]:
            self.error(f"{prefix} {index}: QoS {qos} StreamID {stream:#x} for context {request.ctx}")
        if prefix == "m_rd":
            two = unpack(dut.m_rd_two, index, 1)
            if two != request.beats - 1:
                self.error(f"m_rd {index}: two {two}, expected {request.beats - 1}")
        else:
            length = unpack(dut.m_wr_len, index, 4)
            if length != request.beats - 1:
                self.error(f"m_wr {index}: len {length}, expected {request.beats - 1}")

    def take_fault(self, ctx, address, code):
        if code != WINDOW:
            self.error(f"fault code {code:#x}")
        for request in self.owed_faults:
            if request.ctx == ctx and request.address == address:
                self.owed_faults.remove(request)
                self.after_fault(ctx)
                return
        for lane, queue in enumerate(self.pending):
            for request in queue:
                if request.passes or request.ctx != ctx or request.address != address:
                    if request.passes and not self.killed_since(request):
                        break
                    continue
                self.retire_before(lane, request)
                queue.popleft()
                self.after_fault(ctx)
                return
        self.error(f"fault of context {ctx} at {address:#x} matches no failing request")

    def after_fault(self, ctx):
        """Kill the context a cycle later, as the host does."""
        if self.react_to_faults and not (self.kill >> ctx) & 1 and ctx not in self.kill_at:
            self.kill_at[ctx] = self.cycle + 1
            self.reopen_at[ctx] = self.cycle + self.rng.randint(20, 200)

    def reopen_contexts(self):
        """Clear a fault kill once the context is idle here and its time is up."""
        idle = int(self.dut.idle.value)
        for ctx, when in list(self.reopen_at.items()):
            if when <= self.cycle and (self.kill >> ctx) & 1 and (idle >> ctx) & 1:
                self.kill &= ~(1 << ctx)
                del self.reopen_at[ctx]

    def check_data(self, index):
        expected = [beat for burst in self.passed_bursts[index] for beat in burst.data]
        got = self.data_out[index]
        position = len(got) - 1
        if position >= len(expected):
            self.error(f"write lane {index}: data beat before its burst passed")
        elif got[position] != expected[position]:
            self.error(f"write lane {index}: data beat {position} differs")

    async def drain(self, cycles=200):
        """Stop new requests, take everything and settle the books."""
        self.drive_requests = False
        self.ready_rate = 1.0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        for lane, queue in enumerate(self.pending):
            while queue:
                head = queue.popleft()
                if self.killed_since(head):
                    self.counts["dropped"] += 1
                elif head.passes:
                    self.error(f"lane {lane}: request tag {head.tag} never came out")
                else:
                    self.error(f"lane {lane}: failing tag {head.tag} was never reported")
        for request in self.owed_faults:
            if not self.killed_since(request):
                self.error(f"fault of tag {request.tag} never reported")
        for index in range(NWR):
            expected = [beat for burst in self.passed_bursts[index] for beat in burst.data]
            if len(self.data_out[index]) != len(expected):
                self.error(f"write lane {index}: {len(self.data_out[index])} beats out, "
                           f"{len(expected)} expected")
            if self.data_queue[index]:
                self.error(f"write lane {index}: {len(self.data_queue[index])} beats never taken")
        await ReadOnly()
        failures = int(self.dut.u_mpu_checker.failures.value)
        for lane in range(NRD):
            failures += int(getattr(self.dut.g_rd[lane].u_lane, "u_lane_checker").failures.value)
        for lane in range(NWR):
            failures += int(getattr(self.dut.g_wr[lane].u_lane, "u_lane_checker").failures.value)
        if failures:
            self.error(f"{failures} checker assertions failed")
        if int(self.dut.idle.value) != 0xFF:
            self.error(f"idle {int(self.dut.idle.value):#04x} after the drain")
        self.log.info("accepted %d, passed %d, faults %d, dropped %d", self.counts["accepted"],
                      self.counts["passed"], self.counts["faults"], self.counts["dropped"])


async def run_random(dut, seed, cycles, **settings):
    bench = MpuBench(dut, seed)
    for name, value in settings.items():
        setattr(bench, name, value)
    await bench.start()
    for step in range(cycles // 1000):
        for _ in range(1000):
            await RisingEdge(dut.clk)
        dut._log.info("%d cycles, %d accepted", (step + 1) * 1000, bench.counts["accepted"])
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    return bench


@cocotb.test()
async def test_all_pass(dut):
    """Requests inside their windows go on with address, QoS and StreamID."""
    bench = await run_random(dut, 1, 3000, fail_bias=0.0)
    assert bench.counts["faults"] == 0
    assert bench.counts["passed"] > 1000


@cocotb.test()
async def test_window_faults(dut):
    """Failing requests are consumed and reported, the context is killed after."""
    bench = await run_random(dut, 2, 4000, fail_bias=0.05)
    assert bench.counts["faults"] > 0, "no fault was reported"


@cocotb.test()
async def test_faults_without_kill(dut):
    """Every failing request is reported when no kill follows, one per cycle."""
    bench = await run_random(dut, 3, 3000, fail_bias=0.5, react_to_faults=False)
    assert bench.counts["faults"] > 200


@cocotb.test()
async def test_kill_drops(dut):
    """Requests of killed contexts are dropped without a fault, others go on."""
    bench = MpuBench(dut, 4)
    bench.fail_bias = 0.2
    bench.react_to_faults = False
    await bench.start()
    for phase in range(6):
        victim = bench.rng.randrange(NCTX)
        dut._log.info("phase %d: kill context %d", phase, victim)
        bench.kill = 1 << victim
        for _ in range(500):
            await RisingEdge(dut.clk)
        bench.kill = 0
        for _ in range(200):
            await RisingEdge(dut.clk)
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert bench.counts["dropped"] > 0, "no request was dropped"


@cocotb.test()
async def test_full_rate(dut):
    """Every lane moves one request per cycle without backpressure."""
    bench = MpuBench(dut, 5)
    bench.fail_bias = 0.0
    bench.request_rate = 1.0
    bench.ready_rate = 1.0
    await bench.start()
    start = bench.counts["passed"]
    cycles = 400
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    moved = bench.counts["passed"] - start
    dut._log.info("%d requests in %d cycles over %d lanes", moved, cycles, NRD + NWR)
    # Write lanes wait for their data beats, so count the read lanes
    assert moved >= NRD * (cycles - 4), f"only {moved} requests in {cycles} cycles"
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def test_full_rate_writes(dut):
    """Every write lane moves a one-beat burst and its data beat per cycle."""
    bench = MpuBench(dut, 7)
    bench.fail_bias = 0.0
    bench.request_rate = 1.0
    bench.ready_rate = 1.0
    bench.data_rate = 1.0
    bench.write_beats_max = 1
    await bench.start()
    for _ in range(20):
        await RisingEdge(dut.clk)
    before = [len(queue) for queue in bench.passed_bursts]
    cycles = 400
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    moved = [len(queue) - start for queue, start in zip(bench.passed_bursts, before)]
    dut._log.info("write bursts per lane in %d cycles: %s", cycles, moved)
    for lane, count in enumerate(moved):
        assert count >= cycles - 4, f"write lane {lane}: only {count} bursts in {cycles} cycles"
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic empties the unit and it accepts in the first cycle after."""
    bench = MpuBench(dut, 6)
    await bench.start()
    for _ in range(300):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    for _ in range(2):
        await ReadOnly()
        for name in ("s_rd_ready", "s_wr_ready", "s_wd_ready", "m_rd_valid", "m_wr_valid",
                     "m_wd_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await RisingEdge(dut.clk)
    assert int(dut.fault_valid.value) == 0
    assert int(dut.idle.value) == 0xFF
    bench.pending = [deque() for _ in range(NRD + NWR)]
    bench.owed_faults = []
    bench.passed_bursts = [deque() for _ in range(NWR)]
    bench.data_out = [deque() for _ in range(NWR)]
    bench.data_queue = [deque() for _ in range(NWR)]
    bench.errors = []
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.s_rd_ready.value) == (1 << NRD) - 1, "read lanes not ready after reset"
    assert int(dut.s_wr_ready.value) == (1 << NWR) - 1, "write lanes not ready after reset"
    for _ in range(1000):
        await RisingEdge(dut.clk)
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def test_input_stage_stall(dut):
    """Back-to-back reads fill the input register and both entries behind it, wait, and resume."""
    bench = MpuBench(dut, 11)
    bench.fail_bias = 0.0
    bench.request_rate = 1.0
    bench.ready_rate = 1.0
    await bench.start()
    for _ in range(20):
        await RisingEdge(dut.clk)

    dut._log.info("hold the reads downstream for 12 cycles")
    bench.ready_rate = 0.0
    before = bench.counts["accepted"]
    for _ in range(12):
        await RisingEdge(dut.clk)
    await ReadOnly()
    ready = int(dut.s_rd_ready.value)
    held = bench.counts["accepted"] - before
    dut._log.info("s_rd_ready %#x, %d requests accepted into stalled lanes", ready, held)
    assert ready == 0, f"read lanes still ready under a full stall: {ready:#x}"
    assert int(dut.idle.value) != 0xFF, "held requests not shown as busy"

    dut._log.info("release and check the rate")
    await RisingEdge(dut.clk)
    bench.ready_rate = 1.0
    for _ in range(10):
        await RisingEdge(dut.clk)
    start = bench.counts["passed"]
    cycles = 200
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    moved = bench.counts["passed"] - start
    dut._log.info("%d requests in %d cycles after the stall", moved, cycles)
    assert moved >= NRD * (cycles - 4), f"only {moved} requests in {cycles} cycles after the stall"
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def test_offsets_past_4g(dut):
    """Offsets past 4 GB pass or fault by the whole offset against windows of up to 2^32 - 1 granules."""
    bench = MpuBench(dut, 12, wide=True)
    bench.react_to_faults = False
    await bench.start()
    for _ in range(3000):
        await RisingEdge(dut.clk)
    await bench.drain()
    dut._log.info("%d passed, %d past 4 GB, %d faults", bench.counts["passed"],
                  bench.counts["passed_past_4g"], bench.counts["faults"])
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert bench.counts["passed_past_4g"] > 100, "too few requests past 4 GB went on"
    assert bench.counts["faults"] > 100, "too few requests faulted"
