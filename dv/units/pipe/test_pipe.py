"""Hand-off buffer tests"""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "agg"))
from aggmodel import put  # noqa: E402

HALF_ELEMENTS = 131072
LANES = 256
WATCHDOG = 2000


def pad16(flen):
    return (flen + 15) // 16 * 16


def info(ctx, half, flen, layer_seq=0, close=False):
    vector = put(0, "BW_D_FLEN_IN", flen)
    vector = put(vector, "BW_WUI_CTX", ctx)
    vector = put(vector, "BW_WUI_HALF", half)
    vector = put(vector, "BW_WUI_LAYER_SEQ", layer_seq)
    vector = put(vector, "BW_WUI_IV_CLOSE", int(close))
    return vector


def pack(values):
    return int.from_bytes(np.asarray(values, dtype=np.int64).astype("<u4").tobytes(), "little")


def unpack(word, count):
    raw = np.frombuffer(word.to_bytes(count * 4, "little"), dtype="<u4").astype(np.int64)
    return np.where(raw >= 1 << 31, raw - (1 << 32), raw)


class Half:
    """Reference contents of one half: elements, touched rows, counts."""

    def __init__(self, ctx, flen, layer_seq=0):
        self.ctx = ctx
        self.flen = flen
        self.layer_seq = layer_seq
        self.stride = pad16(flen)
        self.data = np.zeros(HALF_ELEMENTS, dtype=np.int64)
        self.written = np.zeros(HALF_ELEMENTS, dtype=bool)
        self.touched = set()
        self.counts = {}

    def write(self, vertex, first, mask, values, final, count):
        base = vertex * self.stride + first
        for granule in range(16):
            if (mask >> granule) & 1:
                for lane in range(16 * granule, 16 * granule + 16):
                    self.data[(base + lane) % HALF_ELEMENTS] = values[lane]
                    self.written[(base + lane) % HALF_ELEMENTS] = True
        self.touched.add(vertex)
        if final:
            self.counts[vertex] = count

    def read(self, vertex, first, length):
        """Expected data, count and which elements are defined.

        An element of a touched row that was never written holds whatever the RAM held, so it is
        left out of the comparison. Elements past the padded row read as zero.
        """
        if vertex not in self.touched:
            return np.zeros(length, dtype=np.int64), 0, np.ones(length, dtype=bool)
        base = vertex * self.stride + first
        index = [(base + lane) % HALF_ELEMENTS for lane in range(length)]
        inside = np.array([first + lane < self.stride for lane in range(length)])
        values = np.where(inside, self.data[index], 0)
        known = ~inside | self.written[index]
        return values, self.counts.get(vertex, 0), known


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.partial_answers = []
        self.comb_answers = []

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value) == 0:
                continue
            if int(dut.m_pr_valid.value):
                self.partial_answers.append(int(dut.m_pr_data.value))
            # The bench reads through combination lane 0 only
            if int(dut.m_cr_valid.value) & 1:
                self.comb_answers.append((int(dut.m_cr_data.value) & ((1 << 1024) - 1),
                                          int(dut.m_cr_count.value) & 0xFFFFFF))

    def quiet(self):
        dut = self.dut
        for name in ("s_ivopen_valid", "s_ivopen_half", "s_ivopen_info", "s_pw_valid", "s_pw_half",
                     "s_pw_ctx", "s_pw_vertex", "s_pw_first", "s_pw_mask", "s_pw_data", "s_pw_final",
                     "s_pw_count", "s_pr_valid", "s_pr_half", "s_pr_ctx", "s_pr_vertex", "s_pr_first",
                     "s_wudone_valid", "s_wudone_info", "m_iv_ready", "s_cr_valid", "s_cr_half",
                     "s_cr_vertex", "s_cr_group", "s_cr_hidden", "s_release_valid", "s_release_half",
                     "s_hw_valid", "s_hw_half", "s_hw_ctx", "s_hw_vertex", "s_hw_first", "s_hw_mask", "s_hw_data",
                     "s_pw_pair", "s_pw_pair_vertex", "s_pw_pair_final", "s_pw_pair_count", "s_pr_pair",
                     "s_pr_pair_vertex"):
            getattr(dut, name).value = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ctx_kill.value = 0
        self.quiet()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def cycle(self):
        await RisingEdge(self.dut.clk)
        self.quiet()

    async def open(self, half, model):
        dut = self.dut
        dut.s_ivopen_valid.value = 1
        dut.s_ivopen_half.value = half
        dut.s_ivopen_info.value = info(model.ctx, half, model.flen, model.layer_seq)
        await self.cycle()

    def drive_write(self, half, model, vertex, first, mask, values, final, count):
        dut = self.dut
        dut.s_pw_valid.value = 1
        dut.s_pw_half.value = half
        dut.s_pw_ctx.value = model.ctx
        dut.s_pw_vertex.value = vertex
        dut.s_pw_first.value = first
        dut.s_pw_mask.value = mask
        dut.s_pw_data.value = pack(values)
        dut.s_pw_final.value = int(final)
        dut.s_pw_count.value = count

    def drive_partial(self, half, ctx, vertex, first):
        dut = self.dut
        dut.s_pr_valid.value = 1
        dut.s_pr_half.value = half
        dut.s_pr_ctx.value = ctx
        dut.s_pr_vertex.value = vertex
        dut.s_pr_first.value = first

    async def close(self, half, model):
        dut = self.dut
        dut.s_wudone_valid.value = 1
        dut.s_wudone_info.value = info(model.ctx, half, model.flen, model.layer_seq, close=True)
        await self.cycle()

    async def take(self, expected_half):
        dut = self.dut
        for _ in range(WATCHDOG):
            await ReadOnly()
            if int(dut.m_iv_valid.value):
                break
            await self.cycle()
        else:
            raise AssertionError("no interval offered")
        assert int(dut.m_iv_half.value) == expected_half, \
            f"half {int(dut.m_iv_half.value)} offered, expected {expected_half}"
        await RisingEdge(dut.clk)
        dut.m_iv_ready.value = 1
        await self.cycle()

    async def read_rows(self, half, model, vertices):
        """Read every group of the rows as bw_comb does and compare with the reference."""
        dut = self.dut
        self.comb_answers.clear()
        groups = (model.flen + 31) // 32
        requests = []
        for vertex in vertices:
            for group in range(groups):
                dut.s_cr_valid.value = 1
                dut.s_cr_half.value = half
                dut.s_cr_vertex.value = vertex
                dut.s_cr_group.value = group
                requests.append((vertex, group))
                await self.cycle()
        for _ in range(6):
            await self.cycle()
        assert len(self.comb_answers) == len(requests), \
            f"{len(self.comb_answers)} answers to {len(requests)} row reads"
        for (vertex, group), (data, count) in zip(requests, self.comb_answers):
            expected, expected_count, known = model.read(vertex, 32 * group, 32)
            got = unpack(data, 32)
            assert np.array_equal(got[known], expected[known]), f"row {vertex} group {group} differs"
            # A touched row gets its count from its final write only
            if vertex in model.counts or vertex not in model.touched:
                assert count == expected_count, f"row {vertex} count {count}, expected {expected_count}"

    async def release(self, half):
        self.dut.s_release_valid.value = 1
        self.dut.s_release_half.value = half
        await self.cycle()


