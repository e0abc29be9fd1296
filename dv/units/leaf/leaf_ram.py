"""RAM wrapper test helpers"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge


def params():
    return int(cocotb.plusargs.get("width", "32")), int(cocotb.plusargs.get("depth", "256"))


class RamModel:
    """Words and the read data that the RAM port must hold."""

    def __init__(self, depth, width, rng):
        self.depth = depth
        self.width = width
        self.rng = rng
        self.words = [None] * depth
        self.rdata = None
        self.reads = 0
        self.collisions = 0

    def address(self):
        # Reuse a few addresses often, so reads meet writes of the same word
        if self.rng.random() < 0.4:
            return self.rng.choice((0, 1, self.depth - 1, self.depth // 2))
        return self.rng.randrange(self.depth)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.clk)


def check_rdata(dut, model):
    if model.rdata is not None:
        got = int(dut.rdata.value)
        assert got == model.rdata, f"rdata {got:#x}, expected {model.rdata:#x}"
