"""Shared stimulus of the BF16 input-stage benches"""

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from model import arith


def f32_patterns(rng, count):
    """Random binary32 patterns weighted towards specials, subnormals and sums of features."""
    pool = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x00800000,
            0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00000005, 0x807FFFFF, 0x3F7FFF80, 0x3F808000,
            0x3F818000, 0x00FFFFFF]
    values = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.15:
            values.append(pool[int(rng.integers(0, len(pool)))])
        elif pick < 0.75:
            exponent = int(rng.integers(100, 156))
            values.append((int(rng.integers(0, 2)) << 31) | (exponent << 23) | int(rng.integers(0, 1 << 23)))
        else:
            values.append(int(rng.integers(0, 1 << 32)))
    return values


def counts(rng, total):
    fixed = [1, 2, 3, 5, 7, 25, 1000, (1 << 24) - 1, 1 << 23, 3 << 21, 0xAAAAAA, 0x555555, 11, 13, 4096]
    drawn = [int(v) for v in rng.integers(1, 1 << 24, size=total // 2)]
    small = [int(v) for v in rng.integers(1, 300, size=total - total // 2 - len(fixed))]
    return fixed + drawn + small


async def stream(dut, inputs, output, latency):
    """Drive one input set per cycle and collect the output latency cycles later."""
    results = []
    for cycle in range(len(inputs) + latency):
        await RisingEdge(dut.clk)
        if cycle < len(inputs):
            for name, value in inputs[cycle].items():
                getattr(dut, name).value = value
        await ReadOnly()
        if cycle >= latency:
            results.append(int(getattr(dut, output).value))
        if cycle and cycle % 2000 == 0:
            dut._log.info("cycle %d of %d", cycle, len(inputs) + latency)
    return results


