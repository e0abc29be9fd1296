"""Host register block testbench: drivers, a register model and record sinks."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

NCTX = 8
NWIN = 4

# Global registers
ID = 0x0000
QUIESCE = 0x0004
QSTATUS = 0x0008
QUANTUM = 0x000C
WU_CAP = 0x0010
PORT_MASK = 0x0014
BANK_MASK0 = 0x0018
BANK_MASK1 = 0x001C
AGING = 0x0020
OLD_DEBT_FLOOR = 0x0024
IRQ_STATUS = 0x0028

# Context registers, offsets in the block
CTRL = 0x00
STATUS = 0x04
DONE_COUNT = 0x08
FAULT = 0x0C
FAULT_ADDR_LO = 0x10
FAULT_ADDR_HI = 0x14
SCHED = 0x18
STREAM = 0x1C
RD_TB = 0x60
WR_TB = 0x64
RING_BASE = 0x68
RING_SIZE = 0x6C
RING_TAIL = 0x70
RING_HEAD = 0x74
CQ_BASE = 0x78
CQ_SIZE = 0x7C
IRQ = 0x80
IRQ_EN = 0x84


def win_base_lo(w):
    return 0x20 + 0x10 * w


def win_base_hi(w):
    return 0x24 + 0x10 * w


def win_len(w):
    return 0x28 + 0x10 * w


def creg(ctx, offset):
    return 0x1000 + 0x100 * ctx + offset


# Fault codes
RING_TAIL_FAULT = 0x06
WINDOW = 0x0B
RD_ERR = 0x0C
WR_ERR = 0x0D
ABORT = 0x0E
CQ_ERR = 0x0F

FAULT_PORTS = ("cmd", "edge", "mpu", "rob0", "rob1")
IDLE_PORTS = ("cmd", "edge", "gather", "agg", "pipe", "comb", "post", "mpu", "marb",
              "rob0", "rob1")

# Configuration registers with the bits that read back
CONFIG_MASKS = {
    SCHED: 0x00000FFF,
    STREAM: 0x0000FFFF,
    RD_TB: 0xFFFF003F,
    WR_TB: 0xFFFF003F,
    RING_BASE: 0xFFFFFFC0,
    RING_SIZE: 0x0000FFFF,
    CQ_BASE: 0xFFFFFFC0,
    CQ_SIZE: 0x0000FFFF,
}
for _w in range(NWIN):
    CONFIG_MASKS[win_base_lo(_w)] = 0xFFFFFFC0
    CONFIG_MASKS[win_base_hi(_w)] = 0x000003FF
    CONFIG_MASKS[win_len(_w)] = 0xFFFFFFFF

# A smaller read depth is stored as this
RD_DEPTH_MIN = 32

CONFIG_RESET = {offset: 0 for offset in CONFIG_MASKS}
CONFIG_RESET.update({SCHED: 0x1, RD_TB: 0x02000010, WR_TB: 0x02000010, RING_SIZE: 1,
                     CQ_SIZE: 1})

GLOBAL_RESET = {QUIESCE: 0, QUANTUM: 1024, WU_CAP: 4096, PORT_MASK: 1, BANK_MASK0: 2,
                BANK_MASK1: 4, AGING: 512}


class ContextModel:
    """Register state of one context as software sees it."""

    def __init__(self):
        self.config = dict(CONFIG_RESET)
        self.open = False

    def read_config(self, offset):
        value = self.config[offset]
        if offset == SCHED and (value & 0xFF) == 0:
            value |= 1
        return value

    def ring_size(self):
        return self.config[RING_SIZE] or 1

    def base(self, w):
        return ((self.config[win_base_hi(w)] << 32) | self.config[win_base_lo(w)])


class HostModel:
    """Register-level model written from the register map."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ctx = [ContextModel() for _ in range(NCTX)]

    def write_config(self, c, offset, value):
        """Return the expected response of a configuration write."""
        ctx = self.ctx[c]
        if ctx.open:
            return AxiResp.SLVERR
        ctx.config[offset] = value & CONFIG_MASKS[offset]
        if offset == RD_TB and (value >> 16) < RD_DEPTH_MIN:
            ctx.config[offset] = RD_DEPTH_MIN << 16 | (value & 0x3F)
        return AxiResp.OKAY