async def start(dut):
    bench = Bench(dut)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await bench.reset()
    cocotb.start_soon(bench.monitor())
    await RisingEdge(dut.clk)
    return bench


def random_values(rng):
    return [int(v) for v in rng.integers(-(1 << 31), 1 << 31, size=LANES)]


@cocotb.test()
async def test_rows_random(dut):
    """Random masked writes and partial reads at every granule alignment, then row reads."""
    bench = await start(dut)
    rng = np.random.default_rng(1)
    for half, flen in ((0, 500), (1, 1000), (0, 40)):
        model = Half(ctx=int(rng.integers(0, 8)), flen=flen, layer_seq=int(rng.integers(0, 256)))
        rows = min(1024, HALF_ELEMENTS // model.stride)
        dut._log.info("half %d, flen %d, %d rows, context %d", half, flen, rows, model.ctx)
        await bench.open(half, model)
        vertices = [int(v) for v in rng.choice(rows, size=24, replace=False)]
        if rows - 1 not in vertices:
            vertices[-1] = rows - 1
        bench.partial_answers.clear()
        expected = []
        for step in range(120):
            vertex = vertices[int(rng.integers(0, len(vertices)))]
            first = 256 * int(rng.integers(0, (model.stride + 255) // 256))
            if step % 3 == 2:
                bench.drive_partial(half, model.ctx, vertex, first)
                expected.append(model.read(vertex, first, LANES))
                dut._log.debug("read %d: vertex %d first %d touched %s", len(expected) - 1, vertex, first,
                               vertex in model.touched)
            else:
                mask = int(rng.integers(1, 1 << 16))
                values = random_values(rng)
                final = bool(rng.integers(0, 2))
                count = int(rng.integers(0, 1 << 24))
                bench.drive_write(half, model, vertex, first, mask, values, final, count)
                model.write(vertex, first, mask, values, final, count)
                dut._log.debug("write vertex %d first %d mask %04x", vertex, first, mask)
            await bench.cycle()
        for _ in range(6):
            await bench.cycle()
        assert len(bench.partial_answers) == len(expected)
        for index, (word, (want, _, known)) in enumerate(zip(bench.partial_answers, expected)):
            got = unpack(word, LANES)
            bad = np.nonzero((got != want) & known)[0]
            assert len(bad) == 0, (f"partial read {index} differs in {len(bad)} elements, "
                                   f"first {int(bad[0])}: {int(got[bad[0]])} for {int(want[bad[0]])}")
        await bench.close(half, model)
        await bench.take(half)
        await bench.read_rows(half, model, sorted(set(vertices)) + [v for v in range(3) if v not in vertices])
        await bench.release(half)
        await ReadOnly()
        assert (int(dut.half_free.value) >> half) & 1, "half not free after release"
        await RisingEdge(dut.clk)
    assert int(dut.u_pipe_checker.failures.value) == 0


@cocotb.test()
async def test_write_read_order(dut):
    """A read one cycle after a write sees it; a read in the same cycle sees the old row."""
    bench = await start(dut)
    rng = np.random.default_rng(2)
    model = Half(ctx=3, flen=256)
    await bench.open(1, model)
    old = random_values(rng)
    new = random_values(rng)
    bench.drive_write(1, model, 7, 0, 0xFFFF, old, True, 5)
    await bench.cycle()
    bench.partial_answers.clear()
    bench.drive_write(1, model, 7, 0, 0xFFFF, new, True, 6)
    bench.drive_partial(1, 3, 7, 0)
    await bench.cycle()
    bench.drive_partial(1, 3, 7, 0)
    await bench.cycle()
    for _ in range(5):
        await bench.cycle()
    assert len(bench.partial_answers) == 2
    assert np.array_equal(unpack(bench.partial_answers[0], LANES), np.array(old)), "same-cycle read not old"
    assert np.array_equal(unpack(bench.partial_answers[1], LANES), np.array(new)), "next-cycle read not new"
    assert int(dut.u_pipe_checker.failures.value) == 0


@cocotb.test()
async def test_handoff_order(dut):
    """A younger ready half waits for the older one, which goes first."""
    bench = await start(dut)
    older = Half(ctx=1, flen=64, layer_seq=4)
    younger = Half(ctx=2, flen=64, layer_seq=9)
    await bench.open(1, older)
    await bench.open(0, younger)
    await bench.close(0, younger)
    for _ in range(10):
        await ReadOnly()
        assert int(dut.m_iv_valid.value) == 0, "younger half offered before the older one"
        await bench.cycle()
    await bench.close(1, older)
    await bench.take(1)
    await bench.take(0)
    await ReadOnly()
    assert int(dut.half_free.value) == 0
    await RisingEdge(dut.clk)
    await bench.release(0)
    await bench.release(1)
    await ReadOnly()
    assert int(dut.half_free.value) == 3
    assert int(dut.u_pipe_checker.failures.value) == 0


@cocotb.test()
async def test_kill_states(dut):
    """A kill frees aggregating and ready halves at once; a combining half waits for release."""
    bench = await start(dut)
    first = Half(ctx=5, flen=128)
    second = Half(ctx=6, flen=128)
    await bench.open(0, first)
    await bench.close(0, first)
    await bench.take(0)
    await bench.open(1, second)
    await ReadOnly()
    assert int(dut.idle.value) == 0xFF & ~(1 << 5) & ~(1 << 6)
    await RisingEdge(dut.clk)
    dut.ctx_kill.value = (1 << 5) | (1 << 6)
    for _ in range(3):
        await bench.cycle()
    await ReadOnly()
    assert int(dut.half_free.value) == 0b10, "aggregating half not freed or combining half freed"
    assert (int(dut.idle.value) >> 6) & 1 and not (int(dut.idle.value) >> 5) & 1
    await RisingEdge(dut.clk)

    # Row reads of the killed combining half are still answered
    await bench.read_rows(0, first, [0, 1])
    await bench.release(0)
    await bench.cycle()
    await ReadOnly()
    assert int(dut.half_free.value) == 0b11 and int(dut.idle.value) == 0xFF
    await RisingEdge(dut.clk)
    dut.ctx_kill.value = 0
    assert int(dut.u_pipe_checker.failures.value) == 0



async def wait_offer(bench, expected_half):
    dut = bench.dut
    for _ in range(WATCHDOG):
        await ReadOnly()
        if int(dut.m_iv_valid.value):
            break
        await bench.cycle()
    else:
        raise AssertionError("no interval offered")
    assert int(dut.m_iv_half.value) == expected_half, \
        f"half {int(dut.m_iv_half.value)} offered, expected {expected_half}"
    await RisingEdge(dut.clk)


@cocotb.test()
async def test_kill_meets_take(dut):
    """A half taken in the cycle of its owner's kill is held until released; one left offered is freed."""
    bench = await start(dut)
    taken = Half(ctx=3, flen=64)
    left = Half(ctx=4, flen=64)

    # Kill the owner in the cycle the receiver takes the offer
    await bench.open(0, taken)
    await bench.close(0, taken)
    await wait_offer(bench, 0)
    dut.ctx_kill.value = 1 << taken.ctx
    dut.m_iv_ready.value = 1
    await ReadOnly()
    assert int(dut.m_iv_valid.value) == 1, "offer withdrawn in the cycle of the kill"
    dut._log.info("half 0 taken in the cycle its owner, context %d, is killed", taken.ctx)
    await bench.cycle()

    # Check that the taken half waits for its release
    for _ in range(4):
        await ReadOnly()
        assert int(dut.half_free.value) & 1 == 0, "half taken in the cycle of the kill was freed before its release"
        assert not (int(dut.idle.value) >> taken.ctx) & 1, "killed context idle while its half is held"
        await bench.cycle()
    await bench.read_rows(0, taken, [0])

    # Kill the next owner while its offer waits and nothing takes it
    await bench.open(1, left)
    await bench.close(1, left)
    await wait_offer(bench, 1)
    dut.ctx_kill.value = (1 << taken.ctx) | (1 << left.ctx)
    await bench.cycle()
    await ReadOnly()
    assert int(dut.m_iv_valid.value) == 0, "offer of a killed context still standing after the kill"
    assert int(dut.half_free.value) == 0b10, "offered half of a killed context not freed at once"
    await RisingEdge(dut.clk)

    # Release the taken half as the receiver does
    await bench.release(0)
    await ReadOnly()
    assert int(dut.half_free.value) == 0b11, "released half not freed"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.idle.value) == 0xFF, f"idle {int(dut.idle.value):#x} a cycle after the release"
    dut._log.info("half 0 freed by its release, both contexts idle")
    await RisingEdge(dut.clk)
    dut.ctx_kill.value = 0
    assert int(dut.u_pipe_checker.failures.value) == 0

@cocotb.test()
async def test_reset_in_use(dut):
    """Reset frees both halves; a new owner reads none of the old rows."""
    bench = await start(dut)
    rng = np.random.default_rng(3)
    model = Half(ctx=4, flen=128)
    await bench.open(0, model)
    for vertex in range(8):
        bench.drive_write(0, model, vertex, 0, 0xFF, random_values(rng), True, vertex + 1)
        await bench.cycle()
    await bench.reset()
    await ReadOnly()
    assert int(dut.half_free.value) == 3 and int(dut.idle.value) == 0xFF
    await RisingEdge(dut.clk)
    fresh = Half(ctx=4, flen=128, layer_seq=1)
    await bench.open(0, fresh)
    await bench.close(0, fresh)
    await bench.take(0)
    await bench.read_rows(0, fresh, list(range(8)))
    await bench.release(0)
    assert int(dut.u_pipe_checker.failures.value) == 0


@cocotb.test()
async def test_hidden_rows(dut):
    """Hidden rows of a chained layer fill a half beside its aggregated rows, and neither overwrites the other"""
    bench = await start(dut)
    rng = np.random.default_rng(4)
    flen, hidden = 500, 128
    rows = HALF_ELEMENTS // (pad16(flen) + pad16(hidden))
    model = Half(ctx=2, flen=flen, layer_seq=7)
    dut._log.info("flen %d, hidden %d: %d rows fill the half", flen, hidden, rows)

    # Open with the chain fields, fill every aggregated row, then hand the half over
    vector = put(info(model.ctx, 1, flen, model.layer_seq), "BW_D_MLP_NEXT", 1)
    dut.s_ivopen_valid.value = 1
    dut.s_ivopen_half.value = 1
    dut.s_ivopen_info.value = put(vector, "BW_D_HIDDEN", hidden)
    await bench.cycle()
    for vertex in range(rows):
        for first in range(0, model.stride, 256):
            values = random_values(rng)
            bench.drive_write(1, model, vertex, first, 0xFFFF, values, first + 256 >= model.stride, vertex)
            model.write(vertex, first, 0xFFFF, values, first + 256 >= model.stride, vertex)
            await bench.cycle()
    await bench.close(1, model)
    await bench.take(1)

    # Write the hidden rows as bw_post does, 64 elements per write, leaving one row out
    hidden_rows = np.array([[int(v) for v in rng.integers(-128, 128, size=pad16(hidden))] for _ in range(rows)])
    for vertex in range(rows):
        if vertex == 5:
            continue
        for first in range(0, pad16(hidden), 64):
            dut.s_hw_valid.value = 1
            dut.s_hw_half.value = 1
            dut.s_hw_ctx.value = model.ctx
            dut.s_hw_vertex.value = vertex
            dut.s_hw_first.value = first
            dut.s_hw_mask.value = 0xF
            dut.s_hw_data.value = pack(hidden_rows[vertex][first:first + 64])
            await bench.cycle()
    await bench.cycle()

    # Every aggregated row is intact
    dut._log.info("reading back %d aggregated rows", rows)
    await bench.read_rows(1, model, list(range(rows)))

    # Hidden rows read back with count 0; the unwritten one reads as zero
    dut._log.info("reading back %d hidden rows", rows)
    bench.comb_answers.clear()
    requests = []
    for vertex in range(rows):
        for group in range(hidden // 32):
            dut.s_cr_valid.value = 1
            dut.s_cr_half.value = 1
            dut.s_cr_vertex.value = vertex
            dut.s_cr_group.value = group
            dut.s_cr_hidden.value = 1
            requests.append((vertex, group))
            await bench.cycle()
    for _ in range(6):
        await bench.cycle()
    assert len(bench.comb_answers) == len(requests)
    for (vertex, group), (data, count) in zip(requests, bench.comb_answers):
        want = np.zeros(32, dtype=np.int64) if vertex == 5 else hidden_rows[vertex][32 * group:32 * group + 32]
        assert np.array_equal(unpack(data, 32), want), f"hidden row {vertex} group {group} differs"
        assert count == 0, f"hidden row {vertex} answered count {count}"
    await bench.release(1)
    assert int(dut.u_pipe_checker.failures.value) == 0
