"""INT8 reduction lane against the reference model"""

import cocotb
import numpy as np
from cocotb.clock import Clock

from float_common import counts, stream
from model import arith

LANE_LATENCY = 9


def reference(acc, count, mean, empty, mult, shift):
    value = acc
    if mean:
        value = 0 if empty else arith.rshift_away(acc * arith.recip(count), 17)
    return arith.sat(arith.rshift_away(value * mult, shift), 8)


def near_shift(rng, acc, count, mean, mult):
    """A shift that leaves the result close to the INT8 range, so rounding is exercised."""
    value = abs(acc * arith.recip(count)) >> 17 if mean else abs(acc)
    bits = (value * mult).bit_length()
    return int(min(63, max(0, bits - 7 + int(rng.integers(-2, 3)))))


@cocotb.test()
async def test_lane(dut):
    """Plain, MEAN and empty MEAN sums at one element per cycle, with random and edge scales."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(7)
    total = 6000
    edges = [0, 1, -1, 2, -2, (1 << 31) - 1, -(1 << 31), 1 << 16, -(1 << 16), 0xFFFF, -0xFFFF, 65535 << 15]
    sums = edges + [int(v) for v in rng.integers(-(1 << 31), 1 << 31, size=total // 2)]
    sums += [int(v) for v in rng.integers(-5000, 5000, size=total - len(sums))]
    terms = counts(rng, total)

    inputs = []
    expected = []
    for index, (acc, n) in enumerate(zip(sums, terms)):
        mean = int(rng.random() < 0.6)
        empty = int(mean and rng.random() < 0.05)
        mult = int(rng.choice([0, 1, 0xFFFF, 0x8000])) if index % 17 == 0 else int(rng.integers(0, 1 << 16))
        if index % 3 == 0:
            shift = int(rng.integers(0, 64))
        else:
            shift = near_shift(rng, acc, n, mean, mult)
        recip = 0 if empty else arith.recip(n)
        expected.append(reference(acc, n, mean, empty, mult, shift) & 0xFF)
        inputs.append({"acc": acc & 0xFFFFFFFF, "recip": recip, "mean": mean, "empty": empty,
                       "mult": mult, "shift": shift})

    dut._log.info("streaming %d elements back to back", total)
    results = await stream(dut, inputs, "h", LANE_LATENCY)
    errors = [(i["acc"], i["mean"], i["mult"], i["shift"], e, r)
              for i, e, r in zip(inputs, expected, results) if e != r]
    unsaturated = sum(1 for e in expected if e not in (0x7F, 0x80))
    dut._log.info("%d mismatches, %d results inside the INT8 range", len(errors), unsaturated)
    assert unsaturated > total // 3, "too few results away from saturation to check rounding"
    assert not errors, f"first mismatches (acc, mean, mult, shift, expected, seen): {errors[:8]}"
