"""FIFO tests"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

# The RAM-backed FIFO shows a word at most this many cycles after it is stored
MAX_SHOW_DELAY = 3


def params(dut):
    width = int(cocotb.plusargs.get("width", "8"))
    depth = int(cocotb.plusargs.get("depth", "4"))
    return width, depth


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
    def __init__(self, dut, width, depth):
        self.dut = dut
        self.width = width
        self.depth = depth
        self.queue = deque()
        self.pushed = 0
        self.popped = 0
        self.hidden_cycles = 0
        self.cycles = 0

    def clear(self):
        self.queue.clear()
        self.hidden_cycles = 0

    def sample(self):
        """Check one cycle at ReadOnly and apply its handshakes to the model."""
        dut = self.dut
        s_valid = int(dut.s_valid.value)
        s_ready = int(dut.s_ready.value)
        m_valid = int(dut.m_valid.value)
        m_ready = int(dut.m_ready.value)
        level = int(dut.level.value)
        count = len(self.queue)

        assert level == count, f"level {level}, model holds {count}"
        assert s_ready == (count != self.depth), f"s_ready {s_ready} at level {count}"
        if m_valid:
            assert count > 0, "m_valid on an empty FIFO"
            got = int(dut.m_data.value)
            assert got == self.queue[0], f"m_data {got:#x}, expected {self.queue[0]:#x}"

        # Bound the fall-through delay of a stored word
        if count > 0 and not m_valid:
            self.hidden_cycles += 1
            assert self.hidden_cycles <= MAX_SHOW_DELAY, "stored word not shown"
        else:
            self.hidden_cycles = 0

        push = s_valid and s_ready
        pop = m_valid and m_ready
        if pop:
            self.queue.popleft()
            self.popped += 1
        if push:
            self.queue.append(int(dut.s_data.value))
            self.pushed += 1
        self.cycles += 1
        return push, pop


async def run_traffic(dut, board, rng, cycles, push_rate, pop_rate):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        dut.s_valid.value = int(rng.random() < push_rate)
        dut.s_data.value = rng.getrandbits(board.width)
        dut.m_ready.value = int(rng.random() < pop_rate)
        await ReadOnly()
        board.sample()


def checker_failures(dut):
    return int(dut.u_fifo_checker.failures.value)


async def start(dut):
    width, depth = params(dut)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    return Scoreboard(dut, width, depth)


@cocotb.test()
async def test_after_reset(dut):
    """Empty after reset and accepts a push in the first cycle."""
    board = await start(dut)
    dut._log.info("depth %d, width %d", board.depth, board.width)
    dut.s_valid.value = 1
    dut.s_data.value = 0x5A & ((1 << board.width) - 1)
    await ReadOnly()
    assert int(dut.level.value) == 0
    assert int(dut.m_valid.value) == 0
    push, _ = board.sample()
    assert push, "first cycle after reset refused a push"
    await run_traffic(dut, board, random.Random(1), 10, 0.0, 1.0)
    assert board.popped == 1
    assert checker_failures(dut) == 0


@cocotb.test()
async def test_random(dut):
    """Random pushes and pops against a queue model."""
    board = await start(dut)
    rng = random.Random(2)
    for push_rate, pop_rate in ((0.8, 0.3), (0.3, 0.8), (0.5, 0.5), (1.0, 0.9)):
        dut._log.info("push rate %.1f, pop rate %.1f", push_rate, pop_rate)
        await run_traffic(dut, board, rng, 400, push_rate, pop_rate)
    dut._log.info("%d pushed, %d popped", board.pushed, board.popped)
    assert board.popped > 500
    assert checker_failures(dut) == 0


@cocotb.test()
async def test_fill_and_drain(dut):
    """Fill to depth, stall, then drain."""
    board = await start(dut)
    rng = random.Random(3)
    await run_traffic(dut, board, rng, board.depth + 8, 1.0, 0.0)
    assert len(board.queue) == board.depth, "did not fill"
    assert int(dut.s_ready.value) == 0

    # Full and popping still refuses a push in that cycle
    await RisingEdge(dut.clk)
    dut.s_valid.value = 1
    dut.m_ready.value = 1
    await ReadOnly()
    push, pop = board.sample()
    assert pop and not push
    await run_traffic(dut, board, rng, board.depth + 8, 0.0, 1.0)
    assert len(board.queue) == 0
    assert checker_failures(dut) == 0


@cocotb.test()
async def test_throughput(dut):
    """A push and a pop every cycle once data flows."""
    board = await start(dut)
    rng = random.Random(4)
    await run_traffic(dut, board, rng, MAX_SHOW_DELAY + 2, 1.0, 1.0)
    start_pops = board.popped
    await run_traffic(dut, board, rng, 200, 1.0, 1.0)
    assert board.popped - start_pops == 200, f"{board.popped - start_pops} pops in 200 cycles"

    # Refill half way, then stream again at full rate
    await run_traffic(dut, board, rng, board.depth // 2 + 1, 1.0, 0.0)
    start_pops = board.popped
    await run_traffic(dut, board, rng, 200, 1.0, 1.0)
    assert board.popped - start_pops == 200
    assert checker_failures(dut) == 0


@cocotb.test()
async def test_ready_not_from_sink(dut):
    """s_ready does not follow m_ready within a cycle."""
    board = await start(dut)
    rng = random.Random(5)
    await run_traffic(dut, board, rng, board.depth + 4, 1.0, 0.0)
    for level_target in (board.depth, board.depth - 1, 0):
        while len(board.queue) > level_target:
            await run_traffic(dut, board, rng, 1, 0.0, 1.0)
        await RisingEdge(dut.clk)
        dut.s_valid.value = 0
        dut.m_ready.value = 0
        await Timer(1, unit="ns")
        ready_low = int(dut.s_ready.value)
        dut.m_ready.value = 1
        await Timer(1, unit="ns")
        ready_high = int(dut.s_ready.value)
        assert ready_low == ready_high, f"s_ready follows m_ready at level {level_target}"
        dut.m_ready.value = 0
        await ReadOnly()
        board.sample()
    assert checker_failures(dut) == 0


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic empties the FIFO, which then works again."""
    board = await start(dut)
    rng = random.Random(6)
    for round_index in range(3):
        await run_traffic(dut, board, rng, 50 + 17 * round_index, 0.7, 0.4)
        dut._log.info("reset at level %d", len(board.queue))
        await RisingEdge(dut.clk)
        await reset(dut, cycles=2)
        board.clear()

        # Access in the first cycle after reset
        dut.s_valid.value = 1
        dut.s_data.value = rng.getrandbits(board.width)
        dut.m_ready.value = 1
        await ReadOnly()
        assert int(dut.m_valid.value) == 0, "word left over from before reset"
        push, _ = board.sample()
        assert push
        await run_traffic(dut, board, rng, 100, 0.5, 0.6)
    assert checker_failures(dut) == 0
