"""Binary32 reciprocal of a term count against the reference model"""

import cocotb
import numpy as np
from cocotb.clock import Clock

from float_common import counts, stream
from model import arith

RECIP_LATENCY = 33


@cocotb.test()
async def test_recip(dut):
    """fp32(1/n) rounded to nearest even for counts up to 2^24 - 1, one per cycle."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(41)
    values = counts(rng, 3000)
    expected = [int(arith.f32_bits(arith.fp32_recip(n))) for n in values]
    dut._log.info("streaming %d counts", len(values))
    results = await stream(dut, [{"count": n} for n in values], "recip", RECIP_LATENCY)
    errors = [(n, hex(e), hex(r)) for n, e, r in zip(values, expected, results) if e != r]
    dut._log.info("%d mismatches", len(errors))
    assert not errors, f"first mismatches (n, expected, seen): {errors[:8]}"
