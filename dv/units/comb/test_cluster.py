"""BF16 clusters of the INT8 array against exact products and binary32 sums in ascending k"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import arith

# Row v of a tile is read this many cycles after its last k is at the array input, plus v.
# The sequencer puts a BF16 low byte on the input three cycles after the issue and reads at 76 + v,
# and an INT8 operand two cycles after the issue and reads at 69 + v.
READ_BF16 = 73
READ_INT8 = 67
# Cycles without an operand on a pair before its format may change
QUIET = 128


def bf16_values(rng, size, specials):
    """Random BF16 patterns near one, with NaN, infinities, signed zeros and subnormals when asked."""
    values = arith.f32_to_bf16(rng.standard_normal(size).astype(np.float32))
    if specials:
        pool = np.array([0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x0001, 0x807F, 0x7F7F, 0x0080],
                        dtype=np.uint16)
        mask = rng.random(size) < 0.02
        values = np.where(mask, pool[rng.integers(0, len(pool), size=size)], values)
    return values.astype(np.uint16)


def expected_bf16(h, w):
    """y[v][j] from the first product on, one binary32 rounding per product and sum."""
    h32 = arith.bf16_to_f32(h)
    w32 = arith.bf16_to_f32(w)
    y = arith.fmul(h32[:, 0:1], w32[0][None, :])
    for k in range(1, h.shape[1]):
        y = arith.fadd(y, arith.fmul(h32[:, k:k + 1], w32[k][None, :]))
    return arith.f32_bits(y)


def expected_int8(h, w):
    return (h.astype(np.int64) @ w.astype(np.int64)).astype(np.int32).view(np.uint32)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


class Schedule:
    """Operands and row reads per cycle, for the joined input (main) and the bottom pair's own input."""

    def __init__(self):
        self.drive = {}
        self.reads = {}
        self.end = 0

    def put(self, cycle, port, values):
        self.drive.setdefault(cycle, {}).setdefault(port, {}).update(values)
        self.end = max(self.end, cycle)

    def read(self, cycle, port, key):
        slot = self.reads.setdefault(cycle, {})
        assert port not in slot, f"two rows read on port {port} in cycle {cycle}"
        slot[port] = key
        self.end = max(self.end, cycle + 3)

    def bf16_tile(self, start, port, h, w, rows_read, gap_at=None, gap=0, tag=None):
        """Stream a BF16 tile, low bytes then high bytes, one k every four cycles or more."""
        cycle = start
        depth = h.shape[1]
        for k in range(depth):
            low_a = h[:, k] & 0xFF
            high_a = h[:, k] >> 8
            low_w = w[k] & 0xFF
            high_w = w[k] >> 8
            self.put(cycle, port, {"a": pack(low_a, 8), "w": pack(low_w, 8), "valid": 1,
                                   "first": int(k == 0), "last": int(k == depth - 1)})
            self.put(cycle + 1, port, {"a": pack(high_a, 8), "w": pack(high_w, 8), "valid": 0,
                                       "first": 0, "last": 0})
            last = cycle
            cycle += 4 + (gap if gap_at is not None and k % gap_at == gap_at - 1 else 0)
        for row in range(rows_read):
            self.read(last + READ_BF16 + row, port, (tag, row))
        return last

    def int8_tile(self, start, port, h, w, rows_read, tag=None):
        depth = h.shape[1]
        for k in range(depth):
            self.put(start + k, port, {"a": pack(h[:, k], 8), "w": pack(w[k], 8), "valid": 1,
                                       "first": int(k == 0), "last": int(k == depth - 1)})
        last = start + depth - 1
        for row in range(rows_read):
            self.read(last + READ_INT8 + row, port, (tag, row))
        return last


PORTS = {
    "main": ("act", "weight", "act_valid", "act_first", "act_last", "drain_valid", "drain_row", "row_valid",
             "row_data"),
    "bottom": ("act_b", "weight_b", "act_b_valid", "act_b_first", "act_b_last", "drain_b_valid", "drain_b_row",
               "row_b_valid", "row_b_data"),
}


