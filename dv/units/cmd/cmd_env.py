"""Memory, engine and host models around the command unit"""

import random
from collections import deque

from cocotb.clock import Clock
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import cmd_model as model

NCTX = 8
NWIN = 4
GRAN_W = 42
WUI_W = 1247
AVAIL_W = 20
AVAIL_MAX = (1 << (AVAIL_W - 1)) - 1

# Work-unit info fields as (low bit, width)
WUI = {
    "ctx": (512, 3),
    "half": (515, 1),
    "ring_idx": (516, 16),
    "first_vertex": (532, 24),
    "num_vertex": (556, 11),
    "end_vertex": (567, 24),
    "iv_base": (591, 24),
    "first_edge": (615, 32),
    "num_edge": (647, 13),
    "hub": (660, 1),
    "hub_first": (661, 1),
    "hub_last": (662, 1),
    "iv_first": (663, 1),
    "iv_close": (664, 1),
    "layer_last": (665, 1),
    "agg_est": (666, 20),
    "agg_bound": (686, 1),
    "layer_seq": (687, 8),
    "desc2": (695, 512),
    "charge": (1207, 20),
    "rd_beats": (1227, 20),
}

GRAPH_BASE = 0x1000


class SparseMemory:
    """Graph window bytes in pages of 4 KB, read as zero where never written."""

    PAGE = 1 << 12

    def __init__(self):
        self.pages = {}

    def _span(self, key):
        assert isinstance(key, slice) and key.step is None, "memory is read and written by slices"
        return key.start, key.stop

    def __getitem__(self, key):
        start, stop = self._span(key)
        data = bytearray()
        while start < stop:
            page, at = divmod(start, self.PAGE)
            size = min(stop - start, self.PAGE - at)
            data += self.pages.get(page, bytes(self.PAGE))[at:at + size]
            start += size
        return bytes(data)

    def __setitem__(self, key, value):
        start, stop = self._span(key)
        assert len(value) == stop - start, "a write must fill its slice"
        done = 0
        while start < stop:
            page, at = divmod(start, self.PAGE)
            size = min(stop - start, self.PAGE - at)
            self.pages.setdefault(page, bytearray(self.PAGE))[at:at + size] = value[done:done + size]
            start += size
            done += size


def decode_info(value):
    unit = {name: (value >> low) & ((1 << width) - 1) for name, (low, width) in WUI.items()}
    unit["desc"] = value & ((1 << 512) - 1)
    return unit


