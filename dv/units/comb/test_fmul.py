"""Binary32 multiplier against the reference model"""

import cocotb
import numpy as np
from cocotb.clock import Clock

from float_common import f32_patterns, stream
from model import arith

LATENCY = 3


def ties(rng, count):
    """Operand pairs whose exact product lies halfway between two binary32 values.

    A significand of 1.5 times an odd significand below 4/3 leaves exactly the guard bit set.
    """
    pairs = []
    while len(pairs) < count:
        odd = int(rng.integers(0, 1 << 22)) | 1
        if (1 << 23) + odd >= (4 << 23) // 3:
            continue
        exponent_a = int(rng.integers(100, 150))
        exponent_b = int(rng.integers(100, 150))
        a = (int(rng.integers(0, 2)) << 31) | (exponent_a << 23) | (1 << 22)
        b = (int(rng.integers(0, 2)) << 31) | (exponent_b << 23) | odd
        pairs.append((a, b))
    return pairs


@cocotb.test()
async def test_products(dut):
    """Random, special and halfway products, one per cycle."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(43)
    total = 6000
    pairs = list(zip(f32_patterns(rng, total), f32_patterns(rng, total))) + ties(rng, 1000)
    # Products near the bottom and top of the normal range
    for _ in range(500):
        low = int(rng.integers(1, 60))
        pairs.append(((low << 23) | int(rng.integers(0, 1 << 23)), ((127 - low + int(rng.integers(-2, 3))) << 23) | int(rng.integers(0, 1 << 23))))
        high = int(rng.integers(190, 255))
        pairs.append(((high << 23) | int(rng.integers(0, 1 << 23)), ((127 + 254 - high + int(rng.integers(-2, 3))) << 23) | int(rng.integers(0, 1 << 23))))
    expected = []
    for a, b in pairs:
        product = arith.fmul(arith.canon(arith.bits_f32(np.uint32(a))), arith.canon(arith.bits_f32(np.uint32(b))))
        expected.append(int(arith.f32_bits(product)))

    dut._log.info("streaming %d products", len(pairs))
    results = await stream(dut, [{"a": a, "b": b} for a, b in pairs], "product", LATENCY)
    errors = [(hex(a), hex(b), hex(e), hex(r)) for (a, b), e, r in zip(pairs, expected, results) if e != r]
    dut._log.info("%d mismatches", len(errors))
    assert not errors, f"first mismatches (a, b, expected, seen): {errors[:8]}"
