"""BF16 lane tests against binary32 arithmetic with flush to zero"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from aggmodel import bf16_product, f32_add, f32_max, f32_min

OP_ADD, OP_MAX, OP_MIN = 0, 1, 2
LATENCY = 4


def bf16_patterns(rng, count):
    """Random BF16 patterns weighted towards zeros, subnormals, infinities, NaNs and near ties."""
    values = rng.integers(0, 1 << 16, size=count)
    special = rng.random(count)
    pool = np.array([0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x0001, 0x807F, 0x3F80, 0xBF80,
                     0x0080, 0x8080, 0x7F7F, 0xFF7F])
    values = np.where(special < 0.15, pool[rng.integers(0, len(pool), size=count)], values)
    narrow = (rng.integers(0x3E00, 0x4100, size=count) | (rng.integers(0, 2, size=count) << 15))
    values = np.where((special >= 0.15) & (special < 0.6), narrow, values)
    return [int(v) for v in values]


def f32_patterns(rng, count):
    pool = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00800000, 0x80800000,
            0x7F7FFFFF, 0xFF7FFFFF, 0x00000005]
    values = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.1:
            values.append(pool[int(rng.integers(0, len(pool)))])
        elif pick < 0.7:
            exponent = int(rng.integers(110, 146))
            values.append((int(rng.integers(0, 2)) << 31) | (exponent << 23) | int(rng.integers(0, 1 << 23)))
        else:
            values.append(int(rng.integers(0, 1 << 32)))
    return values


async def run_cases(dut, features, multipliers, accumulators, ops, starts):
    """Drive one case per cycle and compare each sum with the binary32 model."""
    count = len(features)
    expected = []
    for x, m, acc, op, start in zip(features, multipliers, accumulators, ops, starts):
        term = bf16_product(x, m)
        if start:
            expected.append(term)
        elif op == OP_ADD:
            expected.append(f32_add(term, acc))
        elif op == OP_MAX:
            expected.append(f32_max(term, acc))
        else:
            expected.append(f32_min(term, acc))

    dut.advance.value = 1
    results = []
    for cycle in range(count + LATENCY + 1):
        await RisingEdge(dut.clk)
        if cycle < count:
            dut.feature.value = features[cycle]
            dut.multiplier.value = multipliers[cycle]
        if 1 <= cycle <= count:
            dut.acc_in.value = accumulators[cycle - 1]
            dut.op.value = ops[cycle - 1]
            dut.start.value = starts[cycle - 1]
        await ReadOnly()
        if cycle >= LATENCY:
            results.append(int(dut.sum.value))
        if cycle % 2000 == 0:
            dut._log.info("cycle %d", cycle)

    mismatches = 0
    for index, (got, want) in enumerate(zip(results, expected)):
        if got != want:
            mismatches += 1
            if mismatches <= 10:
                dut._log.error("case %d: x %04x m %04x acc %08x op %d start %d: got %08x expected %08x",
                               index, features[index], multipliers[index], accumulators[index],
                               ops[index], starts[index], got, want)
    dut._log.info("%d cases, %d mismatches", len(expected), mismatches)
    assert len(results) >= count
    assert mismatches == 0


@cocotb.test()
async def test_lane_random(dut):
    """Products, sums, MAX and MIN of random and special operands, one per cycle."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(31)
    count = 6000
    features = bf16_patterns(rng, count)
    multipliers = bf16_patterns(rng, count)
    accumulators = f32_patterns(rng, count)
    ops = [int(v) for v in rng.integers(0, 3, size=count)]
    starts = [int(v) for v in rng.random(count) < 0.1]
    await run_cases(dut, features, multipliers, accumulators, ops, starts)


@cocotb.test()
async def test_lane_cancellation(dut):
    """Sums whose operands nearly cancel, at equal and adjacent exponents, and rounding ties."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(47)
    count = 4000
    features = bf16_patterns(rng, count)
    multipliers = bf16_patterns(rng, count)
    accumulators = []
    for x, m in zip(features, multipliers):
        term = bf16_product(x, m)
        pick = rng.random()
        if pick < 0.4:
            # Opposite sign, same exponent, a few low bits apart
            value = (term ^ 0x80000000) + int(rng.integers(-64, 65))
        elif pick < 0.7:
            # Opposite sign, one exponent apart
            value = (term ^ 0x80000000) + (int(rng.choice([-1, 1])) << 23) + int(rng.integers(-(1 << 22), 1 << 22))
        elif pick < 0.85:
            # Same sign, low bits that tie when aligned
            value = term + (int(rng.integers(1, 4)) << 23) + int(rng.integers(0, 8))
        else:
            # Exponents near the bottom of the range
            value = (int(rng.integers(0, 2)) << 31) | (int(rng.integers(1, 4)) << 23) | int(rng.integers(0, 1 << 23))
        accumulators.append(value & 0xFFFFFFFF)
    ops = [OP_ADD] * count
    starts = [0] * count
    await run_cases(dut, features, multipliers, accumulators, ops, starts)
