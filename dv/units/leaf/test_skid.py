"""Skid buffer tests"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

SKID_ENTRIES = 2


async def reset(dut, cycles=3):
    """Hold reset with the source valid, and check that no handshake is offered."""
    dut.rst_n.value = 0
    dut.s_valid.value = 1
    dut.s_data.value = 0
    dut.m_ready.value = 1
    for _ in range(cycles):
        await ReadOnly()
        assert int(dut.s_ready.value) == 0, "s_ready high in reset"
        assert int(dut.m_valid.value) == 0, "m_valid high in reset"
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_valid.value = 0
    dut.m_ready.value = 0


class Scoreboard:
    def __init__(self, dut, width):
        self.dut = dut
        self.width = width
        self.queue = deque()
        self.popped = 0

    def sample(self):
        dut = self.dut
        s_valid = int(dut.s_valid.value)
        s_ready = int(dut.s_ready.value)
        m_valid = int(dut.m_valid.value)
        m_ready = int(dut.m_ready.value)
        count = len(self.queue)

        assert count <= SKID_ENTRIES
        assert m_valid == (count > 0), f"m_valid {m_valid} with {count} held"
        assert s_ready == (count < SKID_ENTRIES), f"s_ready {s_ready} with {count} held"
        if m_valid:
            got = int(dut.m_data.value)
            assert got == self.queue[0], f"m_data {got:#x}, expected {self.queue[0]:#x}"

        push = s_valid and s_ready
        pop = m_valid and m_ready
        if pop:
            self.queue.popleft()
            self.popped += 1
        if push:
            self.queue.append(int(dut.s_data.value))
        return push, pop


async def run_traffic(dut, board, rng, cycles, push_rate, pop_rate):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        dut.s_valid.value = int(rng.random() < push_rate)
        dut.s_data.value = rng.getrandbits(board.width)
        dut.m_ready.value = int(rng.random() < pop_rate)
        await ReadOnly()
        board.sample()


async def start(dut):
    width = int(cocotb.plusargs.get("width", "8"))
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    return Scoreboard(dut, width)


def checker_failures(dut):
    return int(dut.u_skid_checker.failures.value)


@cocotb.test()
async def test_random(dut):
    """Random traffic against a queue model."""
    board = await start(dut)
    rng = random.Random(11)
    for push_rate, pop_rate in ((0.9, 0.3), (0.3, 0.9), (0.6, 0.6), (1.0, 1.0)):
        dut._log.info("push rate %.1f, pop rate %.1f", push_rate, pop_rate)
        await run_traffic(dut, board, rng, 300, push_rate, pop_rate)
    assert board.popped > 500
    assert checker_failures(dut) == 0


@cocotb.test()
async def test_throughput(dut):
    """One word a cycle with the sink always ready."""
    board = await start(dut)
    rng = random.Random(12)
    await run_traffic(dut, board, rng, 2, 1.0, 1.0)
    start_pops = board.popped
    await run_traffic(dut, board, rng, 100, 1.0, 1.0)
    assert board.popped - start_pops == 100
    assert checker_failures(dut) == 0


@cocotb.test()
async def test_ready_from_flop(dut):
    """s_ready does not follow m_ready within a cycle."""
    board = await start(dut)
    rng = random.Random(13)
    for fill in range(SKID_ENTRIES + 1):
        await RisingEdge(dut.clk)
        await reset(dut, cycles=1)
        board.queue.clear()
        await run_traffic(dut, board, rng, fill, 1.0, 0.0)
        await RisingEdge(dut.clk)
        dut.s_valid.value = 0
        dut.m_ready.value = 0
        await Timer(1, unit="ns")
        ready_low = int(dut.s_ready.value)
        dut.m_ready.value = 1
        await Timer(1, unit="ns")
        ready_high = int(dut.s_ready.value)
        assert ready_low == ready_high, f"s_ready follows m_ready with {fill} held"
        dut.m_ready.value = 0
        await ReadOnly()
        board.sample()
    assert checker_failures(dut) == 0


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with both entries full, then an access in the first cycle."""
    board = await start(dut)
    rng = random.Random(14)
    await run_traffic(dut, board, rng, 5, 1.0, 0.0)
    assert len(board.queue) == SKID_ENTRIES
    await RisingEdge(dut.clk)
    await reset(dut, cycles=1)
    board.queue.clear()
    dut.s_valid.value = 1
    dut.s_data.value = 0x3C
    dut.m_ready.value = 1
    await ReadOnly()
    push, _ = board.sample()
    assert push
    await run_traffic(dut, board, rng, 100, 0.6, 0.6)
    assert checker_failures(dut) == 0
