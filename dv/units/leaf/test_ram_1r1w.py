"""One-read one-write RAM tests"""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from leaf_ram import RamModel, check_rdata, params, start


@cocotb.test()
async def test_read_write_ports(dut):
    """One read and one write port, old data on a read of the word being written."""
    width, depth = params()
    rng = random.Random(22)
    model = RamModel(depth, width, rng)
    dut.re.value = 0
    dut.we.value = 0
    await start(dut)

    dut._log.info("filling %d words of %d bits", depth, width)
    for address in range(depth):
        value = rng.getrandbits(width)
        dut.we.value = 1
        dut.waddr.value = address
        dut.wdata.value = value
        model.words[address] = value
        await RisingEdge(dut.clk)

    dut._log.info("random traffic")
    for _ in range(3000):
        re = rng.random() < 0.7
        we = rng.random() < 0.7
        raddr = model.address()
        waddr = raddr if rng.random() < 0.3 else model.address()
        value = rng.getrandbits(width)
        dut.re.value = int(re)
        dut.raddr.value = raddr
        dut.we.value = int(we)
        dut.waddr.value = waddr
        dut.wdata.value = value
        await ReadOnly()
        check_rdata(dut, model)
        if re:
            model.rdata = model.words[raddr]
            model.reads += 1
            model.collisions += int(we and waddr == raddr)
        if we:
            model.words[waddr] = value
        await RisingEdge(dut.clk)
    dut._log.info("%d reads checked, %d on the word being written", model.reads, model.collisions)
    assert model.reads > 1000 and model.collisions > 100
