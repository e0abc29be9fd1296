"""Binary32 adder against the reference model"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import arith
from test_flane import f32_patterns

LATENCY = 3


def ties(rng, count):
    """Pairs one exponent apart whose exact sum lies halfway between two binary32 values."""
    pairs = []
    for _ in range(count):
        exponent = int(rng.integers(100, 150))
        sign = int(rng.integers(0, 2)) << 31
        other = sign ^ (int(rng.integers(0, 2)) << 31)
        a = sign | (exponent << 23) | int(rng.integers(0, 1 << 23))
        b = other | ((exponent - 1) << 23) | (int(rng.integers(0, 1 << 23)) | 1)
        pairs.append((a, b))
    return pairs


@cocotb.test()
async def test_sums(dut):
    """Random, special, cancelling and halfway sums, one per cycle."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(53)
    total = 6000
    pairs = list(zip(f32_patterns(rng, total), f32_patterns(rng, total))) + ties(rng, 2000)
    # Cancel exactly or in the low bits
    for index in range(0, len(pairs), 9):
        a = pairs[index][0]
        pairs[index] = (a, a ^ 0x80000000 ^ int(rng.integers(0, 8)))
    expected = []
    for a, b in pairs:
        total_value = arith.fadd(arith.canon(arith.bits_f32(np.uint32(a))), arith.canon(arith.bits_f32(np.uint32(b))))
        expected.append(int(arith.f32_bits(total_value)))

    dut._log.info("streaming %d sums", len(pairs))
    results = []
    for cycle in range(len(pairs) + LATENCY):
        await RisingEdge(dut.clk)
        if cycle < len(pairs):
            dut.a.value, dut.b.value = pairs[cycle]
        await ReadOnly()
        if cycle >= LATENCY:
            results.append(int(dut.sum.value))
        if cycle and cycle % 2000 == 0:
            dut._log.info("cycle %d of %d", cycle, len(pairs) + LATENCY)
    errors = [(hex(a), hex(b), hex(e), hex(r)) for (a, b), e, r in zip(pairs, expected, results) if e != r]
    dut._log.info("%d mismatches", len(errors))
    assert not errors, f"first mismatches (a, b, expected, seen): {errors[:8]}"