class HostBench:
    """Drives every input of bw_host and keeps the model beside it."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = HostModel()
        self.log = dut._log
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.records = deque()
        self.sink_ready_rate = 1.0
        self.ack_queue = deque()
        self.ack_error = set()
        self.manual_ack = False
        self.cycle = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self._count_cycles())
        self.idle_inputs(True)
        await self.reset()
        cocotb.start_soon(self._record_sink())
        cocotb.start_soon(self._acknowledge())

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def quiet_inputs(self):
        dut = self.dut
        dut.done_valid.value = 0
        dut.done_ctx.value = 0
        dut.done_ring_idx.value = 0
        for port in FAULT_PORTS:
            getattr(dut, f"{port}_fault_valid").value = 0
            getattr(dut, f"{port}_fault_ctx").value = 0
            getattr(dut, f"{port}_fault_code").value = 0
            getattr(dut, f"{port}_fault_addr").value = 0
        dut.cmd_fault_layer.value = 0
        dut.mpu_fault_lane.value = 0
        dut.rob0_fault_req.value = 0
        dut.rob1_fault_req.value = 0
        dut.ring_layer.value = 0
        dut.plan_layer.value = 0
        dut.ring_head.value = 0
        dut.ctx_busy.value = 0
        dut.m_wr_ready.value = 0
        dut.m_wd_ready.value = 0
        for port in (0, 1):
            getattr(dut, f"s_wb{port}_valid").value = 0
            getattr(dut, f"s_wb{port}_ctx").value = 0
            getattr(dut, f"s_wb{port}_tag").value = 0
            getattr(dut, f"s_wb{port}_err").value = 0

    def idle_inputs(self, idle, ctx=None):
        for port in IDLE_PORTS:
            signal = getattr(self.dut, f"{port}_idle")
            if ctx is None:
                signal.value = 0xFF if idle else 0
            else:
                value = int(signal.value) if signal.value.is_resolvable else 0xFF
                value = (value | (1 << ctx)) if idle else (value & ~(1 << ctx))
                signal.value = value

    async def reset(self, cycles=4):
        self.quiet_inputs()
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()

    def checker_failures(self):
        dut = self.dut
        return (int(dut.u_host_checker.failures.value) +
                int(dut.u_cq.u_cq_checker.failures.value))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # Register access
    async def write(self, addr, value):
        result = await self.axil.write(addr, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        return result.resp

    async def read(self, addr):
        result = await self.axil.read(addr, 4)
        assert result.resp == AxiResp.OKAY, f"read {addr:#06x} gave {result.resp}"
        return int.from_bytes(result.data, "little")

    async def expect(self, addr, expected, what=""):
        got = await self.read(addr)
        assert got == expected, f"{what or hex(addr)}: read {got:#010x}, expected {expected:#010x}"

    def forget_responses(self):
        """Drop responses the master saw to accesses driven around it."""
        self.axil.write_if.b_channel.clear()
        self.axil.read_if.r_channel.clear()

    async def open_context(self, ctx, windows=None, ring_size=16, cq_base=0x1000, cq_size=4):
        """Configure a closed context and open it; window bases are in granules."""
        if windows is None:
            windows = [((0x100 + 0x40 * ctx + 0x10 * w) << 6, 0x1000) for w in range(NWIN)]
        for w, (base, length) in enumerate(windows):
            assert await self.write(creg(ctx, win_base_lo(w)), base & 0xFFFFFFFF) == AxiResp.OKAY
            assert await self.write(creg(ctx, win_base_hi(w)), base >> 32) == AxiResp.OKAY
            assert await self.write(creg(ctx, win_len(w)), length) == AxiResp.OKAY
            self.model.write_config(ctx, win_base_lo(w), base & 0xFFFFFFFF)
            self.model.write_config(ctx, win_base_hi(w), base >> 32)
            self.model.write_config(ctx, win_len(w), length)
        for offset, value in ((RING_SIZE, ring_size), (CQ_BASE, cq_base), (CQ_SIZE, cq_size)):
            assert await self.write(creg(ctx, offset), value) == AxiResp.OKAY
            self.model.write_config(ctx, offset, value)
        assert await self.write(creg(ctx, CTRL), 1) == AxiResp.OKAY
        self.model.ctx[ctx].open = True

    # Fault ports
    async def pulse_faults(self, reports):
        """Drive (port, ctx, code, addr[, source]) reports in one cycle.

        The source is the layer of a cmd report, the lane of an mpu report and the requester of
        a rob report, and 0 when left out."""
        dut = self.dut
        source_of = {"cmd": "cmd_fault_layer", "mpu": "mpu_fault_lane",
                     "rob0": "rob0_fault_req", "rob1": "rob1_fault_req"}
        for report in reports:
            port, ctx, code, addr = report[:4]
            getattr(dut, f"{port}_fault_valid").value = 1
            getattr(dut, f"{port}_fault_ctx").value = ctx
            getattr(dut, f"{port}_fault_code").value = code
            getattr(dut, f"{port}_fault_addr").value = addr
            if port in source_of:
                getattr(dut, source_of[port]).value = report[4] if len(report) > 4 else 0
        await RisingEdge(dut.clk)
        for report in reports:
            getattr(dut, f"{report[0]}_fault_valid").value = 0

    async def pulse_done(self, ctx, ring_idx):
        self.dut.done_valid.value = 1
        self.dut.done_ctx.value = ctx
        self.dut.done_ring_idx.value = ring_idx
        await RisingEdge(self.dut.clk)
        self.dut.done_valid.value = 0

    # Completion record lane
    async def _record_sink(self):
        dut = self.dut
        request = None
        data = None
        while True:
            await FallingEdge(dut.clk)
            dut.m_wr_ready.value = int(self.rng.random() < self.sink_ready_rate)
            dut.m_wd_ready.value = int(self.rng.random() < self.sink_ready_rate)
            await ReadOnly()
            if int(dut.rst_n.value) == 0:
                request = None
                data = None
                continue
            if int(dut.m_wr_valid.value) and int(dut.m_wr_ready.value):
                assert request is None, "second record request before its data"
                request = dict(ctx=int(dut.m_wr_ctx.value), offset=int(dut.m_wr_offset.value),
                               len=int(dut.m_wr_len.value), tag=int(dut.m_wr_tag.value),
                               cycle=self.cycle)
            if int(dut.m_wd_valid.value) and int(dut.m_wd_ready.value):
                assert data is None, "second record beat before its request"
                data = dict(data=int(dut.m_wd_data.value), strb=int(dut.m_wd_strb.value),
                            last=int(dut.m_wd_last.value))
            if request is not None and data is not None:
                record = dict(request, **data)
                self.records.append(record)
                self.ack_queue.append((self.cycle + self.rng.randint(3, 20), record))
                request = None
                data = None

    async def _acknowledge(self):
        """Answer every record on a random acknowledgement port after a delay."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if self.manual_ack:
                self.ack_queue.clear()
                continue
            for port in (0, 1):
                self.clear_ack(port)
            due = [item for item in self.ack_queue if item[0] <= self.cycle]
            ports = [0, 1]
            self.rng.shuffle(ports)
            for (when, record), port in zip(due[:2], ports):
                self.ack_queue.remove((when, record))
                self.drive_ack(port, record)

    def drive_ack(self, port, record):
        dut = self.dut
        getattr(dut, f"s_wb{port}_valid").value = 1
        getattr(dut, f"s_wb{port}_ctx").value = record["ctx"]
        getattr(dut, f"s_wb{port}_tag").value = record["tag"]
        getattr(dut, f"s_wb{port}_err").value = int(record["ctx"] in self.ack_error)

    def clear_ack(self, port):
        getattr(self.dut, f"s_wb{port}_valid").value = 0

    async def ack(self, port, record):
        """Acknowledge one record for one cycle."""
        self.drive_ack(port, record)
        await RisingEdge(self.dut.clk)
        self.clear_ack(port)