class Env:
    def __init__(self, dut, seed=1, latency=(20, 60), ready_rate=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.latency = latency
        self.ready_rate = ready_rate
        self.cycle = 0
        self.memory = SparseMemory()
        self.ring_base = [0x100000 + 0x10000 * c for c in range(NCTX)]
        self.ring_size = [16] * NCTX
        self.tail = [0] * NCTX
        self.weight = [1] * NCTX
        self.open = 0
        self.kill = 0
        self.quantum = 1024
        self.wu_cap = 4096
        self.port_queue = [[], []]
        self.units = []
        self.faults = []
        self.inflight = deque()
        self.engine_busy = 0
        self.slots = 8
        self.half_busy = [False, False]
        self.half_owner = [None, None]
        self.half_release = []
        # Extra cycles a context's half stays busy after its interval retires, as output rows
        # held by a write rate would keep it
        self.half_hold = {}
        self.opens = []
        self.done_queue = deque()
        self.done_delay = 30
        self.cost = {}
        self.retired = []
        self.dones = []
        self.wr_debt = 0
        self.wr_rate = [0] * NCTX
        # Read buckets as the arbiter keeps them: level, reserved beats and modelled reads
        self.rd_rate = [0] * NCTX
        self.rd_depth = [0x200] * NCTX
        self.rd_level = [0x200] * NCTX
        self.rd_reserved = [0] * NCTX
        self.read_fraction = 1.0
        self.pending_reads = [deque() for _ in range(NCTX)]
        self.read_log = [[] for _ in range(NCTX)]
        self.reservations = []
        self.refunds = []
        # Charge descriptor and colptr reads of read-limited contexts to their level, as the
        # arbiter does, so they can take the beats after a load
        self.charge_own_reads = False
        self.kills = []

    # Set-up
    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        self.drive_config()
        for name in ("db_valid", "db_ctx", "db_tail", "s_ring_rsp0_valid", "s_ring_rsp1_valid",
                     "s_plan_rsp0_valid", "s_plan_rsp1_valid", "s_retire_valid", "done_valid",
                     "wr_debt", "m_wu_ready", "m_ring_rd_ready", "m_plan_rd_ready"):
            getattr(dut, name).value = 0
        for port in (0, 1):
            for kind in ("ring", "plan"):
                for name in ("ctx", "tag", "beat", "err", "data"):
                    getattr(dut, f"s_{kind}_rsp{port}_{name}").value = 0
        dut.s_retire_ctx.value = 0
        dut.s_retire_est.value = 0
        dut.s_retire_bound.value = 0
        dut.s_retire_cycles.value = 0
        dut.s_retire_charge.value = 0
        dut.s_retire_beats.value = 0
        dut.s_progress_ctx.value = 0
        dut.s_progress_done.value = 0
        # The bench's engine models no row pass, so no unit counts half
        dut.s_rows_valid.value = 0
        dut.s_rows_info.value = 0
        dut.rd_avail.value = 0
        dut.done_ctx.value = 0
        dut.cq_room.value = (1 << NCTX) - 1
        dut.half_free.value = 3
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def drive_config(self):
        dut = self.dut
        dut.cfg_open.value = self.open
        dut.ctx_kill.value = self.kill
        dut.cfg_weight.value = sum((w & 0xFF) << (8 * c) for c, w in enumerate(self.weight))
        dut.cfg_ring_base.value = sum(b << (32 * c) for c, b in enumerate(self.ring_base))
        dut.cfg_ring_size.value = sum(s << (16 * c) for c, s in enumerate(self.ring_size))
        dut.cfg_win_base.value = sum(GRAPH_BASE << (GRAN_W * (c * NWIN)) for c in range(NCTX))
        dut.cfg_quantum.value = self.quantum
        dut.cfg_wu_cap.value = self.wu_cap
        dut.cfg_rd_rate.value = sum((r & 0x3F) << (6 * c) for c, r in enumerate(self.rd_rate))
        dut.cfg_rd_depth.value = sum((d & 0xFFFF) << (16 * c) for c, d in enumerate(self.rd_depth))
        dut.cfg_wr_rate.value = sum((r & 0x3F) << (6 * c) for c, r in enumerate(self.wr_rate))

    # Memory
    def write_words(self, offset, words):
        for i, word in enumerate(words):
            self.memory[offset + 4 * i:offset + 4 * i + 4] = (word & 0xFFFFFFFF).to_bytes(4, "little")

    def write_desc(self, ctx, index, desc):
        offset = self.ring_base[ctx] + 64 * index
        self.memory[offset:offset + 64] = desc.to_bytes(64, "little")

    def beat(self, offset):
        return int.from_bytes(self.memory[offset:offset + 64], "little")

    def bus_address(self, offset):
        return GRAPH_BASE * 64 + offset

    async def doorbell(self, ctx, tail):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.db_valid.value = 1
        dut.db_ctx.value = ctx
        dut.db_tail.value = tail
        await RisingEdge(dut.clk)
        dut.db_valid.value = 0
        self.tail[ctx] = tail

    async def open_ctx(self, ctx, weight=1):
        self.weight[ctx] = weight
        self.open |= 1 << ctx
        self.tail[ctx] = 0
        self.drive_config()
        await RisingEdge(self.dut.clk)

    def set_read_bucket(self, ctx, rate, depth):
        self.rd_rate[ctx] = rate
        self.rd_depth[ctx] = depth
        self.rd_level[ctx] = depth
        self.drive_config()

    def max_reads(self, ctx, span):
        """Most read beats of a context in any span cycles, starting on a refill tick."""
        log = self.read_log[ctx]
        if not log:
            return 0
        per_cycle = {}
        for cycle, beats in log:
            per_cycle[cycle] = per_cycle.get(cycle, 0) + beats
        first = min(per_cycle)
        last = max(per_cycle)
        prefix = [0]
        for cycle in range(first, last + 1):
            prefix.append(prefix[-1] + per_cycle.get(cycle, 0))
        return max(prefix[min(i + span, len(prefix) - 1)] - prefix[i] for i in range(len(prefix)))

    async def kill_ctx(self, ctx):
        self.kills.append((self.cycle, ctx))
        self.kill |= 1 << ctx
        self.pending_reads[ctx].clear()
        self.rd_reserved[ctx] = 0
        # The aggregation buffer frees the halves of a killed context
        for half in (0, 1):
            if self.half_owner[half] == ctx:
                self.half_busy[half] = False
                self.half_owner[half] = None
        self.half_release = [(when, half) for when, half in self.half_release if self.half_owner[half] is not None]
        # The read trackers discard beats of a killed context
        for port in (0, 1):
            self.port_queue[port] = [item for item in self.port_queue[port] if item[2] != ctx]
        self.drive_config()
        await RisingEdge(self.dut.clk)

    async def close_ctx(self, ctx):
        self.open &= ~(1 << ctx)
        self.kill &= ~(1 << ctx)
        self.drive_config()
        await RisingEdge(self.dut.clk)

    # Drive inputs at the falling edge, then see which handshakes complete at the next rising edge
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.next_inputs()
            await ReadOnly()
            self.sample()

    def sample(self):
        dut = self.dut
        # Nothing transfers while the unit and its neighbours are in reset
        if not int(dut.rst_n.value):
            return
        ring_take = int(dut.m_ring_rd_valid.value) and int(dut.m_ring_rd_ready.value)
        plan_take = int(dut.m_plan_rd_valid.value) and int(dut.m_plan_rd_ready.value)
        wu_take = int(dut.m_wu_valid.value) and int(dut.m_wu_ready.value)
        ivopen = int(dut.m_ivopen_valid.value)
        if ring_take:
            ctx = int(dut.m_ring_rd_ctx.value)
            offset = int(dut.m_ring_rd_offset.value)
            tag = int(dut.m_ring_rd_tag.value)
            self.queue_read("ring", ctx, offset, 1, tag)
        if plan_take:
            ctx = int(dut.m_plan_rd_ctx.value)
            offset = int(dut.m_plan_rd_offset.value)
            tag = int(dut.m_plan_rd_tag.value)
            self.queue_read("plan", ctx, offset, 2 if int(dut.m_plan_rd_two.value) else 1, tag)
        if wu_take:
            unit = decode_info(int(dut.m_wu_info.value))
            unit["cycle"] = self.cycle
            unit["reads"] = int(unit["rd_beats"] * self.read_fraction)
            self.units.append(unit)
            self.inflight.append(unit)
            self.pending_reads[unit["ctx"]].append(unit)
        if int(dut.m_resv_valid.value):
            ctx = int(dut.m_resv_ctx.value)
            beats = int(dut.m_resv_beats.value)
            self.reservations.append((self.cycle, ctx, beats))
            if self.rd_rate[ctx] and not (self.kill >> ctx) & 1:
                self.rd_reserved[ctx] += beats
        if int(dut.m_refund_valid.value):
            ctx = int(dut.m_refund_ctx.value)
            left = int(dut.m_refund_left.value)
            self.refunds.append((self.cycle, ctx, left))
            self.rd_reserved[ctx] = min(self.rd_reserved[ctx], left)
        if ivopen:
            half = int(dut.m_ivopen_half.value)
            ctx = decode_info(int(dut.m_ivopen_info.value))["ctx"]
            assert not self.half_busy[half], f"interval opened on busy half {half}"
            other = 1 - half
            self.opens.append(dict(cycle=self.cycle, ctx=ctx, half=half,
                                   other_own=self.half_busy[other] and self.half_owner[other] == ctx))
            self.half_busy[half] = True
            self.half_owner[half] = ctx
        if int(dut.fault_valid.value):
            self.faults.append(dict(ctx=int(dut.fault_ctx.value), code=int(dut.fault_code.value),
                                    addr=int(dut.fault_addr.value), cycle=self.cycle,
                                    layer=int(dut.fault_layer.value)))

    def queue_read(self, kind, ctx, offset, beats, tag):
        if self.charge_own_reads and self.rd_rate[ctx]:
            self.rd_level[ctx] -= beats
            self.read_log[ctx].append((self.cycle, beats))
        port = self.rng.randrange(2)
        when = self.cycle + self.rng.randint(*self.latency)
        for beat in range(beats):
            self.port_queue[port].append((when + beat, kind, ctx, tag, beat, self.beat(offset + 64 * beat)))
        self.port_queue[port].sort(key=lambda item: item[0])

    def next_inputs(self):
        dut = self.dut
        rng = self.rng
        # Read responses, one beat per port per cycle
        for port in (0, 1):
            for kind in ("ring", "plan"):
                getattr(dut, f"s_{kind}_rsp{port}_valid").value = 0
            queue = self.port_queue[port]
            if queue and queue[0][0] <= self.cycle:
                _, kind, ctx, tag, beat, data = queue.pop(0)
                if not (self.kill >> ctx) & 1:
                    getattr(dut, f"s_{kind}_rsp{port}_valid").value = 1
                    getattr(dut, f"s_{kind}_rsp{port}_ctx").value = ctx
                    getattr(dut, f"s_{kind}_rsp{port}_tag").value = tag
                    getattr(dut, f"s_{kind}_rsp{port}_beat").value = beat
                    getattr(dut, f"s_{kind}_rsp{port}_err").value = 0
                    getattr(dut, f"s_{kind}_rsp{port}_data").value = data
        dut.m_ring_rd_ready.value = int(rng.random() < self.ready_rate)
        dut.m_plan_rd_ready.value = int(rng.random() < self.ready_rate)

        # Read buckets: refill every 16 cycles, then the reads of dispatched work units, two beats
        # per context and cycle, taken from the level and from the reserved beats
        for ctx in range(NCTX):
            if self.rd_rate[ctx] == 0:
                self.rd_level[ctx] = self.rd_depth[ctx]
                self.rd_reserved[ctx] = 0
            elif self.cycle % 16 == 0:
                self.rd_level[ctx] = min(self.rd_depth[ctx], self.rd_level[ctx] + self.rd_rate[ctx])
            budget = 2
            queue = self.pending_reads[ctx]
            while queue and budget:
                unit = queue[0]
                if self.cycle < unit["cycle"] + 4:
                    break
                take = min(budget, unit["reads"])
                unit["reads"] -= take
                budget -= take
                if take:
                    self.read_log[ctx].append((self.cycle, take))
                    self.rd_level[ctx] -= take
                    if self.rd_rate[ctx]:
                        assert self.rd_reserved[ctx] >= take, \
                            f"context {ctx} read beyond its reservations at cycle {self.cycle}"
                        self.rd_reserved[ctx] -= take
                if unit["reads"] == 0:
                    queue.popleft()
        avail = [AVAIL_MAX if self.rd_rate[c] == 0 else
                 max(-AVAIL_MAX - 1, min(AVAIL_MAX, self.rd_level[c] - self.rd_reserved[c]))
                 for c in range(NCTX)]
        dut.rd_avail.value = sum((a & ((1 << AVAIL_W) - 1)) << (AVAIL_W * c) for c, a in enumerate(avail))

        # Engine: work units run in order, each for its aggregation estimate once its reads are done,
        # and report their progress in estimate cycles until the retire report
        dut.s_retire_valid.value = 0
        dut.s_progress_done.value = 0
        for unit in list(self.inflight):
            if (self.kill >> unit["ctx"]) & 1:
                self.inflight.remove(unit)
        if self.inflight and (self.inflight[0]["reads"] == 0 or not self.rd_rate[self.inflight[0]["ctx"]]):
            head = self.inflight[0]
            if "left" not in head:
                head["measured"] = max(1, int(head["agg_est"] * self.cost.get(head["ctx"], 1.0)))
                head["left"] = head["measured"]
            head["left"] -= 1
            dut.s_progress_ctx.value = head["ctx"]
            dut.s_progress_done.value = min(head["charge"], (head["measured"] - head["left"]) *
                                            head["agg_est"] // head["measured"])
            if head["left"] <= 0:
                dut.s_progress_done.value = 0
                self.inflight.popleft()
                head["retired"] = self.cycle
                self.retired.append(head)
                dut.s_retire_valid.value = 1
                dut.s_retire_ctx.value = head["ctx"]
                dut.s_retire_est.value = head["agg_est"]
                dut.s_retire_bound.value = head["agg_bound"]
                dut.s_retire_cycles.value = head["measured"]
                dut.s_retire_charge.value = head["charge"]
                dut.s_retire_beats.value = head["rd_beats"]
                if head["iv_close"]:
                    hold = self.half_hold.get(head["ctx"], 0)
                    self.half_release.append((self.cycle + 8 + hold, head["half"]))
                if head["layer_last"]:
                    self.done_queue.append((self.cycle + self.done_delay, head["ctx"]))
        dut.m_wu_ready.value = int(len(self.inflight) < self.slots)

        # Halves return to free some cycles after their interval closes
        for item in list(self.half_release):
            if item[0] <= self.cycle:
                self.half_release.remove(item)
                self.half_busy[item[1]] = False
        dut.half_free.value = sum((not busy) << h for h, busy in enumerate(self.half_busy))

        # Layer completions
        dut.done_valid.value = 0
        if self.done_queue and self.done_queue[0][0] <= self.cycle:
            _, ctx = self.done_queue.popleft()
            if not (self.kill >> ctx) & 1:
                dut.done_valid.value = 1
                dut.done_ctx.value = ctx
                self.dones.append((ctx, self.cycle))

        dut.wr_debt.value = self.wr_debt

    def reset_models(self):
        """Drop everything in flight, as a reset of the memory and engines would."""
        self.port_queue = [[], []]
        self.inflight.clear()
        for queue in self.pending_reads:
            queue.clear()
        self.rd_reserved = [0] * NCTX
        self.half_busy = [False, False]
        self.half_owner = [None, None]
        self.half_release = []
        self.opens = []
        self.done_queue.clear()
        self.units = []
        self.faults = []
        self.dones = []
        self.open = 0
        self.kill = 0
        self.tail = [0] * NCTX
        self.drive_config()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        self.dut._log.error("%d work units, faults %s, ring head %#x, idle %#x", len(self.units),
                            self.faults, int(self.dut.ring_head.value), int(self.dut.idle.value))
        raise AssertionError(f"timed out after {limit} cycles waiting for {what}")

    def idle(self, ctx):
        return (int(self.dut.idle.value) >> ctx) & 1


def write_graph(env, offset, colptr):
    env.write_words(offset, colptr)


def random_colptr(rng, nv, degree, hubs=(), start=0, empty_rate=0.1):
    colptr = [start]
    for v in range(nv):
        if v in hubs:
            d = hubs[v]
        elif rng.random() < empty_rate:
            d = 0
        else:
            d = rng.randint(0, 2 * degree)
        colptr.append(colptr[-1] + d)
    return colptr
