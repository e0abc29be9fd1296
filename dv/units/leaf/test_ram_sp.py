"""Single-port RAM tests"""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from leaf_ram import RamModel, check_rdata, params, start


@cocotb.test()
async def test_single_port(dut):
    """Single port: writes, reads, and rdata held across writes and idle cycles."""
    width, depth = params()
    rng = random.Random(21)
    model = RamModel(depth, width, rng)
    dut.en.value = 0
    dut.we.value = 0
    await start(dut)

    # Fill every word
    dut._log.info("filling %d words of %d bits", depth, width)
    for address in range(depth):
        value = rng.getrandbits(width)
        dut.en.value = 1
        dut.we.value = 1
        dut.addr.value = address
        dut.wdata.value = value
        model.words[address] = value
        await RisingEdge(dut.clk)

    # Mix reads, writes and idle cycles
    dut._log.info("random traffic")
    for _ in range(3000):
        en = rng.random() < 0.8
        we = rng.random() < 0.5
        address = model.address()
        value = rng.getrandbits(width)
        dut.en.value = int(en)
        dut.we.value = int(we)
        dut.addr.value = address
        dut.wdata.value = value
        await ReadOnly()
        check_rdata(dut, model)
        if en and we:
            model.words[address] = value
        elif en:
            model.rdata = model.words[address]
            model.reads += 1
        await RisingEdge(dut.clk)
    dut._log.info("%d reads checked", model.reads)
    assert model.reads > 1000
