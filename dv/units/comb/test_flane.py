"""BF16 reduction lane against the reference model"""

import cocotb
import numpy as np
from cocotb.clock import Clock

from float_common import counts, f32_patterns, stream
from model import arith

LANE_LATENCY = 9


@cocotb.test()
async def test_lane(dut):
    """MEAN scaling and BF16 rounding of random and special sums."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(42)
    total = 6000
    sums = f32_patterns(rng, total)
    terms = counts(rng, total)
    means = [int(v) for v in rng.random(total) < 0.6]
    empties = [int(v) for v in rng.random(total) < 0.05]

    inputs = []
    expected = []
    for acc, n, mean, empty in zip(sums, terms, means, empties):
        value = arith.canon(arith.bits_f32(np.uint32(acc)))
        if mean:
            value = np.float32(0.0) if empty else arith.fmul(value, arith.fp32_recip(n))
        expected.append(int(arith.f32_to_bf16(np.asarray([value], np.float32))[0]))
        recip = 0 if empty else int(arith.f32_bits(arith.fp32_recip(n)))
        inputs.append({"acc": acc, "recip": recip, "mean": mean, "empty": empty})

    dut._log.info("streaming %d elements", total)
    results = await stream(dut, inputs, "h", LANE_LATENCY)
    errors = [(hex(i["acc"]), i["mean"], hex(e), hex(r))
              for i, e, r in zip(inputs, expected, results) if e != r]
    dut._log.info("%d mismatches", len(errors))
    assert not errors, f"first mismatches (acc, mean, expected, seen): {errors[:8]}"
