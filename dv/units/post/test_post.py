"""bw_post unit tests: requantization, write coalescing and completion"""

import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from units.comb.comb_env import FIELDS, INFO_W, make_info, pack, put
from model import Descriptor, arith, regs
from model.layer import readout_bf16, readout_int8

# Vertices per group of bw_comb (+rows, 32 unless given) and values per tile beat (from the port width)
ROWS = 32
TILE = 64


def use_sizes(dut):
    """Take the beat width from the port and the group size from the bench, for full and reduced sizes."""
    global ROWS, TILE
    ROWS = int(cocotb.plusargs.get("rows", 32))
    TILE = len(dut.s_tile_data) // 64
    dut._log.info("bw_post with groups of %d vertices and %d values per beat", ROWS, TILE)


def float_patterns(rng, count):
    """Binary32 patterns weighted towards specials, subnormals, BF16 ties and cancellations."""
    pool = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x00800000,
            0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00000005, 0x807FFFFF, 0x3F7FFF80, 0x3F808000,
            0x3F818000, 0x3F808001]
    values = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.15:
            values.append(rng.choice(pool))
        elif pick < 0.85:
            values.append(rng.getrandbits(1) << 31 | rng.randint(118, 132) << 23 | rng.getrandbits(23))
        else:
            values.append(rng.getrandbits(32))
    return values


def post_bf16(y_bits, bias_bits, relu):
    """Bias in binary32 with subnormal operands as zero, ReLU, then BF16 rounding."""
    y = arith.canon(arith.bits_f32(np.asarray(y_bits, dtype=np.uint32)))
    bias = arith.canon(arith.bits_f32(np.asarray(bias_bits, dtype=np.uint32)))
    z = arith.fadd(y, bias[None, :])
    if relu:
        negative = ~np.isnan(z) & ((z < 0) | ((z == 0) & np.signbit(z)))
        z = np.where(negative, np.float32(0.0), z).astype(np.float32)
    return arith.f32_to_bf16(z)


def post_int8(y, bias, desc):
    z = arith.sat(y + bias[None, :], 32)
    o = arith.sat(arith.rshift_away(z * desc.out_mult, desc.out_shift), 8)
    if desc.act == regs.ACT_RELU:
        o = np.maximum(o, 0)
    return o.astype(np.int8)


class Stage:
    """Accumulator sums of one combination pass and the outputs they must produce."""

    def __init__(self, rng, desc, vertices):
        flen = desc.flen_out
        self.float = desc.fmt == regs.FMT_BF16
        if self.float:
            self.y = np.array(float_patterns(rng, vertices * flen), dtype=np.uint32).reshape(vertices, flen)
            # Let some sums cancel their bias exactly or nearly
            self.bias = np.array(float_patterns(rng, flen), dtype=np.uint32)
            for vertex in range(0, vertices, 3):
                column = rng.randrange(flen)
                self.y[vertex][column] = self.bias[column] ^ 0x80000000 ^ rng.randrange(3)
            self.out = post_bf16(self.y, self.bias, desc.act == regs.ACT_RELU)
        else:
            self.y = np.array([[rng.randint(-(1 << 31), (1 << 31) - 1) if rng.random() < 0.05
                                else rng.randint(-(1 << 22), 1 << 22) for _ in range(flen)]
                               for _ in range(vertices)], dtype=np.int64)
            self.bias = np.array([rng.randint(-(1 << 20), 1 << 20) for _ in range(flen)], dtype=np.int64)
            self.out = post_int8(self.y, self.bias, desc)

    def beat(self, row, col):
        width = min(TILE, self.y.shape[1] - col)
        return (pack(list(self.y[row][col:col + width]), 32), pack(list(self.bias[col:col + width]), 32))


