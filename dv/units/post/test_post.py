"""bw_post unit tests: requantization, write coalescing and completion"""

import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from units.comb.comb_env import FIELDS, make_info, pack
from model import Descriptor, arith, regs
from model.layer import readout_int8


class Layer:
    """Accumulator tiles of one layer and the output rows they must produce."""

    def __init__(self, rng, ctx, flen_out, vertices, iv_size, x_out, ring_idx, act=regs.ACT_RELU,
                 readout=regs.RO_NONE, ro_first=0, ro_last=0, ro_ptr=0):
        self.ctx = ctx
        self.flen_out = flen_out
        self.vertices = vertices
        self.x_out = x_out
        self.ring_idx = ring_idx
        self.desc = Descriptor(nv=vertices, flen_in=1, flen_out=flen_out, out_mult=rng.randrange(1, 1 << 16),
                               out_shift=rng.randrange(8, 28), act=act, x_out=x_out,
                               readout=readout, ro_first=ro_first, ro_last=ro_last, ro_ptr=ro_ptr)
        self.y = np.array([[rng.randint(-(1 << 31), (1 << 31) - 1) if rng.random() < 0.05 else rng.randint(-(1 << 22), 1 << 22)
                            for _ in range(flen_out)] for _ in range(vertices)], dtype=np.int64)
        self.bias = np.array([rng.randint(-(1 << 20), 1 << 20) for _ in range(flen_out)], dtype=np.int64)
        z = arith.sat(self.y + self.bias[None, :], 32)
        o = arith.sat(arith.rshift_away(z * self.desc.out_mult, self.desc.out_shift), 8)
        if act == regs.ACT_RELU:
            o = np.maximum(o, 0)
        self.out = o.astype(np.int8)
        self.readout_row = None
        if readout != regs.RO_NONE:
            self.readout_row = readout_int8(self.out, readout, ro_first, ro_last)
        self.beats = deque()
        bases = list(range(0, vertices, iv_size))
        for number, base in enumerate(bases):
            end = min(base + iv_size, vertices)
            info = make_info(self.desc, ctx, 0, base, end, ring_idx=ring_idx,
                             layer_last=int(number == len(bases) - 1))
            for group in range(base, end, 32):
                rows = range(group, min(group + 32, end))
                for col in range(0, flen_out, 64):
                    for row in rows:
                        width = min(64, flen_out - col)
                        data = pack(list(self.y[row][col:col + width]), 32)
                        bias = pack(list(self.bias[col:col + width]), 32)
                        last = int(group + 32 >= end and col + 64 >= flen_out and row == rows[-1])
                        self.beats.append((info, row, col, data, bias, last))

    def expected_bytes(self):
        out = {}
        for vertex in range(self.vertices):
            for col in range(self.flen_out):
                out[self.x_out + self.flen_out * vertex + col] = int(self.out[vertex][col]) & 0xFF
        if self.readout_row is not None:
            for col, value in enumerate(self.readout_row):
                for byte, part in enumerate(int(value).to_bytes(4, "little", signed=True)):
                    out[self.desc.ro_ptr + 4 * col + byte] = part
        return out


