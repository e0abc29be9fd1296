"""Bench models around bw_comb: bw_pipe, the weights window and bw_post"""

import random
import re
from collections import deque
from pathlib import Path

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import Descriptor, arith, regs

DEFS = Path(__file__).resolve().parents[3] / "rtl" / "bw_defs.vh"

# Free read beats per context on rd_avail, as bw_marb reports an unlimited bucket
AVAIL_W = 20
OPEN_BEATS = (1 << (AVAIL_W - 1)) - 1


def read_fields():
    """Field positions of the info vector and descriptor from the shared definitions."""
    fields = {}
    for line in DEFS.read_text().splitlines():
        match = re.match(r"`define\s+(BW_\w+)\s+(\d+)(?::(\d+))?\s*$", line.strip())
        if match:
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (high, low)
    return fields


FIELDS = read_fields()
INFO_W = FIELDS["BW_WUI_W"][0]

# Array rows (elements per row read, vertices per group) and tile columns, taken from the ports
ROWS = 32
TILE = 64


def use_sizes(dut):
    """Take the array shape from the port widths, so the bench runs at full and reduced sizes."""
    global ROWS, TILE
    ROWS = len(dut.s_cr_data) // 64
    TILE = len(dut.m_tile_data) // 64
    dut._log.info("bw_comb with %d array rows and %d tile columns", ROWS, TILE)


def put(vector, name, value):
    high, low = FIELDS[name]
    width = high - low + 1
    assert 0 <= value < (1 << width), f"{name} does not fit"
    return vector | (value << low)


def make_info(desc, ctx, seq, iv_base, end_vertex, ring_idx=0, layer_last=1, half=0):
    info = int.from_bytes(desc.encode(), "little")
    info = put(info, "BW_WUI_CTX", ctx)
    info = put(info, "BW_WUI_HALF", half)
    info = put(info, "BW_WUI_RING_IDX", ring_idx)
    info = put(info, "BW_WUI_IV_BASE", iv_base)
    info = put(info, "BW_WUI_END_VERTEX", end_vertex)
    info = put(info, "BW_WUI_IV_CLOSE", 1)
    info = put(info, "BW_WUI_LAYER_LAST", layer_last)
    info = put(info, "BW_WUI_LAYER_SEQ", seq)
    return info


def pack(values, bits):
    mask = (1 << bits) - 1
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & mask) << (bits * index)
    return word


def unpack(word, bits, count, signed=True):
    mask = (1 << bits) - 1
    out = []
    for index in range(count):
        value = (word >> (bits * index)) & mask
        if signed and value >> (bits - 1):
            value -= 1 << bits
        out.append(value)
    return out


