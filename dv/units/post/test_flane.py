"""BF16 output lane against the reference model"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import arith

LATENCY = 5


def f32_patterns(rng, count):
    """Random binary32 patterns weighted towards specials, subnormals, cancellations and ties."""
    pool = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x00800000,
            0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00000005, 0x807FFFFF, 0x3F7FFF80, 0x3F808000]
    values = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.15:
            values.append(pool[int(rng.integers(0, len(pool)))])
        elif pick < 0.8:
            exponent = int(rng.integers(115, 135))
            values.append((int(rng.integers(0, 2)) << 31) | (exponent << 23) | int(rng.integers(0, 1 << 23)))
        else:
            values.append(int(rng.integers(0, 1 << 32)))
    return values


def expected_output(y, bias, relu):
    """Bias add, ReLU and BF16 rounding; subnormal operands count as zero of their sign."""
    z = arith.fadd(arith.canon(arith.bits_f32(np.uint32(y))), arith.canon(arith.bits_f32(np.uint32(bias))))
    if relu and not np.isnan(z) and (z < 0 or (z == 0 and np.signbit(z))):
        z = np.float32(0.0)
    return int(arith.f32_to_bf16(np.asarray([z], np.float32))[0])


@cocotb.test()
async def test_lane(dut):
    """Random and special sums and biases, one per cycle, with and without ReLU."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(52)
    total = 8000
    sums = f32_patterns(rng, total)
    biases = f32_patterns(rng, total)
    # Make some pairs cancel exactly or nearly
    for index in range(0, total, 7):
        biases[index] = sums[index] ^ 0x80000000 ^ int(rng.integers(0, 4))
    relus = [int(v) for v in rng.random(total) < 0.5]
    expected = [expected_output(y, b, r) for y, b, r in zip(sums, biases, relus)]

    dut._log.info("streaming %d elements", total)
    results = []
    for cycle in range(total + LATENCY):
        await RisingEdge(dut.clk)
        if cycle < total:
            dut.sum.value = sums[cycle]
            dut.bias.value = biases[cycle]
            dut.relu.value = relus[cycle]
        await ReadOnly()
        if cycle >= LATENCY:
            results.append(int(dut.out.value))
        if cycle and cycle % 2000 == 0:
            dut._log.info("cycle %d of %d", cycle, total + LATENCY)

    errors = [(hex(y), hex(b), r, hex(e), hex(s))
              for y, b, r, e, s in zip(sums, biases, relus, expected, results) if e != s]
    dut._log.info("%d mismatches", len(errors))
    assert not errors, f"first mismatches (sum, bias, relu, expected, seen): {errors[:8]}"
