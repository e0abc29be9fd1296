"""Host register block tests"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiResp

from host_bench import (ABORT, AGING, BANK_MASK0, BANK_MASK1, CONFIG_MASKS, CONFIG_RESET,
                        CQ_ERR, CQ_SIZE, CTRL, DONE_COUNT, FAULT, FAULT_ADDR_HI,
                        FAULT_ADDR_LO, GLOBAL_RESET, ID, IDLE_PORTS, IRQ, IRQ_EN, IRQ_STATUS,
                        NCTX, NWIN, PORT_MASK, QSTATUS, QUANTUM, QUIESCE, RD_ERR, RD_TB, RING_HEAD,
                        RING_SIZE, RING_TAIL, RING_TAIL_FAULT, SCHED, STATUS, WINDOW, WR_ERR,
                        WU_CAP, OLD_DEBT_FLOOR, HostBench, creg, win_base_hi, win_base_lo,
                        win_len)

ADDR_W = 48
RECORD_MAGIC = 0x4357

# Fail any test that runs past 20,000 cycles of 10 ns
WATCHDOG_NS = 20_000 * 10


def bit(vector, index):
    return (int(vector.value) >> index) & 1


def field(vector, index, width):
    return (int(vector.value) >> (index * width)) & ((1 << width) - 1)


async def fresh(dut, seed=1):
    bench = HostBench(dut, seed)
    await bench.start()
    return bench


def no_checker_failures(bench):
    failures = bench.checker_failures()
    assert failures == 0, f"{failures} checker assertions failed"


def check_config_outputs(bench, ctx):
    """Compare the configuration buses of one context with the model."""
    dut = bench.dut
    model = bench.model.ctx[ctx]
    sched = model.read_config(SCHED)
    assert field(dut.cfg_weight, ctx, 8) == sched & 0xFF, "cfg_weight"
    assert field(dut.cfg_qos, ctx, 4) == (sched >> 8) & 0xF, "cfg_qos"
    assert field(dut.cfg_stream, ctx, 16) == model.config[0x1C], "cfg_stream"
    for w in range(NWIN):
        base = model.base(w)
        assert field(dut.cfg_win_base, ctx * NWIN + w, 42) == base, f"cfg_win_base {w}"
        assert field(dut.cfg_win_len, ctx * NWIN + w, 32) == model.config[win_len(w)], \
            f"cfg_win_len {w}"
    rd_tb = model.config[0x60]
    wr_tb = model.config[0x64]
    assert field(dut.cfg_rd_rate, ctx, 6) == rd_tb & 0x3F, "cfg_rd_rate"
    assert field(dut.cfg_rd_depth, ctx, 16) == rd_tb >> 16, "cfg_rd_depth"
    assert field(dut.cfg_wr_rate, ctx, 6) == wr_tb & 0x3F, "cfg_wr_rate"
    assert field(dut.cfg_wr_depth, ctx, 16) == wr_tb >> 16, "cfg_wr_depth"
    assert field(dut.cfg_ring_base, ctx, 32) == model.config[0x68], "cfg_ring_base"
    assert field(dut.cfg_ring_size, ctx, 16) == model.ring_size(), "cfg_ring_size"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_reset_values(dut):
    """Every register reads its reset value, unlisted addresses read zero."""
    bench = await fresh(dut)
    dut._log.info("global block")
    await bench.expect(ID, 0x42570100, "ID")
    for addr, value in GLOBAL_RESET.items():
        await bench.expect(addr, value, f"global {addr:#x}")
    await bench.expect(QSTATUS, 0x1FF, "QSTATUS")
    await bench.expect(IRQ_STATUS, 0, "IRQ_STATUS")
    for addr in (0x002C, 0x0100, 0x0FFC, 0x1800, 0x8000):
        await bench.expect(addr, 0, f"unlisted {addr:#x}")
    for ctx in range(NCTX):
        dut._log.info("context %d block", ctx)
        await bench.expect(creg(ctx, CTRL), 0, "CTRL")
        await bench.expect(creg(ctx, STATUS), 0x4, "STATUS")
        for offset in (DONE_COUNT, FAULT, FAULT_ADDR_LO, FAULT_ADDR_HI, RING_TAIL, RING_HEAD, IRQ):
            await bench.expect(creg(ctx, offset), 0, f"ctx {ctx} {offset:#x}")
        await bench.expect(creg(ctx, IRQ_EN), 1, "IRQ_EN")
        for offset, value in CONFIG_RESET.items():
            await bench.expect(creg(ctx, offset), value, f"ctx {ctx} config {offset:#x}")
        for offset in (0x2C, 0x3C, 0x4C, 0x5C, 0x88, 0xFC):
            await bench.expect(creg(ctx, offset), 0, f"ctx {ctx} unlisted {offset:#x}")
        check_config_outputs(bench, ctx)
    assert int(dut.cfg_open.value) == 0
    assert int(dut.ctx_kill.value) == 0
    assert int(dut.irq.value) == 0
    assert int(dut.cfg_quantum.value) == 1024
    assert int(dut.cfg_wu_cap.value) == 4096
    assert int(dut.cfg_port_mask.value) == 1
    assert int(dut.cfg_bank_mask0.value) == 2
    assert int(dut.cfg_bank_mask1.value) == 4
    assert int(dut.cfg_aging.value) == 512


async def raw_write_at_reset_exit(dut, addr, value):
    """Present a write during reset and check it is taken in the first cycle after."""
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    dut.s_axil_awaddr.value = addr
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = ID
    dut.s_axil_rready.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
            assert int(getattr(dut, f"s_axil_{name}").value) == 0, f"{name} high in reset"
        for name in ("m_wr_valid", "m_wd_valid", "db_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.s_axil_awready.value) == 1, "awready low in the first cycle after reset"
    assert int(dut.s_axil_wready.value) == 1, "wready low in the first cycle after reset"
    assert int(dut.s_axil_arready.value) == 1, "arready low in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    got_b = got_r = False
    for _ in range(10):
        await ReadOnly()
        if int(dut.s_axil_bvalid.value):
            assert int(dut.s_axil_bresp.value) == 0
            got_b = True
        if int(dut.s_axil_rvalid.value):
            assert int(dut.s_axil_rdata.value) == 0x42570100
            got_r = True
        await RisingEdge(dut.clk)
    assert got_b and got_r, "no response to the first access after reset"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_first_cycle_after_reset(dut):
    """No transfer in reset, a write and a read in the first cycle after it."""
    bench = await fresh(dut)
    dut._log.info("first access after power-on reset")
    await raw_write_at_reset_exit(dut, QUANTUM, 77)
    bench.forget_responses()
    bench.model.reset()
    await bench.expect(QUANTUM, 77)

    dut._log.info("reset in mid-traffic with an open context and a fault")
    await bench.open_context(2)
    await bench.pulse_faults([("mpu", 2, WINDOW, 0x1234)])
    for _ in range(3):
        await RisingEdge(dut.clk)
    assert bit(dut.ctx_kill, 2) == 1
    await raw_write_at_reset_exit(dut, AGING, 99)
    bench.forget_responses()
    bench.model.reset()
    await bench.expect(AGING, 99)
    assert int(dut.ctx_kill.value) == 0, "kill survived reset"
    assert int(dut.cfg_open.value) == 0, "open survived reset"
    await bench.expect(creg(2, FAULT), 0)
    await bench.expect(creg(2, STATUS), 0x4)

    dut._log.info("reset while a completion record waits for the lane")
    await bench.open_context(1)
    bench.sink_ready_rate = 0.0
    await bench.pulse_done(1, 5)
    await bench.cycles(3)
    assert int(dut.m_wr_valid.value) == 1 and int(dut.m_wd_valid.value) == 1
    await raw_write_at_reset_exit(dut, QUANTUM, 5)
    bench.forget_responses()
    bench.model.reset()
    bench.sink_ready_rate = 1.0
    await bench.cycles(10)
    assert int(dut.m_wr_valid.value) == 0 and int(dut.m_wd_valid.value) == 0, \
        "record survived reset"
    assert not bench.records, "a record was written across the reset"
    await bench.expect(creg(1, DONE_COUNT), 0)
    await bench.expect(QUANTUM, 5)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_global_registers(dut):
    """Global register writes, the work-unit cap clamp and read-only registers."""
    bench = await fresh(dut)
    for addr, mask in ((QUANTUM, 0xFFFF), (PORT_MASK, 0xFFFFFFFF), (BANK_MASK0, 0xFFFFFFFF),
                       (BANK_MASK1, 0xFFFFFFFF), (AGING, 0xFFFF)):
        for value in (0xA5A5A5A5, 0x5A5A5A5A, 0):
            assert await bench.write(addr, value) == AxiResp.OKAY
            await bench.expect(addr, max(value & mask, 1) if addr == QUANTUM else value & mask)
    dut._log.info("checking that the removed debt-floor offset is unlisted")
    assert await bench.write(OLD_DEBT_FLOOR, 0xFFFF) == AxiResp.OKAY
    await bench.expect(OLD_DEBT_FLOOR, 0)
    await bench.write(AGING, 300)
    assert int(dut.cfg_aging.value) == 300
    for value, expected in ((0, 16), (15, 16), (16, 16), (1000, 1000), (4096, 4096),
                            (4097, 4096), (0xFFFFFFFF, 4096), (0x10010, 4096)):
        await bench.write(WU_CAP, value)
        await bench.expect(WU_CAP, expected, f"WU_CAP after {value:#x}")
        assert int(dut.cfg_wu_cap.value) == expected
    for addr in (ID, QSTATUS, IRQ_STATUS, 0x002C, 0x0800):
        assert await bench.write(addr, 0xFFFFFFFF) == AxiResp.OKAY
    await bench.expect(ID, 0x42570100)
    await bench.expect(QSTATUS, 0x1FF)
    await bench.expect(IRQ_STATUS, 0)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_values_that_stall_clamped(dut):
    """A QUANTUM of 0 is stored as 1 and a read depth below 32 as 32, so neither stops work."""
    bench = await fresh(dut, seed=13)
    for value, expected in ((0, 1), (0x10000, 1), (1, 1), (2, 2), (0xFFFF, 0xFFFF)):
        await bench.write(QUANTUM, value)
        await bench.expect(QUANTUM, expected, f"QUANTUM after {value:#x}")
        assert int(dut.cfg_quantum.value) == expected, f"cfg_quantum after {value:#x}"
    dut._log.info("QUANTUM of 0 stored as 1")
    ctx = 5
    for depth, expected in ((0, 32), (1, 32), (4, 32), (8, 32), (11, 32), (12, 32), (31, 32),
                            (32, 32), (33, 33), (0xFFFF, 0xFFFF)):
        value = depth << 16 | 63
        bench.model.write_config(ctx, RD_TB, value)
        await bench.write(creg(ctx, RD_TB), value)
        await bench.expect(creg(ctx, RD_TB), expected << 16 | 63, f"RD_TB after {value:#x}")
        assert field(dut.cfg_rd_depth, ctx, 16) == expected, f"cfg_rd_depth after {value:#x}"
        assert field(dut.cfg_rd_rate, ctx, 6) == 63, f"cfg_rd_rate after {value:#x}"
    dut._log.info("read depths 0 to 31 stored as 32")
    no_checker_failures(bench)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_config_random(dut):
    """Random configuration traffic against the model, refused while open."""
    bench = await fresh(dut, seed=7)
    rng = bench.rng
    offsets = sorted(CONFIG_MASKS)
    for step in range(400):
        ctx = rng.randrange(NCTX)
        action = rng.random()
        model = bench.model.ctx[ctx]
        if action < 0.5:
            offset = rng.choice(offsets)
            value = rng.getrandbits(32)
            expected = bench.model.write_config(ctx, offset, value)
            got = await bench.write(creg(ctx, offset), value)
            assert got == expected, f"ctx {ctx} write {offset:#x}: {got}, expected {expected}"
        elif action < 0.85:
            offset = rng.choice(offsets)
            await bench.expect(creg(ctx, offset), model.read_config(offset),
                               f"ctx {ctx} config {offset:#x}")
        elif action < 0.93 and not model.open:
            await bench.write(creg(ctx, CTRL), 1)
            model.open = True
        elif model.open:
            # Close, then wait for the drain the close starts
            await bench.write(creg(ctx, CTRL), 0)
            model.open = False
            await bench.cycles(4)
        if step % 100 == 99:
            dut._log.info("%d configuration steps", step + 1)
    for ctx in range(NCTX):
        check_config_outputs(bench, ctx)
        assert bit(dut.cfg_open, ctx) == int(bench.model.ctx[ctx].open)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_doorbell(dut):
    """A legal tail rings the doorbell, a tail at or past RING_SIZE faults."""
    bench = await fresh(dut)
    seen = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.db_valid.value):
                seen.append((int(dut.db_ctx.value), int(dut.db_tail.value)))

    cocotb.start_soon(watch())
    dut._log.info("doorbell of a closed context is ignored")
    await bench.write(creg(3, RING_SIZE), 10)
    assert await bench.write(creg(3, RING_TAIL), 4) == AxiResp.OKAY
    await bench.cycles(3)
    assert not seen
    await bench.expect(creg(3, RING_TAIL), 0)

    dut._log.info("legal tails on an open context")
    await bench.open_context(3, ring_size=10)
    for tail in (4, 9, 0, 5):
        await bench.write(creg(3, RING_TAIL), tail)
        await bench.cycles(3)
        assert seen[-1] == (3, tail), f"doorbell {seen[-1]} after tail {tail}"
        await bench.expect(creg(3, RING_TAIL), tail)
    assert len(seen) == 4, f"{len(seen)} doorbells for 4 writes"

    dut._log.info("ring head reads back from the command unit")
    dut.ring_head.value = 7 << (16 * 3)
    await bench.expect(creg(3, RING_HEAD), 7)

    dut._log.info("tail at RING_SIZE faults the context")
    await bench.write(creg(3, RING_TAIL), 10)
    await bench.cycles(3)
    assert len(seen) == 4, "doorbell rung for a bad tail"
    await bench.expect(creg(3, FAULT), RING_TAIL_FAULT)
    await bench.expect(creg(3, FAULT_ADDR_LO), 10)
    await bench.expect(creg(3, FAULT_ADDR_HI), 0)
    await bench.expect(creg(3, RING_TAIL), 5)
    assert bit(dut.ctx_kill, 3) == 1
    assert bit(dut.irq, 3) == 1
    # Every unit reports idle in this bench, so the killed context is quiesced at once
    await bench.expect(creg(3, STATUS), (RING_TAIL_FAULT << 8) | 0x7)

    dut._log.info("doorbell of a killed context is ignored")
    await bench.write(creg(3, RING_TAIL), 2)
    await bench.cycles(3)
    assert len(seen) == 4
    await bench.expect(creg(3, RING_TAIL), 5)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_fault_priority(dut):
    """The lowest code of one cycle is kept, later faults are not, kill follows in one cycle."""
    bench = await fresh(dut)
    for ctx in (1, 4, 6):
        await bench.open_context(ctx)
    await RisingEdge(dut.clk)

    dut._log.info("three ports fault context 1 in one cycle, context 4 from a fourth")
    reports = [("rob0", 1, RD_ERR, 0xAAAA_0000_1000), ("mpu", 1, WINDOW, 0x0000_BEEF_0040),
               ("rob1", 1, WR_ERR, 0x1111), ("edge", 4, 0x08, 0x7777_0000_0080)]
    await bench.pulse_faults(reports)
    await ReadOnly()
    assert bit(dut.ctx_kill, 1) == 1, "kill not up one cycle after the fault"
    assert bit(dut.ctx_kill, 4) == 1
    assert bit(dut.ctx_kill, 6) == 0, "fault leaked to another context"
    await RisingEdge(dut.clk)

    dut._log.info("a later, lower code does not replace the first")
    await bench.pulse_faults([("cmd", 1, 0x01, 0x55)])
    await bench.expect(creg(1, FAULT), WINDOW)
    await bench.expect(creg(1, FAULT_ADDR_LO), 0xBEEF_0040)
    await bench.expect(creg(1, FAULT_ADDR_HI), 0)
    await bench.expect(creg(4, FAULT), 0x08)
    await bench.expect(creg(4, FAULT_ADDR_LO), 0x0000_0080)
    await bench.expect(creg(4, FAULT_ADDR_HI), 0x7777)
    await bench.expect(creg(6, FAULT), 0)
    await bench.expect(IRQ_STATUS, (1 << 1) | (1 << 4))

    dut._log.info("a fault of a closed context is ignored")
    await bench.pulse_faults([("cmd", 0, 0x02, 0x99)])
    await bench.expect(creg(0, FAULT), 0)
    assert bit(dut.ctx_kill, 0) == 0

    dut._log.info("every port on one context, then each port alone")
    await bench.pulse_faults([("cmd", 6, 0x05, 1), ("edge", 6, 0x0A, 2), ("mpu", 6, 0x0B, 3),
                              ("rob0", 6, 0x0C, 4), ("rob1", 6, 0x04, 5)])
    await bench.expect(creg(6, FAULT), 0x04)
    await bench.expect(creg(6, FAULT_ADDR_LO), 5)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_fault_random(dut):
    """Random fault storms on every port; each context keeps the lowest code of its first cycle."""
    bench = await fresh(dut, seed=11)
    rng = bench.rng
    for round_number in range(3):
        for ctx in range(NCTX):
            if bit(dut.cfg_open, ctx):
                await bench.write(creg(ctx, CTRL), 0)
        await bench.cycles(4)
        for ctx in range(NCTX):
            await bench.write(creg(ctx, CTRL), 1)
        assert int(dut.cfg_open.value) == 0xFF and int(dut.ctx_kill.value) == 0
        first = {}
        for _ in range(60):
            reports = []
            for port in ("cmd", "edge", "mpu", "rob0", "rob1"):
                if rng.random() < 0.08:
                    reports.append((port, rng.randrange(NCTX), rng.randint(1, 15),
                                    rng.getrandbits(ADDR_W)))
            for ctx in range(NCTX):
                mine = [(code, addr) for _, c, code, addr in reports if c == ctx]
                if mine and ctx not in first:
                    lowest = min(code for code, _ in mine)
                    first[ctx] = (lowest, {addr for code, addr in mine if code == lowest})
            await bench.pulse_faults(reports)
        await bench.cycles(2)
        dut._log.info("round %d: %d contexts faulted", round_number, len(first))
        for ctx in range(NCTX):
            code = await bench.read(creg(ctx, FAULT))
            low = await bench.read(creg(ctx, FAULT_ADDR_LO))
            high = await bench.read(creg(ctx, FAULT_ADDR_HI))
            if ctx in first:
                want_code, addresses = first[ctx]
                assert code == want_code, f"context {ctx}: FAULT {code:#x}, expected {want_code:#x}"
                assert (high << 32) | low in addresses, f"context {ctx}: fault address"
                assert bit(dut.ctx_kill, ctx) == 1
            else:
                assert code == 0 and bit(dut.ctx_kill, ctx) == 0, f"context {ctx} faulted"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_abort_quiesce_reopen(dut):
    """Abort, drain, reopen, and the global quiesce."""
    bench = await fresh(dut)
    await bench.open_context(5)
    await bench.open_context(2)
    await bench.expect(creg(5, STATUS), 0x1)
    await bench.expect(QSTATUS, 0xFF & ~((1 << 5) | (1 << 2)))

    dut._log.info("abort with work still held in the units")
    bench.idle_inputs(False, 5)
    dut.ctx_busy.value = 1 << 5
    await bench.write(creg(5, CTRL), 0x3)
    await bench.cycles(2)
    assert bit(dut.ctx_kill, 5) == 1
    await bench.expect(creg(5, FAULT), ABORT)
    await bench.expect(creg(5, FAULT_ADDR_LO), 0)
    await bench.expect(creg(5, STATUS), (ABORT << 8) | 0xB)
    await bench.expect(creg(5, CTRL), 1, "ABORT reads 0")

    dut._log.info("a config write to the killed but open context is refused")
    assert await bench.write(creg(5, SCHED), 9) == AxiResp.SLVERR
    await bench.expect(creg(5, SCHED), 1)

    dut._log.info("each unit drains in turn")
    dut.ctx_busy.value = 0
    for port in IDLE_PORTS:
        await bench.expect(creg(5, STATUS), (ABORT << 8) | 0x3)
        getattr(dut, f"{port}_idle").value = int(getattr(dut, f"{port}_idle").value) | (1 << 5)
        await RisingEdge(dut.clk)
    await bench.cycles(3)
    await bench.expect(creg(5, STATUS), (ABORT << 8) | 0x7)

    dut._log.info("reopen clears the fault, tail and count")
    await bench.write(creg(5, CTRL), 0)
    assert bit(dut.ctx_kill, 5) == 1, "kill dropped before the reopen"
    await bench.expect(creg(5, STATUS), (ABORT << 8) | 0x6)
    assert await bench.write(creg(5, SCHED), 0x304) == AxiResp.OKAY
    await bench.write(creg(5, CTRL), 1)
    await RisingEdge(dut.clk)
    assert bit(dut.ctx_kill, 5) == 0
    assert bit(dut.cfg_open, 5) == 1
    await bench.expect(creg(5, STATUS), 0x1)
    await bench.expect(creg(5, FAULT), 0)
    await bench.expect(creg(5, SCHED), 0x304)

    dut._log.info("quiesce kills every open context and blocks opening")
    bench.idle_inputs(False, 2)
    await bench.write(QUIESCE, 1)
    await bench.cycles(2)
    assert (int(dut.ctx_kill.value) >> 2) & 0x9 == 0x9, "quiesce did not kill contexts 2 and 5"
    await bench.expect(creg(2, FAULT), ABORT)
    await bench.expect(creg(5, FAULT), ABORT)
    await bench.expect(QSTATUS, 0x0FF & ~(1 << 2))
    await bench.write(creg(0, CTRL), 1)
    assert bit(dut.cfg_open, 0) == 0, "a context opened under quiesce"
    bench.idle_inputs(True, 2)
    await bench.cycles(4)
    await bench.expect(QSTATUS, 0x1FF)
    await bench.write(QUIESCE, 0)
    await bench.expect(QUIESCE, 0)
    await bench.write(creg(0, CTRL), 1)
    assert bit(dut.cfg_open, 0) == 1


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_irq_set_wins(dut):
    """W1C clears PENDING, a completion in the clear's cycle keeps it set."""
    bench = await fresh(dut)
    await bench.open_context(0)
    await bench.pulse_faults([("cmd", 0, 0x03, 0x40)])
    await bench.cycles(2)
    await bench.expect(creg(0, IRQ), 1)
    assert bit(dut.irq, 0) == 1
    await bench.write(creg(0, IRQ_EN), 0)
    assert bit(dut.irq, 0) == 0, "irq with IRQ_EN clear"
    await bench.write(creg(0, IRQ_EN), 1)
    await bench.write(creg(0, IRQ), 0)
    await bench.expect(creg(0, IRQ), 1, "write of 0 cleared PENDING")
    await bench.write(creg(0, IRQ), 1)
    await bench.expect(creg(0, IRQ), 0)
    assert bit(dut.irq, 0) == 0

    # The register write takes effect in the cycle after AW and W are taken
    bench.manual_ack = True
    await bench.open_context(1)
    for offset in range(4):
        dut._log.info("record acknowledged %d cycles after the clear's handshake", offset)
        await bench.pulse_done(1, offset)
        await bench.cycles(6)
        await bench.ack(0, bench.records[-1])
        await bench.cycles(2)
        await bench.pulse_done(1, 9)
        await bench.cycles(6)
        record = bench.records[-1]
        await bench.expect(creg(1, IRQ), 1)
        await RisingEdge(dut.clk)
        dut.s_axil_awaddr.value = creg(1, IRQ)
        dut.s_axil_wdata.value = 1
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
        acked = False
        for cycle in range(4):
            if cycle == offset:
                bench.drive_ack(0, record)
                acked = True
            await RisingEdge(dut.clk)
            bench.clear_ack(0)
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
        assert acked
        await bench.cycles(3)
        expected = 0 if offset == 0 else 1
        await bench.expect(creg(1, IRQ), expected, f"PENDING with the record {offset} cycles on")
        await bench.write(creg(1, IRQ), 1)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_completion_records(dut):
    """Queued completions of several contexts become records, counts and interrupts."""
    bench = await fresh(dut, seed=3)
    bench.sink_ready_rate = 0.6
    cq_sizes = {0: 3, 3: 1, 7: 5}
    for ctx, size in cq_sizes.items():
        await bench.open_context(ctx, cq_base=0x2000 + 0x40 * ctx, cq_size=size)
    expected = []
    counts = {ctx: 0 for ctx in cq_sizes}
    ring = {ctx: 0 for ctx in cq_sizes}

    dut._log.info("bursts of completions from three contexts")
    for burst in range(6):
        order = list(cq_sizes)
        bench.rng.shuffle(order)
        for ctx in order:
            ring[ctx] = (ring[ctx] + 1) % 16
            expected.append((ctx, ring[ctx]))
            await bench.pulse_done(ctx, ring[ctx])
        await bench.cycles(bench.rng.randint(0, 60))
    await bench.cycles(300)
    assert len(bench.records) == len(expected), \
        f"{len(bench.records)} records for {len(expected)} completions"

    per_ctx = {ctx: [r for r in bench.records if r["ctx"] == ctx] for ctx in cq_sizes}
    for ctx, size in cq_sizes.items():
        want = [ring_idx for c, ring_idx in expected if c == ctx]
        got = per_ctx[ctx]
        assert len(got) == len(want)
        for number, (record, ring_idx) in enumerate(zip(got, want)):
            counts[ctx] += 1
            words = [(record["data"] >> (32 * i)) & 0xFFFFFFFF for i in range(16)]
            assert words[0] == (RECORD_MAGIC << 16) | ctx, f"word 0 {words[0]:#x}"
            assert words[1] == ring_idx, f"word 1 {words[1]:#x}, ring index {ring_idx}"
            assert words[2] == number + 1, f"word 2 {words[2]}, expected {number + 1}"
            assert not any(words[3:]), "words 3 to 15 not zero"
            assert record["strb"] == (1 << 64) - 1 and record["last"] == 1
            assert record["len"] == 0
            slot = number % size
            assert record["offset"] == 0x2000 + 0x40 * ctx + 64 * slot, \
                f"record offset {record['offset']:#x}, slot {slot}"
        await bench.expect(creg(ctx, DONE_COUNT), counts[ctx], f"DONE_COUNT of {ctx}")
        await bench.expect(creg(ctx, IRQ), 1)
    await bench.expect(IRQ_STATUS, sum(1 << ctx for ctx in cq_sizes))
    assert int(dut.irq.value) == sum(1 << ctx for ctx in cq_sizes)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_completion_error_and_kill(dut):
    """An error response faults CQ_ERR, a killed context's completion writes nothing."""
    bench = await fresh(dut, seed=5)
    windows = [(0x40000 << 6, 0x100)] * 3 + [(0x3_0000_1000 << 6, 0x100)]
    await bench.open_context(2, windows=windows, cq_base=0x80, cq_size=2)
    await bench.open_context(4)

    dut._log.info("error response to a record")
    bench.ack_error.add(2)
    await bench.pulse_done(2, 3)
    await bench.cycles(40)
    assert len(bench.records) == 1
    await bench.expect(creg(2, FAULT), CQ_ERR)
    address = ((0x3_0000_1000 << 12) + 0x80) & ((1 << ADDR_W) - 1)
    await bench.expect(creg(2, FAULT_ADDR_LO), address & 0xFFFFFFFF)
    await bench.expect(creg(2, FAULT_ADDR_HI), address >> 32)
    await bench.expect(creg(2, DONE_COUNT), 0)
    assert bit(dut.ctx_kill, 2) == 1

    dut._log.info("completion of a killed context is dropped")
    await bench.pulse_done(2, 4)
    await bench.cycles(40)
    assert len(bench.records) == 1, "record written for a killed context"

    dut._log.info("abort while a completion waits for the lane")
    bench.sink_ready_rate = 0.0
    await bench.pulse_done(4, 1)
    await bench.write(creg(4, CTRL), 3)
    bench.sink_ready_rate = 1.0
    await bench.cycles(40)
    issued = [r for r in bench.records if r["ctx"] == 4]
    assert len(issued) <= 1
    count = await bench.read(creg(4, DONE_COUNT))
    assert count == len(issued), f"DONE_COUNT {count} for {len(issued)} issued records"

    dut._log.info("reopen clears DONE_COUNT")
    bench.ack_error.clear()
    await bench.cycles(4)
    await bench.write(creg(4, CTRL), 0)
    await bench.cycles(4)
    await bench.write(creg(4, CTRL), 1)
    assert bit(dut.cfg_open, 4) == 1, "reopen refused"
    await bench.pulse_done(4, 6)
    await bench.cycles(60)
    await bench.expect(creg(4, DONE_COUNT), 1)
    await bench.write(creg(4, CTRL), 0)
    await bench.cycles(4)
    await bench.write(creg(4, CTRL), 1)
    await bench.expect(creg(4, DONE_COUNT), 0)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_zero_sizes(dut):
    """RING_SIZE and CQ_SIZE of 0 read back 0 and act as 1."""
    bench = await fresh(dut)
    await bench.open_context(6, ring_size=0, cq_base=0x400, cq_size=0)
    await bench.expect(creg(6, RING_SIZE), 0)
    await bench.expect(creg(6, CQ_SIZE), 0)
    assert field(dut.cfg_ring_size, 6, 16) == 1
    for ring_idx in range(3):
        await bench.pulse_done(6, ring_idx)
        await bench.cycles(50)
    offsets = [record["offset"] for record in bench.records]
    assert offsets == [0x400] * 3, f"record offsets {offsets}"
    await bench.expect(creg(6, DONE_COUNT), 3)
    await bench.write(creg(6, RING_TAIL), 0)
    await bench.expect(creg(6, FAULT), 0)
    await bench.write(creg(6, RING_TAIL), 1)
    await bench.expect(creg(6, FAULT), RING_TAIL_FAULT)