class Layer:
    """Tile beats of one layer, or of a chained pair, and the bytes and hidden rows they must produce."""

    def __init__(self, rng, ctx, flen_out, vertices, iv_size, x_out, ring_idx, act=regs.ACT_RELU,
                 readout=regs.RO_NONE, ro_first=0, ro_last=0, ro_ptr=0, fmt=regs.FMT_INT8, half=0,
                 hidden=0, hidden_act=regs.ACT_RELU, halves=None):
        self.ctx = ctx
        self.flen_out = flen_out
        self.vertices = vertices
        self.x_out = x_out
        self.ring_idx = ring_idx
        self.fmt = fmt
        self.half = half
        self.esize = 2 if fmt == regs.FMT_BF16 else 1
        self.desc = Descriptor(fmt=fmt, nv=vertices, flen_in=1, flen_out=flen_out,
                               out_mult=rng.randrange(1, 1 << 16), out_shift=rng.randrange(8, 28), act=act,
                               x_out=x_out, readout=readout, ro_first=ro_first, ro_last=ro_last, ro_ptr=ro_ptr)
        self.first = None
        if hidden:
            # The first descriptor writes hidden rows; the chained one carries the output fields
            self.first = Descriptor(fmt=fmt, mlp_next=1, hidden=hidden, nv=vertices, flen_in=1, flen_out=hidden,
                                    out_mult=rng.randrange(1, 1 << 16), out_shift=rng.randrange(8, 28),
                                    act=hidden_act, x_out=0x7FFF0000)
            self.hidden_stage = Stage(rng, self.first, vertices)
        self.stage = Stage(rng, self.desc, vertices)
        self.out = self.stage.out
        self.readout_row = None
        if readout != regs.RO_NONE:
            if fmt == regs.FMT_BF16:
                self.readout_row = readout_bf16(self.out, readout, ro_first, ro_last)
            else:
                self.readout_row = readout_int8(self.out, readout, ro_first, ro_last)
        self.hidden_intervals = deque()
        self.beats = deque()
        # Intervals go to half, or in turn to the halves listed
        bases = list(range(0, vertices, iv_size))
        for number, base in enumerate(bases):
            end = min(base + iv_size, vertices)
            if halves:
                half = halves[number % len(halves)]
            if hidden:
                info = make_info(self.first, ctx, 0, base, end, ring_idx=ring_idx,
                                 layer_last=int(number == len(bases) - 1), half=half)
                info = put(info, "BW_WUI_DESC2", int.from_bytes(self.desc.encode(), "little"))
                self.add_pass(info, self.hidden_stage, base, end, 0)
                self.beats.append(("hdone", half))
                # Lanes are enabled in groups of 16, so the padding of a row gets the output of zero sums
                if fmt == regs.FMT_BF16:
                    pad = int(post_bf16(np.zeros((1, 1), np.uint32), np.zeros(1, np.uint32),
                                        hidden_act == regs.ACT_RELU)[0][0]) << 16
                else:
                    pad = int(post_int8(np.zeros((1, 1), np.int64), np.zeros(1, np.int64), self.first)[0][0]) & 0xFF
                expected = {}
                for vertex in range(base, end):
                    for column in range(-(-hidden // 16) * 16):
                        if column >= hidden:
                            word = pad
                        elif fmt == regs.FMT_BF16:
                            word = int(self.hidden_stage.out[vertex][column]) << 16
                        else:
                            word = int(self.hidden_stage.out[vertex][column]) & 0xFFFFFFFF
                        expected[(vertex - base, column)] = word
                self.hidden_intervals.append((half, expected))
            else:
                info = make_info(self.desc, ctx, 0, base, end, ring_idx=ring_idx,
                                 layer_last=int(number == len(bases) - 1), half=half)
            self.add_pass(info, self.stage, base, end, 1)

    def add_pass(self, info, stage, base, end, number):
        flen = stage.y.shape[1]
        for group in range(base, end, ROWS):
            rows = range(group, min(group + ROWS, end))
            for col in range(0, flen, TILE):
                for row in rows:
                    data, bias = stage.beat(row, col)
                    last = int(group + ROWS >= end and col + TILE >= flen and row == rows[-1])
                    self.beats.append((info, row, col, data, bias, last, number))

    def expected_bytes(self):
        out = {}
        for vertex in range(self.vertices):
            for col in range(self.flen_out):
                value = int(self.out[vertex][col]) & (0xFFFF if self.esize == 2 else 0xFF)
                for byte in range(self.esize):
                    out[self.x_out + self.esize * (self.flen_out * vertex + col) + byte] = (value >> (8 * byte)) & 0xFF
        if self.readout_row is not None:
            for col, value in enumerate(self.readout_row):
                for byte, part in enumerate((int(value) & 0xFFFFFFFF).to_bytes(4, "little")):
                    out[self.desc.ro_ptr + 4 * col + byte] = part
        return out


class PostBench:
    def __init__(self, dut, seed, tile_valid=0.8, wr_ready=0.7, wd_ready=0.7, hw_ready=0.7, interleave=False,
                 data_after=None):
        self.dut = dut
        use_sizes(dut)
        self.rng = random.Random(seed)
        self.tile_valid = tile_valid
        self.wr_ready = wr_ready
        self.wd_ready = wd_ready
        self.hw_ready = hw_ready
        self.interleave = interleave
        # Cycles after its request that a burst's data may be taken, or None for random ready
        self.data_after = data_after
        self.beat_cycles = []
        self.layers = deque()
        self.cycle = 0
        self.memory = {}
        self.bursts = deque()
        self.acks = []
        self.outstanding = {}
        self.dones = []
        self.errors = []
        self.kill = 0
        self.debt = 0
        self.slow = {}
        self.bursts_seen = 0
        self.reset_cycles = 0
        self.requests = []
        self.hidden = {0: {}, 1: {}}
        self.hidden_writes = []
        self.hdones = []
        self.hdone_count = [0, 0]
        self.hdone_used = [0, 0]
        self.offered = [None, None]
        self.error_ctx = None

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        dut.ctx_kill.value = 0
        dut.s_tile_valid.value = 0
        dut.s_tile_info.value = 0
        dut.s_tile_vertex.value = 0
        dut.s_tile_col.value = 0
        dut.s_tile_data.value = 0
        dut.s_tile_bias.value = 0
        dut.s_tile_iv_last.value = 0
        dut.s_tile_pass.value = 0
        dut.wr_debt.value = 0
        dut.m_hw_ready.value = 0
        dut.m_wr_ready.value = 0
        dut.m_wd_ready.value = 0
        for port in (0, 1):
            getattr(dut, f"s_wb{port}_valid").value = 0
            getattr(dut, f"s_wb{port}_ctx").value = 0
            getattr(dut, f"s_wb{port}_tag").value = 0
            getattr(dut, f"s_wb{port}_err").value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def ready_layers(self):
        """Layers whose next beat may go out: a pass-1 beat waits for the hdone of its half."""
        ready = []
        for layer in self.layers:
            while layer.beats and layer.beats[0][0] == "hdone":
                # A kill ends the wait for hdone, as it does in bw_comb
                if (self.kill >> layer.ctx) & 1:
                    layer.beats.popleft()
                elif self.hdone_count[layer.beats[0][1]] > self.hdone_used[layer.beats[0][1]]:
                    self.hdone_used[layer.beats[0][1]] += 1
                    layer.beats.popleft()
                else:
                    break
            if layer.beats:
                ready.append(layer)
        return ready

    @staticmethod
    def half_of(layer):
        """Half of the layer's next beat, from its info"""
        head = layer.beats[0]
        return head[1] if head[0] == "hdone" else (head[0] >> FIELDS["BW_WUI_HALF"][1]) & 1

    def queue(self, stream):
        """Layer whose next beat goes on the stream of its half."""
        if self.offered[stream] is not None:
            return self.offered[stream]
        ready = self.ready_layers()
        # Run the first layer of each half on its own stream, as the two sides of a split array do
        if self.interleave:
            ready = [layer for layer in ready if self.half_of(layer) == stream][:1]
        else:
            ready = [layer for layer in ready[:1] if self.half_of(layer) == stream]
        ready = [layer for layer in ready if layer.beats[0][0] != "hdone"]
        return self.rng.choice(ready) if ready else None

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        rng = self.rng
        words = {"valid": 0, "info": 0, "vertex": 0, "col": 0, "data": 0, "bias": 0, "iv_last": 0, "pass": 0}
        for stream in (0, 1):
            layer = self.queue(stream)
            if not layer or (self.offered[stream] is None and rng.random() >= self.tile_valid):
                continue
            info, row, col, data, bias, last, number = layer.beats[0]
            self.offered[stream] = layer
            words["valid"] |= 1 << stream
            words["info"] |= info << (INFO_W * stream)
            words["vertex"] |= row << (24 * stream)
            words["col"] |= col << (11 * stream)
            words["data"] |= data << (32 * TILE * stream)
            words["bias"] |= bias << (32 * TILE * stream)
            words["iv_last"] |= last << stream
            words["pass"] |= number << stream
        for name, value in words.items():
            getattr(dut, f"s_tile_{name}").value = value
        dut.m_wr_ready.value = int(rng.random() < self.wr_ready)
        if self.data_after is None:
            dut.m_wd_ready.value = int(rng.random() < self.wd_ready)
        else:
            dut.m_wd_ready.value = int(bool(self.bursts) and self.bursts[0][4] + self.data_after <= self.cycle)
        dut.m_hw_ready.value = int(rng.random() < self.hw_ready)
        dut.wr_debt.value = self.debt
        due = [ack for ack in self.acks if ack[0] <= self.cycle][:2]
        for port in (0, 1):
            valid = getattr(dut, f"s_wb{port}_valid")
            if port < len(due):
                self.acks.remove(due[port])
                valid.value = 1
                getattr(dut, f"s_wb{port}_ctx").value = due[port][1]
                getattr(dut, f"s_wb{port}_err").value = int(due[port][1] == self.error_ctx)
            else:
                valid.value = 0
                getattr(dut, f"s_wb{port}_err").value = 0
        dut.ctx_kill.value = self.kill
        if self.reset_cycles:
            self.reset_cycles -= 1
            dut.rst_n.value = 0
            await ReadOnly()
            return
        dut.rst_n.value = 1
        await ReadOnly()
        self.observe()

    def reset(self, cycles=3):
        """Reset the design with the write port models behind it."""
        self.reset_cycles = cycles
        self.layers.clear()
        self.bursts.clear()
        self.acks.clear()
        self.memory.clear()
        self.dones.clear()
        self.offered = [None, None]
        self.hidden = {0: {}, 1: {}}
        self.hdone_count = [0, 0]
        self.hdone_used = [0, 0]

    def observe(self):
        dut = self.dut
        fired = int(dut.s_tile_valid.value) & int(dut.s_tile_ready.value)
        for stream in (0, 1):
            if (fired >> stream) & 1:
                self.offered[stream].beats.popleft()
                self.offered[stream] = None
        if int(dut.m_hw_valid.value) and int(dut.m_hw_ready.value):
            self.observe_hidden()
        if int(dut.m_hdone_valid.value):
            half = int(dut.m_hdone_half.value)
            self.hdone_count[half] += 1
            self.hdones.append((self.cycle, half))
            self.check_interval(half)
        if int(dut.m_wr_valid.value) and int(dut.m_wr_ready.value):
            ctx = int(dut.m_wr_ctx.value)
            offset = int(dut.m_wr_offset.value)
            beats = int(dut.m_wr_len.value) + 1
            if offset % 64:
                self.errors.append(f"burst at {offset:#x} not beat aligned")
            if offset // 1024 != (offset + 64 * beats - 1) // 1024:
                self.errors.append(f"burst at {offset:#x} of {beats} beats crosses 1 KB")
            self.bursts.append([ctx, offset, beats, 0, self.cycle])
            self.requests.append((self.cycle, ctx))
            self.bursts_seen += 1
        if int(dut.m_wd_valid.value) and int(dut.m_wd_ready.value):
            if not self.bursts:
                self.errors.append("write data without a burst")
                return
            burst = self.bursts[0]
            ctx, offset, beats, sent = burst[:4]
            self.beat_cycles.append(self.cycle)
            # Bytes outside the strobes may be unknown, so decode the strobed ones only
            bits = str(dut.m_wd_data.value)
            strobe = int(dut.m_wd_strb.value)
            address = offset + 64 * sent
            for byte in range(64):
                if (strobe >> byte) & 1:
                    text = bits[len(bits) - 8 * byte - 8:len(bits) - 8 * byte]
                    key = (ctx, address + byte)
                    if key in self.memory:
                        self.errors.append(f"byte {address + byte:#x} of ctx {ctx} written twice")
                    if not set(text) <= {"0", "1"}:
                        self.errors.append(f"byte {address + byte:#x} of ctx {ctx} strobed with unknown data")
                        continue
                    self.memory[key] = int(text, 2)
            burst[3] += 1
            if int(dut.m_wd_last.value) != int(burst[3] == beats):
                self.errors.append(f"wlast wrong in burst at {offset:#x}")
            if burst[3] == beats:
                self.bursts.popleft()
                low, high = self.slow.get(ctx, (3, 30))
                self.acks.append((self.cycle + self.rng.randint(low, high), ctx))
        if int(dut.m_done_valid.value):
            ctx = int(dut.m_done_ctx.value)
            ring = int(dut.m_done_ring_idx.value)
            if any(ack[1] == ctx for ack in self.acks) or any(b[0] == ctx for b in self.bursts):
                self.errors.append(f"done of ctx {ctx} before its writes were acknowledged")
            self.dones.append((self.cycle, ctx, ring))

    def observe_hidden(self):
        dut = self.dut
        ctx = int(dut.m_hw_ctx.value)
        half = int(dut.m_hw_half.value)
        vertex = int(dut.m_hw_vertex.value)
        first = int(dut.m_hw_first.value)
        mask = int(dut.m_hw_mask.value)
        data = int(dut.m_hw_data.value)
        self.hidden_writes.append((self.cycle, ctx, half))
        for lane in range(TILE):
            if (mask >> (lane // 16)) & 1:
                key = (ctx, vertex, first + lane)
                if key in self.hidden[half]:
                    self.errors.append(f"hidden element {key} of half {half} written twice")
                self.hidden[half][key] = (data >> (32 * lane)) & 0xFFFFFFFF

    def check_interval(self, half):
        """Compare the hidden rows written to a half with its interval once hdone arrives."""
        # Rows a killed context wrote before its kill are left behind in the half and never checked
        written = {key: value for key, value in self.hidden[half].items() if not (self.kill >> key[0]) & 1}
        self.hidden[half] = {}
        contexts = {key[0] for key in written}
        if len(contexts) != 1:
            self.errors.append(f"hdone of half {half} after hidden writes of contexts {sorted(contexts)}")
            return
        ctx = contexts.pop()
        layer = next((layer for layer in self.layers if layer.ctx == ctx and layer.hidden_intervals), None)
        if layer is None:
            self.errors.append(f"hdone of half {half} for ctx {ctx}, which has no interval waiting")
            return
        expected_half, expected = layer.hidden_intervals.popleft()
        if expected_half != half:
            self.errors.append(f"ctx {ctx}: hdone on half {half}, expected half {expected_half}")
        seen = {(vertex, element): value for (_, vertex, element), value in written.items()}
        extra = sorted(set(seen) - set(expected))
        missing = sorted(set(expected) - set(seen))
        wrong = [key for key in expected if key in seen and seen[key] != expected[key]]
        if extra:
            self.errors.append(f"ctx {ctx}: {len(extra)} hidden elements outside the rows, first {extra[0]}")
        if missing:
            self.errors.append(f"ctx {ctx}: {len(missing)} hidden elements not written, first {missing[0]}")
        if wrong:
            key = wrong[0]
            self.errors.append(f"ctx {ctx}: {len(wrong)} hidden elements differ, first {key}: "
                               f"expected {expected[key]:#x}, seen {seen[key]:#x}")

    def check_hidden(self, layer):
        if layer.hidden_intervals:
            self.errors.append(f"ctx {layer.ctx}: {len(layer.hidden_intervals)} intervals without hdone")

    def report_stall(self):
        """Log what each layer and the input stage wait for."""
        dut = self.dut
        for layer in self.layers:
            head = layer.beats[0][:2] if layer.beats and layer.beats[0][0] == "hdone" else \
                (layer.beats[0][1:3] if layer.beats else None)
            self.dut._log.info("ctx %d: %d beats left, next %s", layer.ctx, len(layer.beats), head)
        buffer = dut.u_buffer
        for name in ("beat_valid", "alloc_block", "ro_armed_reg", "hw_room", "fold_stall", "beat_half", "beat_ctx",
                     "beat_span", "em_state_reg"):
            self.dut._log.info("%s = %s", name, getattr(dut, name).value)
        for name in ("big_reg", "open_reg", "region_empty", "beat_region", "beat_has_region", "issue_state_reg",
                     "issue_ready", "head_drop", "queue_level"):
            self.dut._log.info("%s = %s", name, getattr(buffer, name).value)
        for region in (0, 1):
            self.dut._log.info("region %d: head %s tail %s used %s owner %s", region, buffer.head_reg[region].value,
                               buffer.tail_reg[region].value, buffer.used_reg[region].value,
                               buffer.owner_reg[region].value)
        self.dut._log.info("complete %s live %s", buffer.group_complete_reg.value, buffer.group_live_reg.value)
        for slot in range(16):
            self.dut._log.info("slot %d: ctx %s span %s done %s", slot, buffer.group_ctx_reg[slot].value,
                               buffer.group_span_reg[slot].value, buffer.group_done_reg[slot].value)

    def check_memory(self, layer):
        # Layers of one context share its window, so check their bytes together
        expected = {}
        for other in self.layers:
            if other.ctx == layer.ctx:
                expected.update(other.expected_bytes())
        if layer not in self.layers:
            expected.update(layer.expected_bytes())
        written = {address: value for (ctx, address), value in self.memory.items() if ctx == layer.ctx}
        extra = sorted(set(written) - set(expected))
        missing = sorted(set(expected) - set(written))
        wrong = [a for a in expected if a in written and written[a] != expected[a]]
        if extra:
            self.errors.append(f"ctx {layer.ctx}: {len(extra)} bytes outside the rows written, first {extra[0]:#x}")
        if missing:
            self.errors.append(f"ctx {layer.ctx}: {len(missing)} bytes not written, first {missing[0]:#x}")
        if wrong:
            self.errors.append(f"ctx {layer.ctx}: {len(wrong)} bytes differ, first {wrong[0]:#x}")


async def run_layers(dut, seed, specs, limit=100000, **options):
    bench = PostBench(dut, seed, **options)
    await bench.start()
    for spec in specs:
        layer = Layer(bench.rng, **spec)
        bench.layers.append(layer)
        dut._log.info("layer ctx %d: flen_out %d, %d vertices, x_out %#x", layer.ctx, layer.flen_out,
                      layer.vertices, layer.x_out)
    start = bench.cycle
    while len(bench.dones) < len(specs):
        await bench.step()
        if bench.cycle - start > limit:
            bench.report_stall()
            raise AssertionError(f"watchdog: {len(bench.dones)} of {len(specs)} layers done after {limit} cycles")
        if bench.errors:
            break
    for _ in range(50):
        await bench.step()
    for layer in bench.layers:
        bench.check_memory(layer)
        if layer.first is not None:
            bench.check_hidden(layer)
    dut._log.info("%d bursts, %d hidden writes, %d completions after %d cycles", bench.bursts_seen,
                  len(bench.hidden_writes), len(bench.dones), bench.cycle - start)
    assert not bench.errors, "\n".join(bench.errors[:10])
    expected = sorted((layer.ctx, layer.ring_idx) for layer in bench.layers)
    assert sorted((ctx, ring) for _, ctx, ring in bench.dones) == expected, f"completions {bench.dones}"
    assert int(dut.idle.value) == 0xFF, "post not idle after the layers"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"
    return bench


@cocotb.test()
async def test_rows(dut):
    """Packed rows of odd lengths, intervals not aligned to groups"""
    await run_layers(dut, 1, [dict(ctx=1, flen_out=128, vertices=70, iv_size=40, x_out=0x10000, ring_idx=5),
                              dict(ctx=2, flen_out=63, vertices=45, iv_size=45, x_out=0x20080, ring_idx=9),
                              dict(ctx=3, flen_out=1, vertices=100, iv_size=33, x_out=0x30000, ring_idx=1),
                              dict(ctx=4, flen_out=65, vertices=33, iv_size=33, x_out=0x40000, ring_idx=2)])


@cocotb.test()
async def test_wide_rows(dut):
    """Rows of 1,023 and 1,024 bytes fill most of the buffer per group"""
    await run_layers(dut, 2, [dict(ctx=0, flen_out=1023, vertices=40, iv_size=40, x_out=0x100000, ring_idx=3),
                              dict(ctx=6, flen_out=1024, vertices=33, iv_size=33, x_out=0x200000, ring_idx=4)])


@cocotb.test()
async def test_kill(dut):
    """A killed context stops writing and completes nothing while the next layer completes"""
    bench = PostBench(dut, 3)
    await bench.start()
    victim = Layer(bench.rng, ctx=2, flen_out=200, vertices=90, iv_size=90, x_out=0x50000, ring_idx=7)
    other = Layer(bench.rng, ctx=5, flen_out=96, vertices=50, iv_size=25, x_out=0x60000, ring_idx=8)
    bench.layers.extend([victim, other])
    for _ in range(150):
        await bench.step()
    kill_cycle = bench.cycle
    dut._log.info("killing ctx 2 at cycle %d, %d beats of it left", kill_cycle, len(victim.beats))
    bench.kill = 1 << 2
    idle_cycle = None
    while not bench.dones or idle_cycle is None:
        await bench.step()
        if idle_cycle is None and (int(dut.idle.value) >> 2) & 1 and bench.cycle > kill_cycle + 2:
            idle_cycle = bench.cycle
        assert bench.cycle - kill_cycle < 50000, "watchdog: ctx 5 did not complete after the kill"
        assert not bench.errors, "\n".join(bench.errors[:10])
    bench.check_memory(other)
    assert not bench.errors, "\n".join(bench.errors[:10])
    late = [cycle for cycle, ctx in bench.requests if ctx == 2 and cycle > kill_cycle + 1]
    assert not late, f"ctx 2 bursts requested after the kill at cycles {late[:4]}"
    assert [ctx for _, ctx, _ in bench.dones] == [5], f"completions {bench.dones}"
    dut._log.info("ctx 2 idle %d cycles after the kill", idle_cycle - kill_cycle)
    assert idle_cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_write_error(dut):
    """A context whose writes get error responses completes nothing before or after its kill"""
    bench = PostBench(dut, 13)
    await bench.start()
    failed = Layer(bench.rng, ctx=3, flen_out=64, vertices=40, iv_size=40, x_out=0x70000, ring_idx=6)
    other = Layer(bench.rng, ctx=4, flen_out=96, vertices=50, iv_size=25, x_out=0x80000, ring_idx=2)
    bench.layers.extend([failed, other])
    bench.error_ctx = 3
    while failed.beats or any(ack[1] == 3 for ack in bench.acks) or any(b[0] == 3 for b in bench.bursts):
        await bench.step()
        assert bench.cycle < 50000, "watchdog: ctx 3 did not send its writes"
    for _ in range(200):
        await bench.step()
    dut._log.info("ctx 3 answered with errors by cycle %d, completions %s", bench.cycle, bench.dones)
    assert all(ctx != 3 for _, ctx, _ in bench.dones), f"completion after error responses: {bench.dones}"
    kill_cycle = bench.cycle
    bench.kill = 1 << 3
    for _ in range(4):
        await bench.step()
    bench.kill = 0
    while not any(ctx == 4 for _, ctx, _ in bench.dones):
        await bench.step()
        assert bench.cycle - kill_cycle < 50000, "watchdog: ctx 4 did not complete"
    for _ in range(200):
        await bench.step()
    bench.check_memory(other)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert [ctx for _, ctx, _ in bench.dones] == [4], f"completions {bench.dones}"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-traffic, then a layer whose first beat arrives in the first cycle after reset"""
    bench = PostBench(dut, 4, tile_valid=1.0)
    await bench.start()
    bench.layers.append(Layer(bench.rng, ctx=1, flen_out=128, vertices=64, iv_size=64, x_out=0x70000, ring_idx=1))
    for _ in range(100):
        await bench.step()
    bench.reset(3)
    for _ in range(3):
        await bench.step()
    assert int(dut.s_tile_ready.value) == 0 and int(dut.m_wr_valid.value) == 0 and int(dut.m_wd_valid.value) == 0, \
        "handshake active in reset"
    layer = Layer(bench.rng, ctx=3, flen_out=70, vertices=40, iv_size=40, x_out=0x80040, ring_idx=2)
    bench.layers.append(layer)
    await bench.step()
    assert int(dut.s_tile_valid.value) and int(dut.s_tile_ready.value), "first beat after reset not taken"
    while not bench.dones:
        await bench.step()
        assert bench.cycle < 50000, "watchdog: layer after reset did not complete"
    for _ in range(50):
        await bench.step()
    bench.check_memory(layer)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert [(ctx, ring) for _, ctx, ring in bench.dones] == [(3, 2)], f"completions {bench.dones}"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_readout(dut):
    """SUM, MEAN and MAX readout rows written before completion"""
    await run_layers(dut, 5, [
        dict(ctx=1, flen_out=100, vertices=70, iv_size=40, x_out=0x10000, ring_idx=3,
             readout=regs.RO_SUM, ro_first=5, ro_last=66, ro_ptr=0x18004, act=regs.ACT_NONE),
        dict(ctx=2, flen_out=63, vertices=40, iv_size=40, x_out=0x20000, ring_idx=4,
             readout=regs.RO_MEAN, ro_first=0, ro_last=39, ro_ptr=0x2803C, act=regs.ACT_NONE),
        dict(ctx=3, flen_out=1024, vertices=3, iv_size=3, x_out=0x30000, ring_idx=5,
             readout=regs.RO_MAX, ro_first=1, ro_last=1, ro_ptr=0x40000, act=regs.ACT_NONE),
        dict(ctx=4, flen_out=129, vertices=33, iv_size=33, x_out=0x50000, ring_idx=6,
             readout=regs.RO_MEAN, ro_first=2, ro_last=32, ro_ptr=0x58010),
    ])


@cocotb.test()
async def test_rows_past_4g(dut):
    """Output rows from x_out 0xFFFFFF80 and a readout row from 0xFFFFFFF0 are written past 4 GB"""
    await run_layers(dut, 12, [
        dict(ctx=1, flen_out=100, vertices=70, iv_size=40, x_out=0xFFFFFF80, ring_idx=3),
        dict(ctx=2, flen_out=129, vertices=33, iv_size=33, x_out=0x50000, ring_idx=6,
             readout=regs.RO_SUM, ro_first=2, ro_last=32, ro_ptr=0xFFFFFFF0, act=regs.ACT_NONE),
    ])


async def kill_trial(dut, bench, trial, wait, directed):
    """Kill ctx 1 beside ctx 2 after wait cycles, or at the first held request of ctx 1 when directed.

    Returns how many requests of ctx 1 were taken in the cycle the kill reached the design.
    """
    bench.reset(3)
    for _ in range(3):
        await bench.step()
    bench.kill = 0
    victim = Layer(bench.rng, ctx=1, flen_out=128, vertices=64, iv_size=64, x_out=0x10000, ring_idx=1)
    other = Layer(bench.rng, ctx=2, flen_out=200, vertices=40, iv_size=40, x_out=0x20000, ring_idx=2)
    bench.layers.extend([victim, other])
    for _ in range(wait):
        await bench.step()
    # A request left untaken in this cycle is held into the next, where the kill meets it
    start = bench.cycle
    while directed and not (int(dut.m_wr_valid.value) and int(dut.m_wr_ctx.value) == 1 and
                            not int(dut.m_wr_ready.value)):
        await bench.step()
        assert bench.cycle - start < 20000, f"trial {trial}: no request of ctx 1 held"
    if directed:
        bench.wr_ready = 1.0
    kill_cycle = bench.cycle
    bench.kill = 1 << 1
    await bench.step()
    bench.wr_ready = 0.5
    start = bench.cycle
    while not bench.dones:
        await bench.step()
        assert bench.cycle - start < 20000, f"trial {trial}: ctx 2 did not complete after the kill"
        assert not bench.errors, f"trial {trial}: " + "\n".join(bench.errors[:10])
    taken = [cycle for cycle, ctx in bench.requests if ctx == 1 and cycle == kill_cycle + 1]
    for _ in range(40):
        await bench.step()
    bench.check_memory(other)
    assert not bench.errors, f"trial {trial}: " + "\n".join(bench.errors[:10])
    assert [ctx for _, ctx, _ in bench.dones] == [2], f"trial {trial}: completions {bench.dones}"
    return len(taken)


@cocotb.test()
async def test_kill_timing(dut):
    """Kills on 40 cycles, and four on a taken request, keep data beats matched to their requests"""
    bench = PostBench(dut, 6, wr_ready=0.5, wd_ready=0.9)
    await bench.start()
    # Groups of 16 vertices make half as many bursts per group, so the reduced sizes spread the kills
    # over every second cycle
    spacing = 64 // TILE
    swept = 0
    for trial in range(40):
        swept += await kill_trial(dut, bench, trial, 70 + spacing * trial, directed=False)
    dut._log.info("%d of 40 swept kills landed on a taken request of the killed context", swept)
    directed = 0
    for trial in range(40, 44):
        directed += await kill_trial(dut, bench, trial, 70, directed=True)
    dut._log.info("%d of 4 directed kills landed on a taken request of the killed context", directed)
    assert directed == 4, "a directed kill missed the request handshake; the case was not exercised"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_random(dut):
    """Random layers, interval sizes, output offsets and readouts on a fixed seed"""
    rng = random.Random(7)
    specs = []
    for index in range(10):
        flen_out = rng.choice([1, 7, 63, 64, 65, 100, 128, 200, 511, 1024])
        vertices = rng.randint(1, 80)
        spec = dict(ctx=index % 8, flen_out=flen_out, vertices=vertices,
                    iv_size=rng.randint(1, vertices), x_out=0x40000 * (index + 1) + 128 * rng.randrange(8),
                    ring_idx=rng.randrange(1 << 16), act=rng.choice([regs.ACT_NONE, regs.ACT_RELU]))
        if rng.random() < 0.4:
            first = rng.randrange(vertices)
            spec.update(readout=rng.choice([regs.RO_SUM, regs.RO_MEAN, regs.RO_MAX]), ro_first=first,
                        ro_last=rng.randint(first, vertices - 1), ro_ptr=0x40000 * (index + 1) + 0x30000 + 4 * rng.randrange(64))
        specs.append(spec)
    await run_layers(dut, 8, specs, limit=200000)


@cocotb.test()
async def test_bf16_rows(dut):
    """BF16 bias, ReLU and rounding with specials, rows of odd lengths and wide groups"""
    await run_layers(dut, 11, [
        dict(ctx=1, flen_out=64, vertices=40, iv_size=40, x_out=0x10000, ring_idx=1, fmt=regs.FMT_BF16),
        dict(ctx=2, flen_out=33, vertices=70, iv_size=35, x_out=0x20080, ring_idx=2, fmt=regs.FMT_BF16,
             act=regs.ACT_NONE),
        dict(ctx=3, flen_out=1, vertices=50, iv_size=50, x_out=0x30000, ring_idx=3, fmt=regs.FMT_BF16),
        dict(ctx=4, flen_out=100, vertices=45, iv_size=45, x_out=0x40000, ring_idx=4, fmt=regs.FMT_BF16),
        dict(ctx=5, flen_out=511, vertices=33, iv_size=33, x_out=0x80000, ring_idx=5, fmt=regs.FMT_BF16),
        dict(ctx=6, flen_out=1023, vertices=40, iv_size=40, x_out=0x100000, ring_idx=6, fmt=regs.FMT_BF16),
        dict(ctx=7, flen_out=1024, vertices=33, iv_size=33, x_out=0x200000, ring_idx=7, fmt=regs.FMT_BF16,
             act=regs.ACT_NONE),
    ], limit=200000)


@cocotb.test()
async def test_bf16_readout(dut):
    """BF16 readout rows: binary32 SUM and MEAN in vertex order, MAX with NaN and signed zeros"""
    await run_layers(dut, 12, [
        dict(ctx=1, flen_out=100, vertices=70, iv_size=40, x_out=0x10000, ring_idx=3, fmt=regs.FMT_BF16,
             readout=regs.RO_SUM, ro_first=5, ro_last=66, ro_ptr=0x18004, act=regs.ACT_NONE),
        dict(ctx=2, flen_out=63, vertices=40, iv_size=40, x_out=0x20000, ring_idx=4, fmt=regs.FMT_BF16,
             readout=regs.RO_MEAN, ro_first=0, ro_last=38, ro_ptr=0x2803C, act=regs.ACT_NONE),
        dict(ctx=3, flen_out=130, vertices=36, iv_size=36, x_out=0x30000, ring_idx=5, fmt=regs.FMT_BF16,
             readout=regs.RO_MAX, ro_first=1, ro_last=34, ro_ptr=0x40000, act=regs.ACT_NONE),
        dict(ctx=4, flen_out=1024, vertices=3, iv_size=3, x_out=0x50000, ring_idx=6, fmt=regs.FMT_BF16,
             readout=regs.RO_MAX, ro_first=1, ro_last=1, ro_ptr=0x58010),
        dict(ctx=5, flen_out=70, vertices=33, iv_size=33, x_out=0x60000, ring_idx=7, fmt=regs.FMT_BF16,
             readout=regs.RO_MEAN, ro_first=2, ro_last=32, ro_ptr=0x68010),
    ], limit=200000)


@cocotb.test()
async def test_hidden_rows(dut):
    """Chained layers: pass-0 rows go to the hidden port with hdone, pass 1 writes memory and completes"""
    bench = await run_layers(dut, 13, [
        dict(ctx=1, flen_out=100, vertices=70, iv_size=40, x_out=0x10000, ring_idx=3, hidden=128),
        dict(ctx=2, flen_out=64, vertices=40, iv_size=20, x_out=0x20000, ring_idx=4, hidden=70,
             fmt=regs.FMT_BF16, hidden_act=regs.ACT_NONE),
        dict(ctx=3, flen_out=17, vertices=33, iv_size=33, x_out=0x30000, ring_idx=5, hidden=1,
             readout=regs.RO_SUM, ro_first=0, ro_last=32, ro_ptr=0x38000),
        dict(ctx=4, flen_out=40, vertices=35, iv_size=35, x_out=0x40000, ring_idx=6, hidden=33,
             fmt=regs.FMT_BF16, readout=regs.RO_MAX, ro_first=3, ro_last=30, ro_ptr=0x48000),
    ], limit=200000, hw_ready=0.5)
    intervals = 2 + 2 + 1 + 1
    assert len(bench.hdones) == intervals, f"{len(bench.hdones)} hdone pulses for {intervals} intervals"


@cocotb.test()
async def test_interleaved(dut):
    """Beats of two intervals of two contexts arrive interleaved, one per half"""
    await run_layers(dut, 14, [
        dict(ctx=1, flen_out=100, vertices=90, iv_size=45, x_out=0x10000, ring_idx=3, half=0,
             readout=regs.RO_SUM, ro_first=3, ro_last=80, ro_ptr=0x1F000),
        dict(ctx=2, flen_out=63, vertices=80, iv_size=40, x_out=0x20040, ring_idx=4, half=1, fmt=regs.FMT_BF16),
        dict(ctx=3, flen_out=200, vertices=40, iv_size=40, x_out=0x30000, ring_idx=5, half=0, hidden=64),
        dict(ctx=4, flen_out=65, vertices=50, iv_size=25, x_out=0x40000, ring_idx=6, half=1, fmt=regs.FMT_BF16,
             hidden=100, readout=regs.RO_MEAN, ro_first=0, ro_last=49, ro_ptr=0x4F000),
    ], limit=200000, interleave=True)


# Cycles from a burst's request to its first data beat at the port tracker in the block (bw_mpu, bw_marb
# and bw_rob pass data only behind a request that has reached the tracker), as seen at the top level
DATA_AFTER_REQUEST = 5

# Write beats per cycle of BF16 output at the combination floor: a 64-wide tile of 32 rows, 64 beats,
# every 66 cycles
WRITE_RATE = 64 / 66


@cocotb.test()
async def test_write_rate(dut):
    """Complete groups drain at the BF16 output rate when data may follow its request only 5 cycles later"""
    bench = PostBench(dut, 28, tile_valid=1.0, wr_ready=0.0, data_after=DATA_AFTER_REQUEST)
    await bench.start()
    # Rows of 256 bytes from an offset off the 1 KB grid, so every group of 32 rows takes nine bursts
    layer = Layer(bench.rng, ctx=1, flen_out=128, vertices=3 * ROWS, iv_size=3 * ROWS, x_out=0x10080, ring_idx=1,
                  fmt=regs.FMT_BF16)
    bench.layers.append(layer)
    dut._log.info("storing %d BF16 rows of 128 values with the requests held", layer.vertices)
    while layer.beats:
        await bench.step()
        assert bench.cycle < 20000, "watchdog: tile beats not taken"
    for _ in range(20):
        await bench.step()

    # Release the requests and time the data beats
    bench.wr_ready = 1.0
    release = bench.cycle
    while not bench.dones:
        await bench.step()
        assert bench.cycle - release < 20000, "watchdog: layer did not complete"
    for _ in range(20):
        await bench.step()
    bench.check_memory(layer)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"
    beats = bench.beat_cycles
    span = beats[-1] - beats[0] + 1
    rate = len(beats) / span
    dut._log.info("%d bursts, %d beats over %d cycles from the first beat: %.3f beats per cycle, need %.3f",
                  bench.bursts_seen, len(beats), span, rate, WRITE_RATE)
    assert rate >= WRITE_RATE, f"{rate:.3f} write beats per cycle, BF16 output needs {WRITE_RATE:.3f}"


async def fresh(bench, **options):
    """Reset the design and the port models, then set the bench options of the next case."""
    bench.reset(3)
    for _ in range(3):
        await bench.step()
    bench.kill = 0
    bench.debt = 0
    bench.slow = {}
    bench.requests = []
    bench.hidden_writes = []
    bench.hdones = []
    bench.errors = []
    for name, value in options.items():
        setattr(bench, name, value)


async def throttled(dut, bench, interleave):
    """Context 1 is in write debt with slow responses while context 2 drains and completes"""
    await fresh(bench, interleave=interleave)
    held = Layer(bench.rng, ctx=1, flen_out=128, vertices=96, iv_size=96, x_out=0x10000, ring_idx=1, half=0)
    other = Layer(bench.rng, ctx=2, flen_out=200, vertices=160, iv_size=40, x_out=0x40000, ring_idx=2, half=1)
    bench.layers.extend([held, other])
    bench.debt = 1 << 1
    bench.slow[1] = (200, 400)
    both = 0
    while not bench.dones:
        await bench.step()
        # The held context must never hold both regions
        empty = int(dut.u_buffer.region_empty.value)
        if empty == 0 and int(dut.u_buffer.owner_reg[0].value) == 1 and int(dut.u_buffer.owner_reg[1].value) == 1:
            both += 1
        assert bench.cycle < 50000, "watchdog: context 2 did not complete while context 1 was held"
        assert not bench.errors, "\n".join(bench.errors[:10])
    assert [ctx for _, ctx, _ in bench.dones] == [2], f"completions {bench.dones}"
    assert both == 0, f"context 1 held both regions for {both} cycles while in debt"
    early = [cycle for cycle, ctx in bench.requests if ctx == 1]
    assert not early, f"bursts of context 1 requested in debt at cycles {early[:4]}"
    dut._log.info("context 2 completed at cycle %d with context 1 held", bench.dones[0][0])
    release = bench.cycle + 200
    while bench.cycle < release:
        await bench.step()
    bench.debt = 0
    while len(bench.dones) < 2:
        await bench.step()
        assert bench.cycle < 80000, "watchdog: context 1 did not complete after its debt cleared"
    for _ in range(50):
        await bench.step()
    bench.check_memory(held)
    bench.check_memory(other)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert int(dut.idle.value) == 0xFF, "post not idle after the layers"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"
    return bench


@cocotb.test()
async def test_throttled_region(dut):
    """A context in write debt holds only its own region while another context's groups drain"""
    bench = PostBench(dut, 15)
    await bench.start()
    await throttled(dut, bench, interleave=False)
    await throttled(dut, bench, interleave=True)


async def kill_case(dut, bench, specs, victim, after, interleave=False, debt=0, hw_ready=0.7):
    await fresh(bench, interleave=interleave, hw_ready=hw_ready)
    layers = [Layer(bench.rng, **spec) for spec in specs]
    bench.layers.extend(layers)
    bench.debt = debt
    for _ in range(after):
        await bench.step()
    kill_cycle = bench.cycle
    dut._log.info("killing ctx %d at cycle %d", victim, kill_cycle)
    bench.kill = 1 << victim
    bench.debt = 0
    idle_cycle = None
    survivors = [layer for layer in layers if layer.ctx != victim]
    while len(bench.dones) < len(survivors) or idle_cycle is None:
        await bench.step()
        if idle_cycle is None and (int(dut.idle.value) >> victim) & 1 and bench.cycle > kill_cycle + 2:
            idle_cycle = bench.cycle
        assert bench.cycle - kill_cycle < 50000, "watchdog: survivors did not complete after the kill"
        assert not bench.errors, "\n".join(bench.errors[:10])
    for _ in range(50):
        await bench.step()
    for layer in survivors:
        bench.check_memory(layer)
        if layer.first is not None:
            bench.check_hidden(layer)
    assert not bench.errors, "\n".join(bench.errors[:10])
    late = [cycle for cycle, ctx in bench.requests if ctx == victim and cycle > kill_cycle + 1]
    assert not late, f"bursts of ctx {victim} requested after the kill at cycles {late[:4]}"
    late = [cycle for cycle, ctx, _ in bench.hidden_writes if ctx == victim and cycle > kill_cycle + 1]
    assert not late, f"hidden writes of ctx {victim} after the kill at cycles {late[:4]}"
    assert victim not in [ctx for _, ctx, _ in bench.dones], f"completions {bench.dones}"
    assert idle_cycle - kill_cycle <= 1500, "killed context not idle within 1,500 cycles"
    dut._log.info("ctx %d idle %d cycles after the kill", victim, idle_cycle - kill_cycle)
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_kill_features(dut):
    """Kills during hidden writes, interleaved intervals, a held region and a BF16 readout"""
    bench = PostBench(dut, 21)
    await bench.start()
    await kill_case(dut, bench, [dict(ctx=1, flen_out=64, vertices=90, iv_size=30, x_out=0x10000, ring_idx=1, hidden=128),
                              dict(ctx=2, flen_out=70, vertices=40, iv_size=40, x_out=0x20000, ring_idx=2, hidden=40,
                                   fmt=regs.FMT_BF16)],
                    victim=1, after=300, hw_ready=0.2)
    await kill_case(dut, bench, [dict(ctx=3, flen_out=100, vertices=90, iv_size=45, x_out=0x30000, ring_idx=1, half=0,
                                   fmt=regs.FMT_BF16),
                              dict(ctx=4, flen_out=63, vertices=80, iv_size=40, x_out=0x40000, ring_idx=2, half=1)],
                    victim=3, after=250, interleave=True)
    await kill_case(dut, bench, [dict(ctx=5, flen_out=128, vertices=96, iv_size=96, x_out=0x50000, ring_idx=1, half=0),
                              dict(ctx=6, flen_out=200, vertices=100, iv_size=50, x_out=0x60000, ring_idx=2, half=1)],
                    victim=5, after=600, interleave=True, debt=1 << 5)
    await kill_case(dut, bench, [dict(ctx=7, flen_out=300, vertices=60, iv_size=60, x_out=0x70000, ring_idx=1,
                                   fmt=regs.FMT_BF16, readout=regs.RO_SUM, ro_first=0, ro_last=59, ro_ptr=0x7F000),
                              dict(ctx=0, flen_out=90, vertices=50, iv_size=50, x_out=0x80000, ring_idx=2,
                                   fmt=regs.FMT_BF16, readout=regs.RO_MEAN, ro_first=1, ro_last=48, ro_ptr=0x8F000)],
                    victim=7, after=400)


@cocotb.test()
async def test_idle_slot_reuse(dut):
    """A group slot taken by one context never shows its previous owner or a stale owner busy"""
    bench = PostBench(dut, 22)
    await bench.start()
    # Eight groups fill the record queue of region 0 once, so the next group there reuses slot 0
    first = Layer(bench.rng, ctx=1, flen_out=16, vertices=8 * ROWS, iv_size=8 * ROWS, x_out=0x10000, ring_idx=1)
    bench.layers.append(first)
    busy = []
    while not bench.dones:
        await bench.step()
        idle = int(dut.idle.value)
        if (idle | 0x02) != 0xFF:
            busy.append((bench.cycle, idle))
        assert bench.cycle < 20000, "watchdog: first layer did not complete"
    dut._log.info("ctx 1 completed at cycle %d", bench.cycle)
    for _ in range(20):
        await bench.step()
    second = Layer(bench.rng, ctx=2, flen_out=16, vertices=3 * ROWS, iv_size=3 * ROWS, x_out=0x20000, ring_idx=2)
    bench.layers.append(second)
    while len(bench.dones) < 2:
        await bench.step()
        idle = int(dut.idle.value)
        if (idle | 0x04) != 0xFF:
            busy.append((bench.cycle, idle))
        assert bench.cycle < 40000, "watchdog: second layer did not complete"
    for _ in range(20):
        await bench.step()
    bench.check_memory(first)
    bench.check_memory(second)
    assert not bench.errors, "\n".join(bench.errors[:10])
    dut._log.info("%d cycles with a context busy that had no work", len(busy))
    assert not busy, "contexts without work shown busy at (cycle, idle) " + \
        ", ".join(f"({cycle}, {idle:#04x})" for cycle, idle in busy[:6])
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


async def kill_while_held(dut, bench, hold_data):
    """Kill a context whose finished group waits while the writer is held on another context's burst"""
    await fresh(bench, interleave=True)
    if hold_data:
        bench.wd_ready = 0.0
    else:
        bench.wr_ready = 0.0
    held = Layer(bench.rng, ctx=1, flen_out=64, vertices=2 * ROWS, iv_size=2 * ROWS, x_out=0x10000, ring_idx=1,
                 half=0)
    victim = Layer(bench.rng, ctx=2, flen_out=64, vertices=ROWS, iv_size=ROWS, x_out=0x20000, ring_idx=2, half=1)
    bench.layers.append(held)
    buffer = dut.u_buffer
    while held.beats or (int(buffer.issue_state_reg.value) == 0 and int(buffer.queue_level.value) == 0):
        await bench.step()
        assert bench.cycle < 20000, "watchdog: first group of ctx 1 not started"
    bench.layers.append(victim)
    while victim.beats or int(buffer.issue_ready.value) & 0x2 == 0:
        await bench.step()
        assert bench.cycle < 20000, "watchdog: group of ctx 2 not finished"
    # The writer holds ctx 1 either as an offered request or as bursts queued for their data
    region = int(buffer.issue_region_reg.value)
    writer_ctx = int(buffer.m_wr_ctx.value) if int(buffer.issue_state_reg.value) else int(buffer.queue_ctx_reg.value)
    assert region == 0 and writer_ctx == 1, "writer not held on ctx 1's group in region 0"
    kill_cycle = bench.cycle
    dut._log.info("killing ctx 2 at cycle %d with the writer held in state %s and %s bursts queued", kill_cycle,
                  buffer.issue_state_reg.value, buffer.queue_level.value)
    bench.kill = 1 << 2
    idle_cycle = None
    while bench.cycle < kill_cycle + 2000:
        await bench.step()
        if idle_cycle is None and (int(dut.idle.value) >> 2) & 1 and bench.cycle > kill_cycle + 2:
            idle_cycle = bench.cycle
    assert idle_cycle is not None, "ctx 2 not idle 2,000 cycles after its kill while the writer was held"
    dut._log.info("ctx 2 idle %d cycles after the kill, writer still held", idle_cycle - kill_cycle)
    bench.wr_ready = 0.7
    bench.wd_ready = 0.7
    while not bench.dones:
        await bench.step()
        assert bench.cycle - kill_cycle < 10000, "watchdog: ctx 1 did not complete after the hold"
    for _ in range(50):
        await bench.step()
    bench.check_memory(held)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert not [cycle for cycle, ctx in bench.requests if ctx == 2], "bursts of ctx 2 requested"
    assert [ctx for _, ctx, _ in bench.dones] == [1], f"completions {bench.dones}"
    assert idle_cycle - kill_cycle <= 1500, f"ctx 2 idle only {idle_cycle - kill_cycle} cycles after its kill"


@cocotb.test()
async def test_kill_behind_held_burst(dut):
    """A killed context's group is dropped while the writer waits on another context's request or data"""
    bench = PostBench(dut, 23)
    await bench.start()
    await kill_while_held(dut, bench, hold_data=False)
    await kill_while_held(dut, bench, hold_data=True)
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_kill_with_queued_bursts(dut):
    """A context killed with requests taken ahead of their data sends those beats, and the region stays sound"""
    bench = PostBench(dut, 29, wr_ready=1.0, wd_ready=0.0)
    await bench.start()
    buffer = dut.u_buffer
    victim = Layer(bench.rng, ctx=1, flen_out=64, vertices=4 * ROWS, iv_size=4 * ROWS, x_out=0x10000, ring_idx=1,
                   half=0)
    bench.layers.append(victim)
    while int(buffer.queue_level.value) < 3:
        await bench.step()
        assert bench.cycle < 20000, "watchdog: requests not queued ahead of the held data"
    queued = len(bench.bursts)
    kill_cycle = bench.cycle
    dut._log.info("killing ctx 1 at cycle %d with %d requests taken and no data sent", kill_cycle, queued)
    bench.kill = 1 << 1
    for _ in range(10):
        await bench.step()
    bench.wd_ready = 0.7
    while victim.beats or bench.bursts or not (int(dut.idle.value) >> 1) & 1:
        await bench.step()
        assert bench.cycle - kill_cycle <= 1500, \
            f"ctx 1 not idle or {len(bench.bursts)} bursts owing data 1,500 cycles after its kill"
    dut._log.info("ctx 1 idle and its %d requests sent %d cycles after the kill", queued, bench.cycle - kill_cycle)
    late = [cycle for cycle, ctx in bench.requests if ctx == 1 and cycle > kill_cycle]
    assert not late, f"requests of ctx 1 taken after its kill at cycles {late[:4]}"
    # The kill ends only once the port trackers have the responses of the context's writes
    while any(ack[1] == 1 for ack in bench.acks):
        await bench.step()
    bench.layers.remove(victim)
    bench.kill = 0

    # Reuse both regions after the kill
    after = [Layer(bench.rng, ctx=3, flen_out=100, vertices=3 * ROWS, iv_size=3 * ROWS, x_out=0x30000, ring_idx=3,
                   half=0),
             Layer(bench.rng, ctx=2, flen_out=130, vertices=2 * ROWS, iv_size=2 * ROWS, x_out=0x20040, ring_idx=2,
                   half=1, fmt=regs.FMT_BF16)]
    bench.layers.extend(after)
    bench.interleave = True
    while len(bench.dones) < 2:
        await bench.step()
        assert bench.cycle - kill_cycle < 40000, f"watchdog: {len(bench.dones)} of 2 layers done after the kill"
    for _ in range(50):
        await bench.step()
    for layer in after:
        bench.check_memory(layer)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert sorted(ctx for _, ctx, _ in bench.dones) == [2, 3], f"completions {bench.dones}"
    assert int(dut.idle.value) == 0xFF, "post not idle after the layers"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


async def kill_queued(dut, bench, victim, stream):
    """Kill the victim's context, wait until its beats are taken and it is idle, and reopen it"""
    kill_cycle = bench.cycle
    bench.kill = 1 << victim.ctx
    while victim.beats or bench.offered[stream] is victim or not (int(dut.idle.value) >> victim.ctx) & 1:
        await bench.step()
        assert bench.cycle - kill_cycle <= 1500, \
            f"ctx {victim.ctx} not idle 1,500 cycles after its kill, {len(victim.beats)} beats not taken"
    dut._log.info("ctx %d drained and idle %d cycles after the kill", victim.ctx, bench.cycle - kill_cycle)
    bench.layers.remove(victim)
    bench.kill = 0


async def release_writes(dut, bench, count, ctx):
    """Let the held writes go until count layers are done; return the cycles a live beat of ctx was placed"""
    bench.wr_ready = 0.7
    start = bench.cycle
    kept = []
    while len(bench.dones) < count:
        await bench.step()
        if int(dut.beat_take.value) and not int(dut.beat_killed.value) and int(dut.beat_ctx.value) == ctx:
            kept.append(bench.cycle)
        assert bench.cycle - start < 20000, f"watchdog: {len(bench.dones)} of {count} layers done after the hold"
    for _ in range(100):
        await bench.step()
    return kept


@cocotb.test()
async def test_kill_behind_readout(dut):
    """Beats of a killed context leave the fronts while a readout row waits for space, and a reopen sees none"""
    bench = PostBench(dut, 24)
    await bench.start()
    await fresh(bench, interleave=True, wr_ready=0.0)
    # 32 rows of 1,024 bytes fill region 0, and the layer of ctx 3 holds region 1
    reader = Layer(bench.rng, ctx=1, flen_out=1024, vertices=32, iv_size=32, x_out=0x100000, ring_idx=1, half=0,
                   readout=regs.RO_SUM, ro_first=0, ro_last=31, ro_ptr=0x180000, act=regs.ACT_NONE)
    holder = Layer(bench.rng, ctx=3, flen_out=64, vertices=ROWS, iv_size=ROWS, x_out=0x200000, ring_idx=3, half=1)
    victim = Layer(bench.rng, ctx=2, flen_out=64, vertices=2 * ROWS, iv_size=2 * ROWS, x_out=0x300000, ring_idx=2,
                   half=1)
    bench.layers.extend([reader, holder, victim])
    total = len(victim.beats)
    while int(dut.em_state_reg.value) != 2 or len(victim.beats) == total:
        await bench.step()
        assert bench.cycle < 20000, "watchdog: readout row of ctx 1 not waiting for space"
    dut._log.info("killing ctx 2 at cycle %d, %d of its %d beats sent, readout row of ctx 1 waiting", bench.cycle,
                  total - len(victim.beats), total)
    await kill_queued(dut, bench, victim, 1)
    # No beat of the reopened context may be placed once the writes go
    kept = await release_writes(dut, bench, 2, 2)
    assert not kept, f"beats of ctx 2 from before its kill placed after the reopen at cycles {kept[:4]}"
    bench.check_memory(reader)
    bench.check_memory(holder)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert not [cycle for cycle, ctx in bench.requests if ctx == 2], "bursts of ctx 2 after its reopen"
    assert sorted(ctx for _, ctx, _ in bench.dones) == [1, 3], f"completions {bench.dones}"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_kill_on_done(dut):
    """A kill in the cycle a completion leaves: the completion was picked before the kill"""
    bench = PostBench(dut, 25)
    await bench.start()
    hits = 0
    for trial in range(3):
        await fresh(bench)
        layer = Layer(bench.rng, ctx=4, flen_out=48, vertices=ROWS + 3, iv_size=ROWS + 3, x_out=0x10000 * (trial + 1),
                      ring_idx=trial)
        bench.layers.append(layer)
        picked = False
        while not bench.dones:
            await bench.step()
            assert bench.cycle < 20000 * (trial + 1), "watchdog: layer did not complete"
            if picked:
                continue
            picked = bool(int(dut.u_buffer.u_done.done_any.value))
            if picked:
                # Applied in the next cycle, together with the completion of this pick
                bench.kill = 1 << 4
        cycle, ctx, _ = bench.dones[0]
        assert ctx == 4 and cycle == bench.cycle and bench.kill, "completion did not meet the kill"
        hits += 1
        for _ in range(10):
            await bench.step()
        assert int(dut.idle.value) == 0xFF, "post not idle after the killed completion"
    dut._log.info("%d completions left in the cycle of their context's kill", hits)
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_kill_behind_stalled_group(dut):
    """A killed context's beats queued behind another context's group that waits for space do not hold it busy"""
    bench = PostBench(dut, 26)
    await bench.start()
    await fresh(bench, interleave=True, wr_ready=0.0)
    # Eight groups fill the record queue of region 0, so the ninth waits in the front with no write leaving
    stalled = Layer(bench.rng, ctx=1, flen_out=64, vertices=8 * ROWS + 2, iv_size=8 * ROWS + 2, x_out=0x100000,
                    ring_idx=1, half=0)
    victim = Layer(bench.rng, ctx=2, flen_out=64, vertices=ROWS, iv_size=ROWS, x_out=0x200000, ring_idx=2, half=0)
    bench.layers.extend([stalled, victim])
    total = len(victim.beats)
    while stalled.beats or len(victim.beats) > total - 2:
        await bench.step()
        assert bench.cycle < 20000, "watchdog: beats of ctx 2 not queued behind ctx 1"
    for _ in range(20):
        await bench.step()
    assert int(dut.alloc_block.value) or int(dut.beat_ctx.value) != 1, "group of ctx 1 not waiting for space"
    dut._log.info("killing ctx 2 at cycle %d, %d of its %d beats sent", bench.cycle, total - len(victim.beats), total)
    await kill_queued(dut, bench, victim, 0)
    # Give the reopened context a layer on the other stream while the writes are still held
    for _ in range(10):
        await bench.step()
    reopened = Layer(bench.rng, ctx=2, flen_out=64, vertices=ROWS, iv_size=ROWS, x_out=0x300000, ring_idx=3, half=1)
    bench.layers.append(reopened)
    start = bench.cycle
    while reopened.beats:
        await bench.step()
        assert bench.cycle - start < 2000, "reopened ctx 2 waits for its dead beats"
    await release_writes(dut, bench, 2, 2)
    bench.check_memory(stalled)
    bench.check_memory(reopened)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert sorted((ctx, ring) for _, ctx, ring in bench.dones) == [(1, 1), (2, 3)], f"completions {bench.dones}"
    assert int(dut.idle.value) == 0xFF, "post not idle after the layers"
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"


@cocotb.test()
async def test_order_across_fronts(dut):
    """Beats of one context whose intervals alternate halves leave in order when a front holds two of its intervals"""
    bench = PostBench(dut, 27)
    await bench.start()
    await fresh(bench, wr_ready=0.0)
    # Eight intervals fill the record queue of region 0, so the ninth waits in front 0 and the
    # intervals after it queue in both fronts
    layer = Layer(bench.rng, ctx=1, flen_out=64, vertices=28, iv_size=2, x_out=0x100000, ring_idx=1, halves=[0, 1],
                  readout=regs.RO_SUM, ro_first=0, ro_last=27, ro_ptr=0x180000, act=regs.ACT_NONE)
    bench.layers.append(layer)
    total = len(layer.beats)
    idle = 0
    while idle < 50:
        left = len(layer.beats)
        await bench.step()
        idle = idle + 1 if len(layer.beats) == left else 0
        assert bench.cycle < 20000, "watchdog: beats not queued"
    dut._log.info("%d of %d beats queued with the writes held at cycle %d", total - len(layer.beats), total,
                  bench.cycle)
    bench.wr_ready = 0.7
    while not bench.dones:
        await bench.step()
        assert bench.cycle < 40000, "watchdog: layer did not complete"
    # Every row and the readout row are written when the completion leaves
    bench.check_memory(layer)
    assert not bench.errors, "\n".join(bench.errors[:10])
    for _ in range(50):
        await bench.step()
    assert int(dut.u_post_checker.failures.value) == 0, "checker assertions failed"