async def run(dut, schedule, cols, wait_first=True):
    """Drive the schedule cycle by cycle and collect every row two cycles after its read.

    Without wait_first the first operands are driven in the current cycle.
    """
    results = {}
    pending = []
    for now in range(schedule.end + 1):
        if now or wait_first:
            await RisingEdge(dut.clk)
        driven = schedule.drive.get(now, {})
        for port, names in PORTS.items():
            act, weight, valid, first, last, drain_valid, drain_row = names[:7]
            values = driven.get(port)
            getattr(dut, valid).value = values["valid"] if values else 0
            if values:
                getattr(dut, act).value = values["a"]
                getattr(dut, weight).value = values["w"]
                getattr(dut, first).value = values["first"]
                getattr(dut, last).value = values["last"]
            read = schedule.reads.get(now, {}).get(port)
            getattr(dut, drain_valid).value = int(read is not None)
            if read is not None:
                getattr(dut, drain_row).value = read[1]
        pending.append(schedule.reads.get(now, {}))
        await ReadOnly()
        if len(pending) > 2:
            for port, key in pending[-3].items():
                row_valid, row_data = PORTS[port][7:]
                assert int(getattr(dut, row_valid).value) == 1, f"{port} row_valid missing for {key}"
                data = int(getattr(dut, row_data).value)
                results[key] = [(data >> (32 * j)) & 0xFFFFFFFF for j in range(cols)]
        if now and now % 1000 == 0:
            dut._log.info("cycle %d of %d", now, schedule.end)
    return results


def compare(dut, label, expected, results, tag, row_offset=0):
    seen = np.array([results[(tag, row)] for row in range(expected.shape[0])], dtype=np.uint32)
    wrong = np.argwhere(expected != seen)
    dut._log.info("%s: %d of %d sums differ", label, len(wrong), expected.size)
    assert len(wrong) == 0, (f"{label} first differences (v, j, expected, seen): " +
                             str([(int(v) + row_offset, int(j), hex(int(expected[v, j])), hex(int(seen[v, j])))
                                  for v, j in wrong[:6]]))


def checker_failures(dut):
    return int(dut.u_array_checker.failures.value)


async def start(dut, float_top, float_bottom, split=0):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    for names in PORTS.values():
        getattr(dut, names[2]).value = 0
        getattr(dut, names[5]).value = 0
        getattr(dut, names[6]).value = 0
    dut.split.value = split
    dut.float_top.value = float_top
    dut.float_bottom.value = float_bottom
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)


async def joined_bf16(dut, seed, depths, gap_at, gap, specials):
    rows, cols = len(dut.act.value) // 8, len(dut.weight.value) // 8
    rng = np.random.default_rng(seed)
    schedule = Schedule()
    cycle = 0
    tiles = []
    for index, depth in enumerate(depths):
        h = bf16_values(rng, (rows, depth), specials)
        w = bf16_values(rng, (depth, cols), specials)
        last = schedule.bf16_tile(cycle, "main", h, w, rows, gap_at, gap, tag=index)
        tiles.append((h, w))
        cycle = max(last + 4, last + 66 - 4 * (depths[index + 1] - 1) if index + 1 < len(depths) else 0)
    dut._log.info("BF16 tiles of depth %s joined", depths)
    results = await run(dut, schedule, cols)
    for index, (h, w) in enumerate(tiles):
        compare(dut, f"tile {index}", expected_bf16(h, w), results, index)