@cocotb.test(timeout_time=WATCHDOG_NS * 2, timeout_unit="ns")
async def test_completion_room(dut):
    """Twelve completions of one context behind slow records all land while another completes."""
    bench = await fresh(dut, seed=11)
    bench.sink_ready_rate = 0.08
    await bench.open_context(1, cq_base=0x800, cq_size=8)
    await bench.open_context(5, cq_base=0x100, cq_size=2)
    room_low_seen = False
    sent = {1: 0, 5: 0}
    goal = {1: 12, 5: 4}

    dut._log.info("layers of context 1 start only while its queue has room, as bw_cmd does")
    while sent[1] < goal[1] or sent[5] < goal[5]:
        await ReadOnly()
        room = int(dut.cq_room.value)
        await RisingEdge(dut.clk)
        if not (room >> 1) & 1:
            room_low_seen = True
        ready = [ctx for ctx in (1, 5) if sent[ctx] < goal[ctx] and (room >> ctx) & 1]
        if ready and bench.rng.random() < 0.5:
            ctx = bench.rng.choice(ready)
            sent[ctx] += 1
            await bench.pulse_done(ctx, sent[ctx])
    assert room_low_seen, "the queue of context 1 never filled, so room was not exercised"

    dut._log.info("draining the records")
    bench.sink_ready_rate = 1.0
    await bench.cycles(400)
    for ctx, size, base in ((1, 8, 0x800), (5, 2, 0x100)):
        got = [r for r in bench.records if r["ctx"] == ctx]
        assert len(got) == goal[ctx], f"context {ctx}: {len(got)} records for {goal[ctx]}"
        for number, record in enumerate(got):
            words = [(record["data"] >> (32 * i)) & 0xFFFFFFFF for i in range(3)]
            assert words[1] == number + 1, f"context {ctx} record {number}: ring index {words[1]}"
            assert words[2] == number + 1, f"context {ctx} record {number}: count {words[2]}"
            assert record["offset"] == base + 64 * (number % size)
        await bench.expect(creg(ctx, DONE_COUNT), goal[ctx], f"DONE_COUNT of {ctx}")
    no_checker_failures(bench)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_window_wrap_refused(dut):
    """Opening a context whose window passes the top of the address space is refused."""
    bench = await fresh(dut, seed=12)
    top = 1 << 42
    windows = [((0x100 + 0x10 * w) << 6, 0x1000) for w in range(NWIN)]

    dut._log.info("feat_out window one granule past the top")
    windows[3] = (top - 0x40, 0x41)
    for w, (base, length) in enumerate(windows):
        await bench.write(creg(3, win_base_lo(w)), base & 0xFFFFFFFF)
        await bench.write(creg(3, win_base_hi(w)), base >> 32)
        await bench.write(creg(3, win_len(w)), length)
    resp = await bench.write(creg(3, CTRL), 1)
    assert resp == AxiResp.SLVERR, f"open of a wrapping window answered {resp}"
    assert bit(dut.cfg_open, 3) == 0, "context opened with a wrapping window"
    await bench.expect(creg(3, STATUS), 0x4, "STATUS of the refused context")

    dut._log.info("the same window ending exactly at the top opens")
    await bench.write(creg(3, win_len(3)), 0x40)
    resp = await bench.write(creg(3, CTRL), 1)
    assert resp == AxiResp.OKAY, f"open of a window ending at the top answered {resp}"
    assert bit(dut.cfg_open, 3) == 1

    dut._log.info("a long graph window with a high base on another context")
    for w, (base, length) in enumerate([(top - (1 << 31), 0xFFFFFFFF)] + windows[1:3] +
                                       [((0x900 << 6), 0x10)]):
        await bench.write(creg(6, win_base_lo(w)), base & 0xFFFFFFFF)
        await bench.write(creg(6, win_base_hi(w)), base >> 32)
        await bench.write(creg(6, win_len(w)), length)
    resp = await bench.write(creg(6, CTRL), 1)
    assert resp == AxiResp.SLVERR and bit(dut.cfg_open, 6) == 0
    no_checker_failures(bench)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_zz_checkers_quiet(dut):
    """The bound checkers saw no failure in any earlier test."""
    bench = await fresh(dut)
    await bench.cycles(2)
    no_checker_failures(bench)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_completion_error_after_advance(dut):
    """An error on a record right after an acknowledged one reports the advanced slot's address."""
    bench = await fresh(dut, seed=9)
    windows = [(0x40000 << 6, 0x100)] * 3 + [(0x2_0000_0400 << 6, 0x100)]
    await bench.open_context(3, windows=windows, cq_base=0x80, cq_size=4)
    bench.manual_ack = True

    dut._log.info("first record acknowledged, second answered with an error at once")
    await bench.pulse_done(3, 0)
    while len(bench.records) < 1:
        await bench.cycles(1)
    await bench.pulse_done(3, 1)
    await bench.ack(0, bench.records[0])
    while len(bench.records) < 2:
        await bench.cycles(1)
    bench.ack_error.add(3)
    await bench.ack(1, bench.records[1])
    await bench.cycles(10)

    await bench.expect(creg(3, FAULT), CQ_ERR)
    address = ((0x2_0000_0400 << 12) + 0x80 + 0x40) & ((1 << ADDR_W) - 1)
    await bench.expect(creg(3, FAULT_ADDR_LO), address & 0xFFFFFFFF)
    await bench.expect(creg(3, FAULT_ADDR_HI), address >> 32)
    await bench.expect(creg(3, DONE_COUNT), 1)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_records_past_4g(dut):
    """Records of a queue at 0xFFFFFFC0 go past 4 GB, and an error there reports its whole address."""
    bench = await fresh(dut, seed=12)
    base = 0x40000
    windows = [(base, 0x100)] * 3 + [(base, 0xFFFFFFFF)]
    await bench.open_context(4, windows=windows, cq_base=0xFFFFFFC0, cq_size=3)
    bench.manual_ack = True

    dut._log.info("three records, the last answered with an error")
    for number in range(3):
        await bench.pulse_done(4, number)
        while len(bench.records) < number + 1:
            await bench.cycles(1)
        if number == 2:
            bench.ack_error.add(4)
        await bench.ack(number % 2, bench.records[number])
    await bench.cycles(10)

    offsets = [record["offset"] for record in bench.records]
    dut._log.info("record offsets %s", [f"{offset:#x}" for offset in offsets])
    assert offsets == [0xFFFFFFC0, 0x1_0000_0000, 0x1_0000_0040], "records wrapped at 4 GB"
    address = (base << 6) + 0x1_0000_0040
    await bench.expect(creg(4, FAULT), CQ_ERR)
    await bench.expect(creg(4, FAULT_ADDR_LO), address & 0xFFFFFFFF)
    await bench.expect(creg(4, FAULT_ADDR_HI), address >> 32)
    await bench.expect(creg(4, DONE_COUNT), 2)


