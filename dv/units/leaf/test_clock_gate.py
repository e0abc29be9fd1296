"""Clock gate tests"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

PERIOD = 10


async def high_phase(dut):
    """Return gclk at a quarter and three quarters of the next high phase."""
    await RisingEdge(dut.clk)
    await Timer(PERIOD // 4, unit="ns")
    early = int(dut.gclk.value)
    await Timer(PERIOD // 4, unit="ns")
    late = int(dut.gclk.value)
    return early, late


@cocotb.test()
async def test_gating(dut):
    """gclk follows clk only while en or test_en was high in the low phase."""
    dut.en.value = 0
    dut.test_en.value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD, unit="ns").start())
    await FallingEdge(dut.clk)

    for en, test_en, expected in ((0, 0, 0), (1, 0, 1), (0, 1, 1), (1, 1, 1), (0, 0, 0)):
        await FallingEdge(dut.clk)
        dut.en.value = en
        dut.test_en.value = test_en
        for _ in range(3):
            early, late = await high_phase(dut)
            assert (early, late) == (expected, expected), \
                f"en {en}, test_en {test_en}: gclk {early}{late} in the high phase"
        dut._log.info("en %d, test_en %d: gclk %s", en, test_en, "runs" if expected else "stopped")

    # Keep the pulse whole when en changes in the high phase
    for start, change in ((1, 0), (0, 1)):
        await FallingEdge(dut.clk)
        dut.en.value = start
        await RisingEdge(dut.clk)
        await Timer(PERIOD // 8, unit="ns")
        dut.en.value = change
        await Timer(PERIOD // 4, unit="ns")
        assert int(dut.gclk.value) == start, "gclk changed inside a high phase"
        early, late = await high_phase(dut)
        assert (early, late) == (change, change), "new enable not taken in the next cycle"