@cocotb.test()
async def test_tiles(dut):
    """Back-to-back BF16 tiles of depth 17 (the shortest at the 66-cycle rule), 33, 128 and 1, joined."""
    await start(dut, 1, 1)
    await joined_bf16(dut, 61, [17, 33, 128, 17, 1, 2], None, 0, specials=False)
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_gaps_specials(dut):
    """Gaps between k, NaN, infinities, signed zeros and subnormal operands."""
    await start(dut, 1, 1)
    await joined_bf16(dut, 62, [40, 21, 64], 5, 3, specials=True)
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_split_formats(dut):
    """Split pairs: BF16 on the top pair beside INT8, then beside BF16, on the bottom pair, each exact."""
    rows, cols = len(dut.act.value) // 8, len(dut.weight.value) // 8
    half = rows // 2
    rng = np.random.default_rng(65)
    await start(dut, 1, 0, split=1)
    schedule = Schedule()
    top = [(bf16_values(rng, (half, d), True), bf16_values(rng, (d, cols), True)) for d in (30, 17)]
    bottom = [(rng.integers(-128, 128, size=(half, d)), rng.integers(-128, 128, size=(d, cols))) for d in (90, 70)]
    last = schedule.bf16_tile(0, "main", np.vstack([top[0][0], np.zeros((half, 30), np.uint16)]), top[0][1], half,
                              tag=("top", 0))
    schedule.bf16_tile(last + 66, "main", np.vstack([top[1][0], np.zeros((half, 17), np.uint16)]), top[1][1],
                       half, tag=("top", 1))
    last = schedule.int8_tile(3, "bottom", bottom[0][0], bottom[0][1], half, tag=("bottom", 0))
    schedule.int8_tile(last + 66, "bottom", bottom[1][0], bottom[1][1], half, tag=("bottom", 1))
    dut._log.info("BF16 on the top pair beside INT8 on the bottom pair")
    results = await run(dut, schedule, cols)
    for index in range(2):
        compare(dut, f"top BF16 tile {index}", expected_bf16(*top[index]), results, ("top", index))
        compare(dut, f"bottom INT8 tile {index}", expected_int8(*bottom[index]), results, ("bottom", index))

    # Change the bottom pair's format after it has been quiet
    for _ in range(QUIET):
        await RisingEdge(dut.clk)
    dut.float_bottom.value = 1
    for _ in range(2):
        await RisingEdge(dut.clk)
    schedule = Schedule()
    pair = [(bf16_values(rng, (half, d), True), bf16_values(rng, (d, cols), True)) for d in (24, 40, 30, 20)]
    last = schedule.bf16_tile(0, "main", np.vstack([pair[0][0], np.zeros((half, 24), np.uint16)]), pair[0][1],
                              half, tag=("top", 2))
    schedule.bf16_tile(last + 4, "main", np.vstack([pair[1][0], np.zeros((half, 40), np.uint16)]), pair[1][1],
                       half, tag=("top", 3))
    last = schedule.bf16_tile(2, "bottom", pair[2][0], pair[2][1], half, gap_at=7, gap=1, tag=("bottom", 2))
    schedule.bf16_tile(last + 4, "bottom", pair[3][0], pair[3][1], half, tag=("bottom", 3))
    dut._log.info("BF16 tiles back to back on both pairs")
    results = await run(dut, schedule, cols)
    for index in range(2):
        compare(dut, f"top BF16 beside BF16, tile {index}", expected_bf16(*pair[index]), results, ("top", 2 + index))
        compare(dut, f"bottom BF16 beside BF16, tile {index}", expected_bf16(*pair[2 + index]), results,
                ("bottom", 2 + index), half)
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_format_change(dut):
    """INT8 joined, BF16 joined after a quiet change of format, then INT8 again: every sum exact."""
    rows, cols = len(dut.act.value) // 8, len(dut.weight.value) // 8
    rng = np.random.default_rng(66)
    await start(dut, 0, 0)
    for step, fmt in enumerate((0, 1, 0)):
        dut.float_top.value = fmt
        dut.float_bottom.value = fmt
        for _ in range(2):
            await RisingEdge(dut.clk)
        schedule = Schedule()
        if fmt:
            h, w = bf16_values(rng, (rows, 50), True), bf16_values(rng, (50, cols), True)
            schedule.bf16_tile(0, "main", h, w, rows, tag=step)
            expected = expected_bf16(h, w)
        else:
            h, w = rng.integers(-128, 128, size=(rows, 100)), rng.integers(-128, 128, size=(100, cols))
            schedule.int8_tile(0, "main", h, w, rows, tag=step)
            expected = expected_int8(h, w)
        dut._log.info("step %d in %s", step, "BF16" if fmt else "INT8")
        results = await run(dut, schedule, cols)
        compare(dut, f"step {step}", expected, results, step)
        for _ in range(QUIET):
            await RisingEdge(dut.clk)
    assert checker_failures(dut) == 0, "checker assertions failed"


@cocotb.test()
async def test_reset(dut):
    """Reset in the middle of a BF16 tile, then a new tile in the first cycle after reset."""
    rows, cols = len(dut.act.value) // 8, len(dut.weight.value) // 8
    await start(dut, 1, 1)
    rng = np.random.default_rng(63)
    dut._log.info("streaming half a tile")
    for k in range(10):
        h = bf16_values(rng, rows, False)
        w = bf16_values(rng, cols, False)
        dut.act_valid.value = 1
        dut.act.value = pack(h & 0xFF, 8)
        dut.weight.value = pack(w & 0xFF, 8)
        dut.act_first.value = int(k == 0)
        dut.act_last.value = 0
        await RisingEdge(dut.clk)
        dut.act_valid.value = 0
        dut.act.value = pack(h >> 8, 8)
        dut.weight.value = pack(w >> 8, 8)
        for _ in range(int(rng.integers(0, 4)) + 3):
            await RisingEdge(dut.clk)
    dut._log.info("reset in mid-tile")
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    schedule = Schedule()
    h, w = bf16_values(rng, (rows, 24), True), bf16_values(rng, (24, cols), True)
    schedule.bf16_tile(0, "main", h, w, rows, tag=0)
    results = await run(dut, schedule, cols, wait_first=False)
    compare(dut, "tile after reset", expected_bf16(h, w), results, 0)
    assert checker_failures(dut) == 0, "checker assertions failed"