DESC_RANGE = 0x04
COLPTR = 0x07
ROW_RANGE = 0x08
LANE_PLAN = 1
REQ_RING = 0


async def hold_and_check(bench, ctx, what):
    """Check that context ctx runs on with a fault held and no record started for it."""
    dut = bench.dut
    await bench.cycles(2)
    assert bit(dut.ctx_kill, ctx) == 0, f"{what}: context killed"
    assert bit(dut.cq_room, ctx) == 0, f"{what}: room shown with a fault held"
    await bench.expect(creg(ctx, FAULT), 0, f"{what}: FAULT")
    await bench.expect(creg(ctx, STATUS) , 0x1, f"{what}: STATUS")


async def reopen(bench, ctx):
    await bench.write(creg(ctx, CTRL), 0)
    await bench.cycles(4)
    await bench.write(creg(ctx, CTRL), 1)
    await bench.cycles(2)
    await bench.expect(creg(ctx, FAULT), 0, "FAULT after reopen")
    assert bit(bench.dut.ctx_kill, ctx) == 0


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_held_faults(dut):
    """A fault of a later layer waits for the records of the earlier layers."""
    bench = await fresh(dut, seed=17)
    bench.manual_ack = True
    ctx = 3
    await bench.open_context(ctx)

    dut._log.info("descriptor fault of layer 2 while layer 0 writes its record")
    await bench.pulse_done(ctx, 0)
    await bench.cycles(6)
    assert len(bench.records) == 1
    await bench.pulse_faults([("cmd", ctx, DESC_RANGE, 0x1111, 2)])
    await hold_and_check(bench, ctx, "layer 2 held")

    dut._log.info("a fault of the same layer is dropped, one of layer 1 takes its place")
    dut.plan_layer.value = 2 << (3 * ctx)
    await bench.pulse_faults([("mpu", ctx, WINDOW, 0x2222, LANE_PLAN)])
    await hold_and_check(bench, ctx, "same layer")
    await bench.pulse_faults([("edge", ctx, ROW_RANGE, 0x3333)])
    await hold_and_check(bench, ctx, "layer 1 held")

    dut._log.info("the record of layer 0 raises the fault of layer 1")
    await bench.ack(0, bench.records[0])
    await bench.cycles(3)
    assert bit(dut.ctx_kill, ctx) == 1
    await bench.expect(creg(ctx, DONE_COUNT), 1)
    await bench.expect(creg(ctx, FAULT), ROW_RANGE)
    await bench.expect(creg(ctx, FAULT_ADDR_LO), 0x3333)
    await bench.expect(creg(ctx, IRQ), 1)
    await bench.cycles(20)
    assert len(bench.records) == 1, "record written after the raise"

    dut._log.info("an abort while a fault is held reports the abort")
    await reopen(bench, ctx)
    dut.plan_layer.value = 0
    await bench.pulse_done(ctx, 1)
    await bench.cycles(6)
    assert len(bench.records) == 2
    await bench.pulse_faults([("cmd", ctx, COLPTR, 0x4444, 1)])
    await hold_and_check(bench, ctx, "before abort")
    await bench.write(creg(ctx, CTRL), 0x3)
    await bench.cycles(2)
    await bench.expect(creg(ctx, FAULT), ABORT)
    await bench.expect(creg(ctx, FAULT_ADDR_LO), 0)
    await bench.ack(1, bench.records[1])
    await bench.cycles(4)
    await bench.expect(creg(ctx, FAULT), ABORT, "after the record of the aborted context")

    dut._log.info("the next use of the context sees no old fault")
    await reopen(bench, ctx)
    assert bit(dut.cq_room, ctx) == 1
    await bench.pulse_done(ctx, 2)
    await bench.cycles(6)
    await bench.ack(0, bench.records[2])
    await bench.cycles(4)
    await bench.expect(creg(ctx, DONE_COUNT), 1)
    await bench.expect(creg(ctx, FAULT), 0)
    assert bit(dut.ctx_kill, ctx) == 0

    dut._log.info("a fault of the layer being completed is raised at once over a held one")
    await bench.pulse_done(ctx, 3)
    await bench.cycles(6)
    await bench.pulse_faults([("cmd", ctx, DESC_RANGE, 0x5555, 3)])
    await hold_and_check(bench, ctx, "layer 3 held")
    dut.ring_layer.value = 1 << (3 * ctx)
    await bench.pulse_faults([("rob1", ctx, RD_ERR, 0x6666, REQ_RING)])
    await bench.cycles(2)
    assert bit(dut.ctx_kill, ctx) == 1
    await bench.expect(creg(ctx, FAULT), RD_ERR)
    await bench.expect(creg(ctx, FAULT_ADDR_LO), 0x6666)
    await bench.ack(0, bench.records[3])
    await bench.cycles(4)
    await bench.expect(creg(ctx, FAULT), RD_ERR, "after the record")
    dut.ring_layer.value = 0

    dut._log.info("a reset drops a held fault")
    await reopen(bench, ctx)
    await bench.pulse_done(ctx, 4)
    await bench.cycles(6)
    await bench.pulse_faults([("cmd", ctx, DESC_RANGE, 0x7777, 1)])
    await hold_and_check(bench, ctx, "before reset")
    bench.records.clear()
    await bench.reset()
    await bench.open_context(ctx)
    await bench.pulse_done(ctx, 0)
    await bench.cycles(6)
    assert len(bench.records) == 1
    await bench.ack(0, bench.records[0])
    await bench.cycles(4)
    await bench.expect(creg(ctx, DONE_COUNT), 1)
    await bench.expect(creg(ctx, FAULT), 0, "FAULT after reset")
    assert bit(dut.ctx_kill, ctx) == 0
    no_checker_failures(bench)