class PostBench:
    def __init__(self, dut, seed, tile_valid=0.8, wr_ready=0.7, wd_ready=0.7):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tile_valid = tile_valid
        self.wr_ready = wr_ready
        self.wd_ready = wd_ready
        self.layers = deque()
        self.cycle = 0
        self.memory = {}
        self.bursts = deque()
        self.acks = []
        self.outstanding = {}
        self.dones = []
        self.errors = []
        self.kill = 0
        self.bursts_seen = 0
        self.reset_cycles = 0
        self.requests = []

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

    def queue(self):
        for layer in self.layers:
            if layer.beats:
                return layer
        return None

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        rng = self.rng
        layer = self.queue()
        offered = int(dut.s_tile_valid.value) and not self.taken_last
        if layer and (offered or rng.random() < self.tile_valid):
            info, row, col, data, bias, last = layer.beats[0]
            dut.s_tile_valid.value = 1
            dut.s_tile_info.value = info
            dut.s_tile_vertex.value = row
            dut.s_tile_col.value = col
            dut.s_tile_data.value = data
            dut.s_tile_bias.value = bias
            dut.s_tile_iv_last.value = last
        else:
            dut.s_tile_valid.value = 0
        dut.m_wr_ready.value = int(rng.random() < self.wr_ready)
        dut.m_wd_ready.value = int(rng.random() < self.wd_ready)
        due = [ack for ack in self.acks if ack[0] <= self.cycle][:2]
        for port in (0, 1):
            valid = getattr(dut, f"s_wb{port}_valid")
            if port < len(due):
                self.acks.remove(due[port])
                valid.value = 1
                getattr(dut, f"s_wb{port}_ctx").value = due[port][1]
            else:
                valid.value = 0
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

    taken_last = False

    def observe(self):
        dut = self.dut
        self.taken_last = False
        if int(dut.s_tile_valid.value) and int(dut.s_tile_ready.value):
            self.queue().beats.popleft()
            self.taken_last = True
        if int(dut.m_wr_valid.value) and int(dut.m_wr_ready.value):
            ctx = int(dut.m_wr_ctx.value)
            offset = int(dut.m_wr_offset.value)
            beats = int(dut.m_wr_len.value) + 1
            if offset % 64:
                self.errors.append(f"burst at {offset:#x} not beat aligned")
            if offset // 1024 != (offset + 64 * beats - 1) // 1024:
                self.errors.append(f"burst at {offset:#x} of {beats} beats crosses 1 KB")
            self.bursts.append([ctx, offset, beats, 0])
            self.requests.append((self.cycle, ctx))
            self.bursts_seen += 1
        if int(dut.m_wd_valid.value) and int(dut.m_wd_ready.value):
            if not self.bursts:
                self.errors.append("write data without a burst")
                return
            burst = self.bursts[0]
            ctx, offset, beats, sent = burst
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
                self.acks.append((self.cycle + self.rng.randint(3, 30), ctx))
        if int(dut.m_done_valid.value):
            ctx = int(dut.m_done_ctx.value)
            ring = int(dut.m_done_ring_idx.value)
            if any(ack[1] == ctx for ack in self.acks) or any(b[0] == ctx for b in self.bursts):
                self.errors.append(f"done of ctx {ctx} before its writes were acknowledged")
            self.dones.append((self.cycle, ctx, ring))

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


async def run_layers(dut, seed, specs, limit=100000):
    bench = PostBench(dut, seed)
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
            raise AssertionError(f"watchdog: {len(bench.dones)} of {len(specs)} layers done after {limit} cycles")
        if bench.errors:
            break
    for _ in range(50):
        await bench.step()
    for layer in bench.layers:
        bench.check_memory(layer)
    dut._log.info("%d bursts, %d completions after %d cycles", bench.bursts_seen, len(bench.dones), bench.cycle - start)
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
async def test_kill_timing(dut):
    """Kills that land on every cycle of a burst request keep data beats matched to their requests"""
    bench = PostBench(dut, 6, wr_ready=0.5, wd_ready=0.9)
    await bench.start()
    hits = 0
    for trial in range(40):
        bench.reset(3)
        for _ in range(3):
            await bench.step()
        bench.kill = 0
        victim = Layer(bench.rng, ctx=1, flen_out=128, vertices=64, iv_size=64, x_out=0x10000, ring_idx=1)
        other = Layer(bench.rng, ctx=2, flen_out=200, vertices=40, iv_size=40, x_out=0x20000, ring_idx=2)
        bench.layers.extend([victim, other])
        for _ in range(70 + 4 * trial):
            await bench.step()
        kill_cycle = bench.cycle
        bench.kill = 1 << 1
        start = bench.cycle
        while not bench.dones:
            await bench.step()
            assert bench.cycle - start < 20000, f"trial {trial}: ctx 2 did not complete after the kill"
            assert not bench.errors, f"trial {trial}: " + "\n".join(bench.errors[:10])
        taken = [cycle for cycle, ctx in bench.requests if ctx == 1 and cycle == kill_cycle + 1]
        hits += len(taken)
        for _ in range(40):
            await bench.step()
        bench.check_memory(other)
        assert not bench.errors, f"trial {trial}: " + "\n".join(bench.errors[:10])
        assert [ctx for _, ctx, _ in bench.dones] == [2], f"trial {trial}: completions {bench.dones}"
    dut._log.info("%d of 40 kills landed on a taken request of the killed context", hits)
    assert hits > 0, "no kill landed on a request handshake; the case was not exercised"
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
