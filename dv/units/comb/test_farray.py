"""BF16 array against exact products and binary32 sums in ascending k"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import arith

ROWS = 32
COLS = 64
# Row v of a tile is read this many cycles after its last k is at the array input, plus v
READ_DELAY = 67


def bf16_values(rng, shape, specials):
    """Random BF16 patterns near one, with NaN, infinities, signed zeros and subnormals when asked."""
    values = arith.f32_to_bf16(rng.standard_normal(shape).astype(np.float32))
    if specials:
        pool = np.array([0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x0001, 0x807F, 0x7F7F, 0x0080],
                        dtype=np.uint16)
        mask = rng.random(shape) < 0.01
        values = np.where(mask, pool[rng.integers(0, len(pool), size=shape)], values)
    return values.astype(np.uint16)


def expected_tile(h, w):
    """y[v][j] from the first product on, one binary32 rounding per product and sum."""
    h32 = arith.bf16_to_f32(h)
    w32 = arith.bf16_to_f32(w)
    y = arith.fmul(h32[:, 0:1], w32[0][None, :])
    for k in range(1, h.shape[1]):
        y = arith.fadd(y, arith.fmul(h32[:, k:k + 1], w32[k][None, :]))
    return arith.f32_bits(y)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= int(value) << (width * index)
    return word


async def run_tiles(dut, tiles, gaps, wait_first=True):
    """Stream tiles back to back at one k per four cycles and read each row on its cycle.

    Without wait_first the first operands are driven in the current cycle.
    """
    schedule = {}
    cycle = 0
    for tile, (h, w) in enumerate(tiles):
        depth = h.shape[1]
        for k in range(depth):
            schedule[cycle] = (pack(h[:, k], 16), pack(w[k], 16), k == 0, k == depth - 1)
            cycle += 4 + (gaps[tile] if k % 5 == 2 else 0)
        last_cycle = cycle - 4 - (gaps[tile] if (depth - 1) % 5 == 2 else 0)
        for row in range(ROWS):
            schedule.setdefault(("read", last_cycle + READ_DELAY + row), []).append((tile, row))

    results = [np.zeros((ROWS, COLS), dtype=np.uint32) for _ in tiles]
    pending = []
    end = max(c for key in schedule for c in ([key] if isinstance(key, int) else [key[1]])) + 4
    for now in range(end + 1):
        if now or wait_first:
            await RisingEdge(dut.clk)
        operands = schedule.get(now)
        dut.act_valid.value = int(operands is not None)
        if operands is not None:
            dut.act.value, dut.weight.value, dut.act_first.value, dut.act_last.value = operands
        reads = schedule.get(("read", now), [])
        assert len(reads) <= 1, "two tiles read in one cycle"
        dut.drain_valid.value = int(bool(reads))
        if reads:
            dut.drain_row.value = reads[0][1]
        pending.append(reads[0] if reads else None)
        await ReadOnly()
        if len(pending) > 2:
            target = pending[-3]
            if target is not None:
                assert int(dut.row_valid.value) == 1, "row_valid missing"
                data = int(dut.row_data.value)
                tile, row = target
                results[tile][row] = [(data >> (32 * j)) & 0xFFFFFFFF for j in range(COLS)]
        if now and now % 1000 == 0:
            dut._log.info("cycle %d of %d", now, end)
    return results


def checker_failures(dut):
    return int(dut.u_farray_checker.failures.value)


async def check(dut, seed, depths, gaps, specials, wait_first=True):
    rng = np.random.default_rng(seed)
    tiles = [(bf16_values(rng, (ROWS, depth), specials), bf16_values(rng, (depth, COLS), specials))
             for depth in depths]
    dut._log.info("tiles of depth %s", depths)
    results = await run_tiles(dut, tiles, gaps, wait_first)
    for index, (h, w) in enumerate(tiles):
        expected = expected_tile(h, w)
        wrong = np.argwhere(expected != results[index])
        dut._log.info("tile %d: %d of %d sums differ", index, len(wrong), ROWS * COLS)
        assert len(wrong) == 0, (f"tile {index} first differences (v, j, expected, seen): " +
                                 str([(int(v), int(j), hex(int(expected[v, j])), hex(int(results[index][v, j])))
                                      for v, j in wrong[:6]]))
    assert checker_failures(dut) == 0, "checker assertions failed"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.act_valid.value = 0
    dut.drain_valid.value = 0
    dut.drain_row.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_tiles(dut):
    """Back-to-back tiles of depth 20 (the shortest the read timing allows), 33 and 128."""
    await start(dut)
    await check(dut, 61, [20, 33, 128, 20], [0, 0, 0, 0], specials=False)


@cocotb.test()
async def test_gaps_specials(dut):
    """Gaps between k, NaN, infinities, signed zeros and subnormal operands."""
    await start(dut)
    await check(dut, 62, [40, 21, 64], [3, 1, 0], specials=True)


@cocotb.test()
async def test_reset(dut):
    """Reset in the middle of a tile, then a new tile in the first cycle after reset."""
    await start(dut)
    rng = np.random.default_rng(63)
    dut._log.info("streaming half a tile")
    for k in range(10):
        dut.act_valid.value = 1
        dut.act.value = pack(bf16_values(rng, (ROWS,), False), 16)
        dut.weight.value = pack(bf16_values(rng, (COLS,), False), 16)
        dut.act_first.value = int(k == 0)
        dut.act_last.value = 0
        await RisingEdge(dut.clk)
        dut.act_valid.value = 0
        for _ in range(int(rng.integers(0, 4)) + 3):
            await RisingEdge(dut.clk)
    dut._log.info("reset in mid-tile")
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await check(dut, 64, [24, 33], [0, 0], specials=True, wait_first=False)