class Interval:
    """One interval: its aggregated rows, weights and the expected tile beats."""

    def __init__(self, rng, ctx, seq, flen_in, flen_out, vertices, agg=regs.AGG_SUM,
                 iv_base=0, w=0x1000, bias=0x200000, agg_mult=None, agg_shift=None,
                 weights=None, bias_values=None, acc_range=1 << 20):
        self.ctx = ctx
        self.seq = seq
        self.flen_in = flen_in
        self.flen_out = flen_out
        self.vertices = vertices
        self.iv_base = iv_base
        if agg_mult is None:
            agg_mult = rng.randrange(1, 1 << 16)
        if agg_shift is None:
            agg_shift = rng.randrange(16, 40) if agg != regs.AGG_MEAN else rng.randrange(4, 20)
        self.desc = Descriptor(agg=agg, nv=iv_base + vertices, flen_in=flen_in, flen_out=flen_out,
                               agg_mult=agg_mult, agg_shift=agg_shift, w=w, bias=bias,
                               x_in=0, x_out=0, act=regs.ACT_RELU, out_mult=1)
        self.pad = 32 * ((flen_in + 31) // 32)
        if agg == regs.AGG_MEAN:
            self.counts = np.array([rng.choice([0, 1, 2, 3, 7, 25, 1000]) for _ in range(vertices)])
            acc = np.zeros((vertices, self.pad), dtype=np.int64)
            for vertex, count in enumerate(self.counts):
                limit = 128 * int(count)
                acc[vertex] = [rng.randint(-limit, max(limit - count, 0)) for _ in range(self.pad)]
        else:
            self.counts = np.array([rng.randrange(0, 50) for _ in range(vertices)])
            acc = np.array([[rng.randint(-acc_range, acc_range) for _ in range(self.pad)]
                            for _ in range(vertices)], dtype=np.int64).reshape(vertices, self.pad)
        # Elements past flen_in hold junk that the design must ignore
        self.acc = acc
        self.weights = weights if weights is not None else np.array(
            [[rng.randint(-128, 127) for _ in range(flen_out)] for _ in range(flen_in)], dtype=np.int64)
        self.bias_values = bias_values if bias_values is not None else np.array(
            [rng.randint(-(1 << 31), (1 << 31) - 1) for _ in range(flen_out)], dtype=np.int64)
        self.h = self.reduce()
        self.y = self.h.astype(np.int64) @ self.weights.astype(np.int64)

    def reduce(self):
        acc = self.acc[:, :self.flen_in]
        out = np.zeros_like(acc)
        for vertex in range(self.vertices):
            if self.desc.agg == regs.AGG_MEAN:
                count = int(self.counts[vertex])
                if count == 0:
                    value = np.zeros(self.flen_in, dtype=np.int64)
                else:
                    value = arith.rshift_away(acc[vertex] * arith.recip(count), 17)
            else:
                value = acc[vertex]
            out[vertex] = arith.sat(arith.rshift_away(value * self.desc.agg_mult, self.desc.agg_shift), 8)
        return out

    def info(self, half=0):
        return make_info(self.desc, self.ctx, self.seq, self.iv_base, self.iv_base + self.vertices, half=half)

    def passes(self):
        return [self.expected_beats()]

    def expected_beats(self):
        beats = []
        tiles = (self.flen_out + TILE - 1) // TILE
        groups = (self.vertices + ROWS - 1) // ROWS
        for group in range(groups):
            rows = range(ROWS * group, min(ROWS * group + ROWS, self.vertices))
            for tile in range(tiles):
                for row in rows:
                    columns = range(TILE * tile, min(TILE * tile + TILE, self.flen_out))
                    data = [int(self.y[row][col]) for col in columns]
                    bias = [int(self.bias_values[col]) for col in columns]
                    last = group == groups - 1 and tile == tiles - 1 and row == rows[-1]
                    beats.append((self.iv_base + row, TILE * tile, data, bias, last))
        return beats

    def write_memory(self, memory):
        weight_bytes = (self.weights.astype(np.int8).reshape(-1)).tobytes()
        memory.write(self.ctx, self.desc.w, weight_bytes)
        memory.write(self.ctx, self.desc.bias, self.bias_values.astype("<i4").tobytes())


class Memory:
    """Weights window of each context, answering reads out of order on two ports."""

    def __init__(self, rng, latency=(4, 40)):
        self.rng = rng
        self.latency = latency
        self.data = {}
        self.pending = []
        self.reads = 0
        self.beats_read = 0

    def write(self, ctx, offset, payload):
        beats = self.data.setdefault(ctx, {})
        done = 0
        while done < len(payload):
            beat, at = divmod(offset + done, 64)
            size = min(64 - at, len(payload) - done)
            beats.setdefault(beat, bytearray(64))[at:at + size] = payload[done:done + size]
            done += size

    def beat(self, ctx, beat):
        return int.from_bytes(self.data.get(ctx, {}).get(beat, bytes(64)), "little")

    def request(self, cycle, ctx, offset, two, tag):
        assert offset % 64 == 0, "read offset not beat aligned"
        if two:
            assert offset % 128 == 0, "two-beat read not 128-byte aligned"
        self.reads += 1
        port = self.rng.randrange(2)
        due = cycle + self.rng.randint(*self.latency)
        beats = deque((offset // 64 + index, index) for index in range(2 if two else 1))
        self.pending.append([due, port, ctx, tag, beats])

    def respond(self, cycle):
        """Pick at most one due beat per port."""
        out = [None, None]
        self.rng.shuffle(self.pending)
        for entry in self.pending:
            due, port, ctx, tag, beats = entry
            if due <= cycle and out[port] is None:
                beat, index = beats.popleft()
                out[port] = (ctx, tag, index, self.beat(ctx, beat))
                self.beats_read += 1
        self.pending = [entry for entry in self.pending if entry[4]]
        return out


class CombBench:
    """Drives bw_comb cycle by cycle from the falling edge."""

    def __init__(self, dut, seed, cr_ready=0.8, rd_ready=0.8, tile_ready=0.8):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = Memory(self.rng)
        self.cr_ready = cr_ready
        self.rd_ready = rd_ready
        self.tile_ready = tile_ready
        use_sizes(dut)
        self.cycle = 0
        self.offers = deque()
        # Intervals opened in a pipe half ahead of their offer, as bw_pipe shows them on s_ivopen
        self.early_open = True
        self.open_halves = {}
        self.halves = {}
        self.pipe_answers = [deque(), deque()]
        self.expected = {}
        self.received = []
        self.releases = []
        self.errors = []
        self.kill = 0
        self.killed_drops = {}
        self.reads_by_ctx = {}
        self.first_read = {}
        self.reset_cycles = 0
        self.first_offer_cycle = None
        self.hdone_due = deque()
        self.hdone_delay = 20
        self.hidden_reads = 0
        self.hdone_sent = []
        self.held = set()
        self.avail_word = 0
        # Optional model of the output buffer: a function giving the tile streams it takes this cycle
        self.tile_gate = None

    async def start(self):
        dut = self.dut
        clock = Clock(dut.clk, 2, unit="ns")
        clock.start()
        dut.rst_n.value = 0
        dut.ctx_kill.value = 0
        dut.s_iv_valid.value = 0
        dut.s_iv_half.value = 0
        dut.s_iv_info.value = 0
        dut.s_ivopen_valid.value = 0
        dut.s_ivopen_half.value = 0
        dut.s_ivopen_info.value = 0
        dut.m_cr_ready.value = 0
        dut.s_cr_valid.value = 0
        dut.s_cr_data.value = 0
        dut.s_cr_data_upper.value = 0
        dut.s_cr_count.value = 0
        dut.m_rd_ready.value = 0
        self.open_reads()
        dut.rd_avail.value = self.avail_word
        for port in (0, 1):
            getattr(dut, f"s_rsp{port}_valid").value = 0
            getattr(dut, f"s_rsp{port}_ctx").value = 0
            getattr(dut, f"s_rsp{port}_tag").value = 0
            getattr(dut, f"s_rsp{port}_beat").value = 0
            getattr(dut, f"s_rsp{port}_err").value = 0
            getattr(dut, f"s_rsp{port}_data").value = 0
        dut.m_tile_ready.value = 0
        dut.s_hdone_valid.value = 0
        dut.s_hdone_half.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def open_reads(self, limited=()):
        """Report free read beats as bw_marb does from the next cycle: none for the limited contexts, an
        unlimited bucket for the rest."""
        self.avail_word = 0
        for ctx in range(8):
            if ctx not in limited:
                self.avail_word |= OPEN_BEATS << (AVAIL_W * ctx)

    def reset(self, cycles=3):
        """Reset the design and the bench models together, as the memory ports require."""
        self.reset_cycles = cycles
        self.offers.clear()
        self.open_halves.clear()
        self.halves.clear()
        for answers in self.pipe_answers:
            answers.clear()
        self.memory.pending.clear()
        self.expected.clear()
        self.hdone_due.clear()
        self.held.clear()

    def offer(self, interval, half):
        interval.write_memory(self.memory)
        self.offers.append((interval, half))

    async def step(self):
        """Drive one cycle at the falling edge and record the handshakes of the coming rising edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        rng = self.rng

        # Open the next interval in its half once bw_comb has released the half, in offer order. An offer
        # may follow its open in the same cycle.
        dut.s_ivopen_valid.value = 0
        if self.early_open:
            opened = set(id(interval) for interval in self.open_halves.values())
            for interval, half in self.offers:
                if id(interval) in opened:
                    continue
                if half not in self.held and half not in self.open_halves:
                    dut.s_ivopen_valid.value = 1
                    dut.s_ivopen_half.value = half
                    dut.s_ivopen_info.value = interval.info(half)
                    self.open_halves[half] = interval
                break

        # Interval offer, as bw_pipe makes it: only for a half that bw_comb does not hold
        if self.offers and self.offers[0][1] not in self.held and \
                (not self.early_open or self.open_halves.get(self.offers[0][1]) is self.offers[0][0]):
            interval, half = self.offers[0]
            dut.s_iv_valid.value = 1
            dut.s_iv_half.value = half
            dut.s_iv_info.value = interval.info(half)
        else:
            dut.s_iv_valid.value = 0

        # Row answers from the pipe model, one lane per side
        valid, data_word, upper_word, count_word = 0, 0, 0, 0
        for lane, answers in enumerate(self.pipe_answers):
            if answers and answers[0][0] <= self.cycle:
                _, data, upper, count = answers.popleft()
                valid |= 1 << lane
                data_word |= data << (32 * ROWS * lane)
                upper_word |= upper << (32 * ROWS * lane)
                count_word |= count << (24 * lane)
        dut.s_cr_valid.value = valid
        dut.s_cr_data.value = data_word
        dut.s_cr_data_upper.value = upper_word
        dut.s_cr_count.value = count_word

        # Weight beats
        for port, answer in enumerate(self.memory.respond(self.cycle)):
            valid = getattr(dut, f"s_rsp{port}_valid")
            if answer is None:
                valid.value = 0
                continue
            ctx, tag, index, data = answer
            valid.value = 1
            getattr(dut, f"s_rsp{port}_ctx").value = ctx
            getattr(dut, f"s_rsp{port}_tag").value = tag
            getattr(dut, f"s_rsp{port}_beat").value = index
            getattr(dut, f"s_rsp{port}_data").value = data

        # Hidden rows written back, as bw_post reports them
        if self.hdone_due and self.hdone_due[0][0] <= self.cycle:
            _, half, ctx = self.hdone_due.popleft()
            dut.s_hdone_valid.value = 1
            dut.s_hdone_half.value = half
            self.hdone_sent.append((self.cycle, half, ctx))
        else:
            dut.s_hdone_valid.value = 0

        dut.m_cr_ready.value = sum(int(rng.random() < self.cr_ready) << lane for lane in (0, 1))
        dut.m_rd_ready.value = int(rng.random() < self.rd_ready)
        dut.rd_avail.value = self.avail_word
        tile_ready = sum(int(rng.random() < self.tile_ready) << lane for lane in (0, 1))
        if self.tile_gate:
            tile_ready &= self.tile_gate()
        dut.m_tile_ready.value = tile_ready
        dut.ctx_kill.value = self.kill
        if self.reset_cycles:
            self.reset_cycles -= 1
            dut.rst_n.value = 0
            await ReadOnly()
            return
        dut.rst_n.value = 1

        await ReadOnly()
        self.observe()

    def observe(self):
        dut = self.dut
        if int(dut.s_iv_valid.value) and int(dut.s_iv_ready.value):
            self.first_offer_cycle = self.first_offer_cycle or self.cycle
            interval, half = self.offers.popleft()
            self.open_halves.pop(half, None)
            self.halves[half] = interval
            self.held.add(half)
            interval.half = half
            for number, beats in enumerate(interval.passes()):
                self.expected.setdefault((interval.ctx, number), deque()).extend(
                    (interval, beat) for beat in beats)

        cr_fire = int(dut.m_cr_valid.value) & int(dut.m_cr_ready.value)
        for lane in (0, 1):
            if (cr_fire >> lane) & 1:
                self.row_read(lane)

        if int(dut.m_release_valid.value):
            self.releases.append((self.cycle, int(dut.m_release_half.value)))
            self.held.discard(int(dut.m_release_half.value))

        if int(dut.m_rd_valid.value) and int(dut.m_rd_ready.value):
            ctx = int(dut.m_rd_ctx.value)
            if int(dut.m_rd_win.value) != 2:
                self.errors.append(f"cycle {self.cycle}: weight read names window {int(dut.m_rd_win.value)}")
            self.reads_by_ctx[ctx] = self.reads_by_ctx.get(ctx, 0) + 1
            self.first_read.setdefault(ctx, self.cycle)
            self.memory.request(self.cycle, ctx, int(dut.m_rd_offset.value), int(dut.m_rd_two.value),
                                int(dut.m_rd_tag.value))

        tile_fire = int(dut.m_tile_valid.value) & int(dut.m_tile_ready.value)
        for lane in (0, 1):
            if (tile_fire >> lane) & 1:
                self.check_beat(lane)

    def row_read(self, lane):
        dut = self.dut
        if True:
            half = (int(dut.m_cr_half.value) >> lane) & 1
            vertex = (int(dut.m_cr_vertex.value) >> (10 * lane)) & 0x3FF
            group_bits = len(dut.m_cr_group) // 2
            group = (int(dut.m_cr_group.value) >> (group_bits * lane)) & ((1 << group_bits) - 1)
            hidden = (int(dut.m_cr_hidden.value) >> lane) & 1
            if half != lane:
                self.errors.append(f"cycle {self.cycle}: side {lane} read half {half}")
            interval = self.halves.get(half)
            width = getattr(interval, "hidden", 0) if hidden else getattr(interval, "flen_in", 0)
            if interval is None or vertex >= interval.vertices or ROWS * group >= width:
                self.errors.append(f"cycle {self.cycle}: row read half {half} vertex {vertex} group {group} "
                                   f"hidden {hidden} out of range")
                data, upper, count = 0, 0, 0
            elif hidden:
                self.hidden_reads += 1
                row = interval.hidden_words[vertex]
                data = pack(row[ROWS * group:ROWS * group + ROWS], 32)
                upper = pack(row[ROWS * group + ROWS:ROWS * group + 2 * ROWS], 32)
                count = 0
            else:
                row = interval.acc[vertex]
                data = pack(row[ROWS * group:ROWS * group + ROWS], 32)
                upper = pack(row[ROWS * group + ROWS:ROWS * group + 2 * ROWS], 32)
                count = int(interval.counts[vertex])
            # Like bw_pipe, answer with the named block and the one after it, zero past the row
            self.pipe_answers[lane].append((self.cycle + 3, data, upper, count))

    def check_beat(self, lane):
        dut = self.dut
        info = (int(dut.m_tile_info.value) >> (INFO_W * lane)) & ((1 << INFO_W) - 1)
        high, low = FIELDS["BW_WUI_CTX"]
        ctx = (info >> low) & ((1 << (high - low + 1)) - 1)
        vertex = (int(dut.m_tile_vertex.value) >> (24 * lane)) & 0xFFFFFF
        col = (int(dut.m_tile_col.value) >> (11 * lane)) & 0x7FF
        last = (int(dut.m_tile_iv_last.value) >> lane) & 1
        second = (int(dut.m_tile_pass.value) >> lane) & 1
        self.received.append((self.cycle, ctx, vertex, col, last, lane))
        if (self.kill >> ctx) & 1:
            self.killed_drops[ctx] = self.killed_drops.get(ctx, 0) + 1
            return
        queue = self.expected.get((ctx, second))
        if not queue:
            self.errors.append(f"cycle {self.cycle}: unexpected beat ctx {ctx} pass {second} vertex {vertex} col {col}")
            return
        interval, (e_vertex, e_col, e_data, e_bias, e_last) = queue.popleft()
        if second == 0 and e_last and getattr(interval, "hidden", 0):
            self.hdone_due.append((self.cycle + self.hdone_delay, interval.half, ctx))
        data = unpack(int(dut.m_tile_data.value) >> (32 * TILE * lane), 32, TILE)
        bias = unpack(int(dut.m_tile_bias.value) >> (32 * TILE * lane), 32, TILE)
        where = f"ctx {ctx} vertex {vertex} col {col}"
        if (vertex, col, last) != (e_vertex, e_col, e_last):
            self.errors.append(f"cycle {self.cycle}: beat {where} last {last}, expected vertex {e_vertex} col {e_col} last {e_last}")
            return
        width = len(e_data)
        if data[:width] != e_data:
            bad = [index for index in range(width) if data[index] != e_data[index]]
            self.errors.append(f"cycle {self.cycle}: {where} data differs in lanes {bad[:8]}: "
                               f"got {[data[i] for i in bad[:4]]} expected {[e_data[i] for i in bad[:4]]}")
        if any(data[width:]):
            self.errors.append(f"cycle {self.cycle}: {where} lanes past flen_out not zero")
        if bias[:width] != e_bias:
            self.errors.append(f"cycle {self.cycle}: {where} bias differs")
        if ((info >> FIELDS["BW_WUI_IV_BASE"][1]) & 0xFFFFFF) != interval.iv_base:
            self.errors.append(f"cycle {self.cycle}: {where} carries the wrong info")

    def outstanding(self):
        return sum(len(queue) for (ctx, _), queue in self.expected.items() if not (self.kill >> ctx) & 1)

    async def run_until_done(self, limit, log=None):
        """Run until every offered interval is drained; the cycle limit is the watchdog."""
        start = self.cycle
        while self.offers or self.outstanding():
            await self.step()
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: {self.outstanding()} beats still expected after {limit} cycles")
            if self.errors:
                break
            if log and (self.cycle - start) % 5000 == 0:
                log.info("cycle %d, %d beats outstanding", self.cycle, self.outstanding())
        for _ in range(30):
            await self.step()
        return self.cycle - start


def f32_specials(rng, shape, rate):
    """Binary32 sums near one, with NaN, infinities, signed zeros and subnormals at the given rate."""
    values = arith.f32_bits(np.array([[rng.gauss(0, 4) for _ in range(shape[1])] for _ in range(shape[0])],
                                     dtype=np.float32))
    pool = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x00000005,
            0x807FFFFF, 0x3F808000, 0x7F7FFFFF]
    for row in range(shape[0]):
        for col in range(shape[1]):
            if rng.random() < rate:
                values[row][col] = pool[rng.randrange(len(pool))]
    return values.astype(np.uint32)


def bf16_specials(rng, shape, rate):
    """BF16 weights near one, with NaN, infinities, signed zeros and subnormals at the given rate."""
    values = arith.f32_to_bf16(np.array([[rng.gauss(0, 1) for _ in range(shape[1])] for _ in range(shape[0])],
                                        dtype=np.float32))
    pool = [0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x0001, 0x807F, 0x7F7F, 0x0080]
    for row in range(shape[0]):
        for col in range(shape[1]):
            if rng.random() < rate:
                values[row][col] = pool[rng.randrange(len(pool))]
    return values.astype(np.uint16)


def bf16_combination(h, weights):
    """y[v][j] from the first product on, one binary32 rounding per product and per sum, ascending k."""
    h32 = arith.bf16_to_f32(h)
    w32 = arith.bf16_to_f32(weights)
    y = arith.fmul(h32[:, 0:1], w32[0][None, :])
    for k in range(1, h.shape[1]):
        y = arith.fadd(y, arith.fmul(h32[:, k:k + 1], w32[k][None, :]))
    return arith.f32_bits(y).astype(np.int64)


class FloatInterval(Interval):
    """A BF16 interval: binary32 aggregated rows, BF16 weights, binary32 bias and sums."""

    def __init__(self, rng, ctx, seq, flen_in, flen_out, vertices, agg=regs.AGG_SUM,
                 iv_base=0, w=0x1000, bias=0x200000, weights=None, bias_values=None, specials=0.0):
        self.ctx = ctx
        self.seq = seq
        self.flen_in = flen_in
        self.flen_out = flen_out
        self.vertices = vertices
        self.iv_base = iv_base
        self.desc = Descriptor(agg=agg, fmt=regs.FMT_BF16, nv=iv_base + vertices, flen_in=flen_in,
                               flen_out=flen_out, w=w, bias=bias, x_in=0, x_out=0, act=regs.ACT_RELU)
        self.pad = 32 * ((flen_in + 31) // 32)
        self.counts = np.array([rng.choice([0, 1, 2, 3, 7, 25, 1000, 12345]) if agg == regs.AGG_MEAN
                                else rng.randrange(0, 50) for _ in range(vertices)])
        self.acc = f32_specials(rng, (vertices, self.pad), specials).astype(np.int64)
        self.weights = weights if weights is not None else bf16_specials(rng, (flen_in, flen_out), specials)
        self.bias_values = bias_values if bias_values is not None else np.array(
            [rng.randint(-(1 << 31), (1 << 31) - 1) for _ in range(flen_out)], dtype=np.int64)
        self.h = self.reduce()
        bits = bf16_combination(self.h, self.weights)
        self.y = np.where(bits >= 1 << 31, bits - (1 << 32), bits)

    def reduce(self):
        values = arith.bits_f32(self.acc[:, :self.flen_in].astype(np.uint32))
        if self.desc.agg == regs.AGG_MEAN:
            for vertex in range(self.vertices):
                count = int(self.counts[vertex])
                if count == 0:
                    values[vertex] = np.float32(0.0)
                else:
                    values[vertex] = arith.fmul(values[vertex], arith.fp32_recip(count))
        return arith.f32_to_bf16(values)

    def write_memory(self, memory):
        memory.write(self.ctx, self.desc.w, self.weights.astype("<u2").reshape(-1).tobytes())
        memory.write(self.ctx, self.desc.bias, self.bias_values.astype("<i4").tobytes())


class ChainedInterval:
    """A chained interval: the first pass of base, then its hidden rows times a second matrix."""

    def __init__(self, rng, base, flen_out2, w2, bias2, weights2=None, bias2_values=None):
        self.base = base
        self.rng = rng
        self.ctx = base.ctx
        self.seq = base.seq
        self.vertices = base.vertices
        self.iv_base = base.iv_base
        self.flen_in = base.flen_in
        self.acc = base.acc
        self.counts = base.counts
        self.hidden = base.flen_out
        self.half = 0
        bf16 = base.desc.fmt == regs.FMT_BF16
        base.desc.mlp_next = 1
        base.desc.hidden = self.hidden
        self.desc2 = Descriptor(agg=base.desc.agg, fmt=base.desc.fmt, chained=1, nv=base.desc.nv,
                                flen_in=self.hidden, flen_out=flen_out2, w=w2, bias=bias2, x_in=0, x_out=0,
                                act=regs.ACT_RELU, out_mult=1)
        pad = 32 * ((self.hidden + 31) // 32)
        # Hidden rows as bw_post writes them: INT8 sign-extended, BF16 in the high half; junk past the row
        second = Interval.__new__(Interval)
        second.ctx, second.seq, second.iv_base, second.vertices = self.ctx, self.seq, self.iv_base, self.vertices
        second.flen_in, second.flen_out, second.desc = self.hidden, flen_out2, self.desc2
        if bf16:
            values = bf16_specials(rng, (self.vertices, pad), 0.01)
            self.hidden_words = values.astype(np.int64) << 16
            second.weights = weights2 if weights2 is not None else bf16_specials(rng, (self.hidden, flen_out2), 0.01)
            bits = bf16_combination(values[:, :self.hidden], second.weights)
            second.y = np.where(bits >= 1 << 31, bits - (1 << 32), bits)
        else:
            values = np.array([[rng.randint(-128, 127) for _ in range(pad)] for _ in range(self.vertices)],
                              dtype=np.int64)
            self.hidden_words = values
            second.weights = weights2 if weights2 is not None else np.array(
                [[rng.randint(-128, 127) for _ in range(flen_out2)] for _ in range(self.hidden)], dtype=np.int64)
            second.y = values[:, :self.hidden] @ second.weights
        second.bias_values = bias2_values if bias2_values is not None else np.array(
            [rng.randint(-(1 << 31), (1 << 31) - 1) for _ in range(flen_out2)], dtype=np.int64)
        self.second = second

    def info(self, half=0):
        info = self.base.info(half)
        return put(info, "BW_WUI_DESC2", int.from_bytes(self.desc2.encode(), "little"))

    def passes(self):
        return [self.base.expected_beats(), self.second.expected_beats()]

    def write_memory(self, memory):
        self.base.write_memory(memory)
        if self.desc2.fmt == regs.FMT_BF16:
            memory.write(self.ctx, self.desc2.w, self.second.weights.astype("<u2").reshape(-1).tobytes())
        else:
            memory.write(self.ctx, self.desc2.w, self.second.weights.astype(np.int8).reshape(-1).tobytes())
        memory.write(self.ctx, self.desc2.bias, self.second.bias_values.astype("<i4").tobytes())
