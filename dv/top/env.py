# Top-level test environment

import random
import struct
from dataclasses import dataclass, field

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.utils import get_sim_time
from cocotb.triggers import ClockCycles, First, FallingEdge, ReadOnly, RisingEdge, ValueChange
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.sparse_memory import SparseMemory

from model import regs
from model.desc import validate_pair
from model.layer import completion_record, run_layer

import pins
from axi_port import BEAT, MemoryPort

CLOCK_PS = 2352
ADDRESS_SPACE = 1 << 48
CONTEXT_SPAN = 1 << 26
CONTEXT_REGION = 0x10_0000_0000
FEAT_OUT_FILL = 0xA5

OUTPUT_PORTS = ("s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
                "s_axil_rvalid") + tuple(
    f"m_axi{port}_{name}" for port in (0, 1)
    for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"))


def cycles_ns(cycles):
    return cycles * CLOCK_PS / 1000


def parity(value):
    return bin(value).count("1") & 1


class WindowFault(Exception):
    """The model read past a window, so the design must fault with WINDOW."""

    def __init__(self, address):
        super().__init__(f"window fault at {address:#x}")
        self.address = address


@dataclass
class Window:
    base: int
    length: int
    used: int = 0

    def end(self):
        return self.base + self.length


@dataclass
class Context:
    ctx: int
    stream: int
    qos: int = 0
    weight: int = 1
    windows: list = field(default_factory=list)
    ring_base: int = 0
    ring_size: int = 16
    cq_base: int = 0
    cq_size: int = 4
    rd_tb: int = 0x02000000
    wr_tb: int = 0x02000000
    tail: int = 0
    mirror: list = field(default_factory=list)
    expected_done: int = 0
    expected_fault: int = regs.FAULT_NONE
    fault_addresses: tuple = (0, 0)
    posted: list = field(default_factory=list)
    dirty_ranges: list = field(default_factory=list)

    def bus(self, window, offset):
        return self.windows[window].base + offset

    def expect_kill(self, fault, addresses, dirty=()):
        """Expect a kill before any completion: no record, no count, rows may be partial."""
        self.expected_done = 0
        self.expected_fault = fault
        self.fault_addresses = addresses
        self.dirty_ranges += list(dirty)
        end = self.cq_base + 64 * self.cq_size
        self.mirror[3][self.cq_base:end] = bytes([FEAT_OUT_FILL]) * (end - self.cq_base)


class Env:
    """Clock, reset, register master, two memory ports over one memory, and the checkers."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.log = dut._log
        self.memory = SparseMemory(ADDRESS_SPACE)
        self.errors = []
        self.contexts = {}
        self.streams = {}
        self.error_ranges = []
        self.port_mask = 0x00000001
        self.axil = None
        self.ports = []
        self.recording = False
        self.stall_watcher = None
        self.beats = []
        self.requests = []
        self.slow_writes = []

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // CLOCK_PS

    # Errors seen at the ports

    def error(self, message):
        if len(self.errors) < 50:
            self.log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(f"cycle {self.cycle}: {message}")

    def finish(self):
        """Fail the test on the first protocol or isolation error recorded."""
        assert not self.errors, f"{len(self.errors)} port check errors, first: {self.errors[0]}"

    # Clock and reset

    async def start(self, first_access=False, reset_cycles=8):
        # Toggle the clock in the simulator interface, which wakes no Python task per edge
        Clock(self.dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        self._idle_inputs()
        self.dut.rst_n.value = 0
        await self.hold_reset(reset_cycles)
        if first_access:
            await self.first_cycle_access()
        else:
            await FallingEdge(self.dut.clk)
            self.dut.rst_n.value = 1
        if self.axil is None:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk,
                                      self.dut.rst_n, reset_active_level=False)
            for channel in (self.axil.write_if, self.axil.read_if):
                channel.log.setLevel("WARNING")
        unknown = await self.check_known_outputs()

        # Attach the memory ports only when their handshake outputs are known
        if unknown:
            self.error(f"outputs unknown in the first cycle after reset: {' '.join(unknown)}; "
                       f"memory ports left unattached")
            return
        self.ports = [MemoryPort(self, index, self.seed * 7 + index) for index in (0, 1)]
        for port in self.ports:
            port.start(cocotb.start_soon)
        cocotb.start_soon(self._watch_ready_outputs())

    async def check_known_outputs(self):
        """List the handshake outputs and irq bits that are unknown after reset."""
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        unknown = [name for name in OUTPUT_PORTS + ("irq",)
                   if not getattr(self.dut, name).value.is_resolvable]
        await RisingEdge(self.dut.clk)
        return unknown

    def _idle_inputs(self):
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(self.dut, f"s_axil_{name}").value = 0
        for port in (0, 1):
            for name in ("awready", "wready", "bvalid", "arready", "rvalid"):
                getattr(self.dut, f"m_axi{port}_{name}").value = 0
        for name in ("awaddr", "wdata", "araddr", "awprot", "arprot"):
            getattr(self.dut, f"s_axil_{name}").value = 0
        self.dut.s_axil_wstrb.value = 0xF

    async def hold_reset(self, cycles, memory_too=True):
        """Hold rst_n low and check that no port offers or accepts a transfer."""
        self.dut.rst_n.value = 0
        if memory_too:
            for port in self.ports:
                port.reset()
        for index in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if index == 0:
                continue
            for name in OUTPUT_PORTS:
                value = getattr(self.dut, name).value
                if not value.is_resolvable or int(value) != 0:
                    self.error(f"{name} is {value} during reset")
        await RisingEdge(self.dut.clk)

    async def first_cycle_access(self):
        """Release reset with a read of ID already offered and check when it is taken.

        Edge 1 is the first rising edge that samples rst_n high. A ready output that
        is a register low in reset can first be high after it, so the read must be
        taken at edge 1 or 2.
        """
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.s_axil_araddr.value = regs.ID
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
        accepted = None
        data = None
        for edge in range(1, 40):
            await ReadOnly()
            address_taken = accepted is None and int(dut.s_axil_arready.value) == 1
            if int(dut.s_axil_rvalid.value):
                data = int(dut.s_axil_rdata.value)
            await RisingEdge(dut.clk)
            if address_taken:
                accepted = edge
            await FallingEdge(dut.clk)
            if accepted is not None:
                dut.s_axil_arvalid.value = 0
            if data is not None:
                break
        dut.s_axil_arvalid.value = 0
        dut.s_axil_rready.value = 0

        # Drop the beat from the register master's queue when it was attached already
        if self.axil is not None:
            await RisingEdge(dut.clk)
            self.axil.read_if.r_channel.clear()
        self.log.info("first-cycle read taken at edge %s, data %s", accepted,
                      None if data is None else hex(data))
        if accepted is None or accepted > 2:
            self.error(f"register read offered with the release of reset was taken at "
                       f"edge {accepted}, not in the first cycle")
        if data != regs.ID_VALUE:
            self.error(f"first read after reset returned {data}, expected {regs.ID_VALUE:#x}")

    async def _watch_ready_outputs(self):
        """rready and bready must stay high outside reset, from the second cycle after it."""
        for port in (0, 1):
            for name in ("rready", "bready"):
                cocotb.start_soon(self._watch_held_high(getattr(self.dut, f"m_axi{port}_{name}")))

    async def _watch_held_high(self, signal):
        dut = self.dut
        while True:
            await ValueChange(signal)
            value = signal.value
            if value.is_resolvable and int(value) == 1:
                continue

            # Registered outputs may first rise after the first edge that sees rst_n high
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            value = signal.value
            in_reset = not dut.rst_n.value.is_resolvable or not int(dut.rst_n.value)
            if not in_reset and not (value.is_resolvable and int(value) == 1):
                self.error(f"{signal._name} is {value} outside reset")
                return

    def watch_stalls(self):
        """Start the stall checker; requests can only stall once a port model stalls them."""
        if not self.stall_watcher:
            self.stall_watcher = cocotb.start_soon(self._watch_stalls())

    async def _watch_stalls(self):
        """A stalled request must keep valid high and its payload unchanged."""
        dut = self.dut
        fields = {
            "ar": ("arid", "araddr", "arlen", "aruser", "arqos"),
            "aw": ("awid", "awaddr", "awlen", "awuser", "awqos"),
            "w": ("wstrb", "wlast", "wdata"),
        }
        channels = []
        for index in (0, 1):
            for channel, names in fields.items():
                prefix = f"m_axi{index}_"
                channels.append((f"{prefix}{channel}", getattr(dut, f"{prefix}{channel}valid"),
                                 getattr(dut, f"{prefix}{channel}ready"),
                                 [getattr(dut, prefix + name) for name in names]))
        held = {}
        clock = RisingEdge(dut.clk)
        reset = dut.rst_n
        while True:
            await clock
            if not pins.unsigned(reset):
                held.clear()
                continue
            for name, valid_signal, ready_signal, payload_signals in channels:
                if name not in held and pins.unsigned(ready_signal):
                    continue
                valid = pins.bit(valid_signal)
                if name in held:
                    payload = [pins.text(signal) for signal in payload_signals]
                    if not valid:
                        self.error(f"{name}valid dropped while stalled")
                    elif payload != held[name]:
                        self.error(f"{name} payload changed while stalled")
                    del held[name]
                if valid and not pins.unsigned(ready_signal):
                    held[name] = [pins.text(signal) for signal in payload_signals]

    def hold_aw(self, cycles, start=None, ports=(0, 1)):
        """Hold awready low on the given ports for cycles cycles, from start or the next cycle.

        An AXI slave may hold awready low as long as it likes, so every burst offered in the
        span waits on AW. Returns the cycle the hold ends.
        """
        start = self.cycle + 1 if start is None else start
        for index in ports:
            self.ports[index].hold_aw(start, cycles)
        self.log.info("AW held low on ports %s from cycle %d to %d", list(ports), start,
                      start + cycles)
        return start + cycles

    def hold_ar(self, cycles, start=None, ports=(0, 1)):
        """Hold arready low on the given ports for cycles cycles, as hold_aw does for awready."""
        start = self.cycle + 1 if start is None else start
        for index in ports:
            self.ports[index].hold_ar(start, cycles)
        self.log.info("AR held low on ports %s from cycle %d to %d", list(ports), start,
                      start + cycles)
        return start + cycles

    async def reset_all(self, cycles=8, memory_too=True):
        """Reset the block, and the memory behind it unless told otherwise.

        A read is offered in the first cycle after the reset.
        """
        await FallingEdge(self.dut.clk)
        await self.hold_reset(cycles, memory_too)
        await self.first_cycle_access()
        if memory_too:
            for port in self.ports:
                port.start(cocotb.start_soon)
        for context in self.contexts.values():
            context.tail = 0
            context.expected_done = 0
            context.expected_fault = regs.FAULT_NONE
            context.dirty_ranges = []
        await RisingEdge(self.dut.clk)

    # Register access

    async def read(self, address):
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value):
        response = await self.axil.write(address, struct.pack("<I", value & 0xFFFFFFFF))
        return int(response.resp)

    async def read_ok(self, address):
        value, resp = await self.read(address)
        assert resp == 0, f"register read of {address:#06x} answered {resp}"
        return value

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        assert resp == 0, f"register write of {value:#x} to {address:#06x} answered {resp}"

    # Port checks

    def write_delay(self, address, length):
        """Extra response latency of a write burst, from the (start, end, cycles) ranges in slow_writes."""
        return max((cycles for start, end, cycles in self.slow_writes
                    if address < end and start < address + length), default=0)

    def injects_error(self, address, length):
        return any(address < end and start < address + length for start, end in self.error_ranges)

    def _context_of(self, port, user, qos, address, kind):
        context = self.streams.get(user)
        if context is None:
            self.error(f"port {port}: {kind} at {address:#x} carries unknown StreamID {user:#x}")
            return None
        if qos != context.qos:
            self.error(f"port {port}: {kind} at {address:#x} of context {context.ctx} has QoS "
                       f"{qos}, expected {context.qos}")
        return context

    def _check_port(self, port, address, kind):
        expected = parity((address >> 7) & self.port_mask & 0xFFFFFFFF)
        if expected != port:
            self.error(f"{kind} at {address:#x} arrived on port {port}, the mask selects {expected}")

    def check_read(self, port, request, arid, address, beats, user):
        if int(request.arsize) != 6 or int(request.arburst) != 1:
            self.error(f"port {port}: read at {address:#x} has size {int(request.arsize)} "
                       f"burst {int(request.arburst)}")
        if int(request.arcache) != 0b0011 or int(request.arprot) != 0:
            self.error(f"port {port}: read at {address:#x} has cache {int(request.arcache)} "
                       f"prot {int(request.arprot)}")
        first = address - address % BEAT
        if beats > 2:
            self.error(f"port {port}: read at {address:#x} of {beats} beats")
        if first // 128 != (first + BEAT * beats - 1) // 128:
            self.error(f"port {port}: read at {address:#x} of {beats} beats crosses 128 bytes")
        self._check_port(port, address, "read")
        context = self._context_of(port, user, int(request.arqos), address, "read")
        if context is None:
            return
        end = first + BEAT * beats
        inside = any(window.base <= first and end <= window.end()
                     for window in context.windows[:regs.WIN_FEAT_OUT])
        if not inside:
            self.error(f"port {port}: read {address:#x}..{end:#x} of context {context.ctx} "
                       f"is outside its graph, feat_in and weights windows")

    def check_write(self, port, request, awid, address, beats, user):
        if int(request.awsize) != 6 or int(request.awburst) != 1:
            self.error(f"port {port}: write at {address:#x} has size {int(request.awsize)} "
                       f"burst {int(request.awburst)}")
        if int(request.awcache) != 0b0011 or int(request.awprot) != 0:
            self.error(f"port {port}: write at {address:#x} has cache {int(request.awcache)} "
                       f"prot {int(request.awprot)}")
        if beats > 16 or address % BEAT:
            self.error(f"port {port}: write at {address:#x} of {beats} beats")
        if address // 1024 != (address + BEAT * beats - 1) // 1024:
            self.error(f"port {port}: write at {address:#x} of {beats} beats crosses 1 KB")
        self._check_port(port, address, "write")
        context = self._context_of(port, user, int(request.awqos), address, "write")
        if context is None:
            return
        window = context.windows[regs.WIN_FEAT_OUT]
        end = address + BEAT * beats
        if not (window.base <= address and end <= window.end()):
            self.error(f"port {port}: write {address:#x}..{end:#x} of context {context.ctx} "
                       f"is outside its feat_out window")

    # Contexts and memory images

    def context(self, ctx, stream=None, qos=0, weight=1, sizes=(1 << 20, 1 << 20, 1 << 20, 1 << 20),
                ring_size=16, cq_size=4, region=None):
        """Lay out a context's four windows in its own region and fill them."""
        region = CONTEXT_REGION + CONTEXT_SPAN * ctx if region is None else region
        context = Context(ctx, 0x100 + ctx if stream is None else stream, qos, weight,
                          ring_size=ring_size, cq_size=cq_size)
        offset = region
        for window, size in enumerate(sizes):
            size = (size + 4095) // 4096 * 4096
            context.windows.append(Window(offset, size))
            if window == regs.WIN_FEAT_OUT:
                fill = bytes([FEAT_OUT_FILL]) * size
            else:
                fill = self.np_rng.integers(0, 256, size, dtype=np.uint8).tobytes()
            self.memory.write(offset, fill)
            context.mirror.append(bytearray(fill))
            offset += size + 4096 * 4
        assert offset - region <= CONTEXT_SPAN
        context.windows[regs.WIN_GRAPH].used = 64 * ring_size
        context.windows[regs.WIN_FEAT_OUT].used = (64 * cq_size + 127) // 128 * 128
        self.contexts[ctx] = context
        self.streams[context.stream] = context
        return context

    def put(self, context, window, offset, raw):
        raw = bytes(raw)
        self.memory.write(context.bus(window, offset), raw)
        context.mirror[window][offset:offset + len(raw)] = raw

    def alloc(self, context, window, size, align=128):
        area = context.windows[window]
        offset = (area.used + align - 1) // align * align
        assert offset + size <= area.length, f"window {window} of context {context.ctx} is full"
        area.used = offset + size
        return offset

    def place(self, context, window, array, align=128):
        raw = np.ascontiguousarray(array).tobytes()
        offset = self.alloc(context, window, max(len(raw), 1), align)
        self.put(context, window, offset, raw)
        return offset

    def alias(self, context, window, target):
        """Let a window cover exactly the region of another one."""
        context.windows[window] = context.windows[target]
        context.mirror[window] = context.mirror[target]

    def shrink(self, context, window):
        """Cut a window to the granules in use, so the last row ends inside its last beat."""
        area = context.windows[window]
        area.length = (area.used + 63) // 64 * 64

    def layer(self, context, desc, colptr=None, rowidx=None, coef=None, selfcoef=None,
              features=None, weights=None, bias=None, sidx=None, graph_align=None):
        """Place a layer's arrays in the context's windows and fill in the descriptor pointers.

        Graph arrays get the smallest alignment the descriptor allows unless graph_align is given.
        """
        desc = desc.copy()
        word = graph_align or 4
        half = graph_align or 2
        if colptr is not None:
            desc.colptr = self.place(context, regs.WIN_GRAPH, colptr.astype("<u4"), word)
            desc.rowidx = self.place(context, regs.WIN_GRAPH, rowidx.astype("<u4"), word)
        if coef is not None:
            desc.coef = self.place(context, regs.WIN_GRAPH, coef, word)
        if sidx is not None:
            desc.coef = self.place(context, regs.WIN_GRAPH, sidx.astype("<u4"), word)
        if selfcoef is not None:
            desc.selfcoef = self.place(context, regs.WIN_GRAPH, selfcoef, half)
        if features is not None:
            desc.x_in = self.place(context, regs.WIN_FEAT_IN, features)
        if weights is not None:
            desc.w = self.place(context, regs.WIN_WEIGHTS, weights)
            desc.bias = self.place(context, regs.WIN_WEIGHTS, bias)
        esize = desc.esize
        desc.x_out = self.alloc(context, regs.WIN_FEAT_OUT, desc.nv * desc.flen_out * esize)
        if desc.readout != regs.RO_NONE:
            desc.ro_ptr = self.alloc(context, regs.WIN_FEAT_OUT, 4 * desc.flen_out)
        return desc

    def _mirror_read(self, context):
        def read(window, offset, length):
            if offset + length > context.windows[window].length:
                bus = context.bus(window, offset)
                raise WindowFault(bus)
            return bytes(context.mirror[window][offset:offset + length])
        return read

    # Opening and posting

    async def open(self, context, enable=True):
        ctx = context.ctx
        base = regs.ctx_reg(ctx, 0)
        await self.write_ok(base + regs.SCHED, context.weight | context.qos << 8)
        await self.write_ok(base + regs.STREAM, context.stream)
        for window, area in enumerate(context.windows):
            granule = area.base // regs.GRANULE
            await self.write_ok(base + regs.win_reg(window, regs.WIN_BASE_LO), granule & 0xFFFFFFFF)
            await self.write_ok(base + regs.win_reg(window, regs.WIN_BASE_HI), granule >> 32)
            await self.write_ok(base + regs.win_reg(window, regs.WIN_LEN), area.length // regs.GRANULE)
        await self.write_ok(base + regs.RD_TB, context.rd_tb)
        await self.write_ok(base + regs.WR_TB, context.wr_tb)
        await self.write_ok(base + regs.RING_BASE, context.ring_base)
        await self.write_ok(base + regs.RING_SIZE, context.ring_size)
        await self.write_ok(base + regs.CQ_BASE, context.cq_base)
        await self.write_ok(base + regs.CQ_SIZE, context.cq_size)
        await self.write_ok(base + regs.IRQ_EN, 1)
        if enable:
            await self.write_ok(base + regs.CTRL, regs.CTRL_ENABLE)
            context.tail = 0
            context.expected_done = 0
            context.expected_fault = regs.FAULT_NONE
        self.log.info("context %d open, StreamID %#x, windows %s", ctx, context.stream,
                      ", ".join(f"{area.base:#x}+{area.length:#x}" for area in context.windows))

    def expect(self, context, descs):
        """Run the model over the posted descriptors and update the expected images."""
        index = 0
        while index < len(descs):
            if context.expected_fault != regs.FAULT_NONE:
                return
            desc = descs[index]
            ring_index = (context.tail + index) % context.ring_size
            address = context.bus(regs.WIN_GRAPH, context.ring_base + 64 * ring_index)
            following = descs[index + 1] if index + 1 < len(descs) else None
            code, which = validate_pair(desc, following if desc.mlp_next else None)
            if code != regs.FAULT_NONE:
                address += 64 * which
                if which and ring_index + 1 == context.ring_size:
                    address = context.bus(regs.WIN_GRAPH, context.ring_base)
                context.expected_fault = code
                context.fault_addresses = (address, address + 1)
                return
            chained = following if desc.mlp_next else None
            final = chained if chained is not None else desc
            try:
                result = run_layer(desc, self._mirror_read(context), chained)
            except WindowFault as fault:
                context.expected_fault = regs.FAULT_WINDOW
                context.fault_addresses = (fault.address - fault.address % 64, fault.address + 1)
                context.dirty_ranges.append((final.x_out, final.nv * final.flen_out * final.esize))
                return
            if result.fault != regs.FAULT_NONE:
                bus = context.bus(result.fault_window, result.fault_offset)
                context.expected_fault = result.fault
                context.fault_addresses = (bus, bus + 1)
                context.dirty_ranges.append((final.x_out, final.nv * final.flen_out * final.esize))
                return
            for offset, raw in result.writes:
                context.mirror[regs.WIN_FEAT_OUT][offset:offset + len(raw)] = raw
            context.expected_done += 1
            record = completion_record(context.ctx, ring_index, context.expected_done)
            slot = context.cq_base + 64 * ((context.expected_done - 1) % context.cq_size)
            context.mirror[regs.WIN_FEAT_OUT][slot:slot + 64] = record
            index += 2 if chained is not None else 1

    async def post(self, context, descs, ring=True):
        """Write descriptors at the tail of the ring, then ring the doorbell once."""
        self.expect(context, descs)
        for offset, desc in enumerate(descs):
            index = (context.tail + offset) % context.ring_size
            self.put(context, regs.WIN_GRAPH, context.ring_base + 64 * index, desc.encode())
        context.tail = (context.tail + len(descs)) % context.ring_size
        context.posted += descs
        if ring:
            await self.write_ok(regs.ctx_reg(context.ctx, regs.RING_TAIL), context.tail)

    # Waiting

    def irq_bits(self):
        value = self.dut.irq.value
        if not value.is_resolvable:
            self.error(f"irq is {value}")
            return 0
        return int(value)

    async def wait_done(self, context, cycles, count=None):
        """Wait until DONE_COUNT reaches count, or the context reports a fault."""
        count = context.expected_done if count is None else count
        assert self.ports, f"memory ports are not attached: {self.errors[0] if self.errors else ''}"
        deadline = self.cycle + cycles
        base = regs.ctx_reg(context.ctx, 0)
        while True:
            done = await self.read_ok(base + regs.DONE_COUNT)
            fault = await self.read_ok(base + regs.FAULT)
            if done >= count or fault:
                self.log.info("context %d: DONE_COUNT %d, FAULT %#x at cycle %d",
                              context.ctx, done, fault, self.cycle)
                return done, fault
            if self.cycle >= deadline:
                raise AssertionError(
                    f"watchdog: context {context.ctx} has DONE_COUNT {done} of {count} after "
                    f"{cycles} cycles; reads {self.port_counts('read')}, writes "
                    f"{self.port_counts('write')}")
            await First(ValueChange(self.dut.irq), ClockCycles(self.dut.clk, 200))

    def port_counts(self, kind):
        if kind == "read":
            return [port.read_count for port in self.ports]
        return [port.write_count for port in self.ports]

    async def wait_quiesced(self, context, cycles):
        """Poll STATUS until the context shows quiesced; return the cycles it took."""
        start = self.cycle
        address = regs.ctx_reg(context.ctx, regs.STATUS)
        while self.cycle - start <= cycles:
            status = await self.read_ok(address)
            if status & regs.STATUS_QUIESCED:
                return self.cycle - start, status
        return None, status

    async def quiesce_all(self):
        """Write QUIESCE and poll QSTATUS until every context is idle; return QSTATUS and the cycles."""
        start = self.cycle
        await self.write_ok(regs.QUIESCE, 1)
        qstatus = 0
        while self.cycle - start <= regs.QUIESCE_CYCLES + 100:
            qstatus = await self.read_ok(regs.QSTATUS)
            if qstatus & regs.QSTATUS_ALL_IDLE:
                break
        return qstatus, self.cycle - start

    # Result checks

    async def check_context(self, context):
        """Compare registers, irq and the feat_out window with the model."""
        ctx = context.ctx
        base = regs.ctx_reg(ctx, 0)
        done = await self.read_ok(base + regs.DONE_COUNT)
        fault = await self.read_ok(base + regs.FAULT)
        status = await self.read_ok(base + regs.STATUS)
        address = (await self.read_ok(base + regs.FAULT_ADDR_LO)
                   | (await self.read_ok(base + regs.FAULT_ADDR_HI) & 0xFFFF) << 32)
        pending = await self.read_ok(base + regs.IRQ)
        summary = await self.read_ok(regs.IRQ_STATUS)
        await RisingEdge(self.dut.clk)
        line = self.irq_bits() >> ctx & 1
        self.log.info("context %d: DONE_COUNT %d FAULT %#x STATUS %#x FAULT_ADDR %#x IRQ %d irq %d",
                      ctx, done, fault, status, address, pending, line)
        problems = []
        if done != context.expected_done:
            problems.append(f"DONE_COUNT {done}, expected {context.expected_done}")
        if fault != context.expected_fault:
            problems.append(f"FAULT {fault:#x}, expected {context.expected_fault:#x}")
        if (status >> 8) & 0xFF != context.expected_fault:
            problems.append(f"STATUS fault field {status >> 8 & 0xFF:#x}")
        if context.expected_fault != regs.FAULT_NONE:
            low, high = context.fault_addresses
            if not low <= address < high:
                problems.append(f"FAULT_ADDR {address:#x}, expected {low:#x}..{high - 1:#x}")
            if not status & regs.STATUS_KILLED:
                problems.append(f"STATUS {status:#x} does not show killed")
        elif status & (regs.STATUS_OPEN | regs.STATUS_KILLED) != regs.STATUS_OPEN:
            problems.append(f"STATUS {status:#x}, expected open and not killed")
        should_pend = context.expected_done > 0 or context.expected_fault != regs.FAULT_NONE
        if pending != int(should_pend):
            problems.append(f"IRQ.PENDING {pending}, expected {int(should_pend)}")
        if (summary >> ctx & 1) != int(should_pend):
            problems.append(f"IRQ_STATUS bit {summary >> ctx & 1}")
        if line != int(should_pend):
            problems.append(f"irq[{ctx}] is {line}")
        problems += self.compare_outputs(context)
        assert not problems, f"context {ctx}: " + "; ".join(problems[:6])

    def compare_outputs(self, context):
        """Byte compare of the feat_out window against the model, outside rows a fault may leave."""
        window = context.windows[regs.WIN_FEAT_OUT]
        seen = np.frombuffer(self.memory.read(window.base, window.length), dtype=np.uint8)
        expected = np.frombuffer(bytes(context.mirror[regs.WIN_FEAT_OUT]), dtype=np.uint8)
        differ = seen != expected
        for offset, length in context.dirty_ranges:
            differ[offset:offset + length] = False
        if not differ.any():
            return []
        positions = np.nonzero(differ)[0]
        first = int(positions[0])
        return [f"{len(positions)} feat_out bytes differ, first at offset {first:#x} "
                f"({self.describe_offset(context, first)}): expected {expected[first]:#04x}, "
                f"seen {seen[first]:#04x}"]

    def describe_offset(self, context, offset):
        if offset < context.cq_base + 64 * context.cq_size:
            return f"completion record {(offset - context.cq_base) // 64}, byte {offset % 64}"
        for desc in reversed(context.posted):
            size = desc.nv * desc.flen_out * desc.esize
            if desc.x_out <= offset < desc.x_out + size:
                element = (offset - desc.x_out) // desc.esize
                return f"output row {element // desc.flen_out}, element {element % desc.flen_out}"
            if desc.readout and desc.ro_ptr <= offset < desc.ro_ptr + 4 * desc.flen_out:
                return f"readout element {(offset - desc.ro_ptr) // 4}"
        return "outside every output"

    # Reads in flight and error beats

    def reads_in_flight(self, context, window=None):
        """Reads of a context accepted at both ports and not yet fully answered.

        With window given, only the reads that start inside that window are counted.
        """
        area = None if window is None else context.windows[window]
        return sum(1 for port in self.ports for burst in port.reads
                   if burst.user == context.stream
                   and (area is None or area.base <= burst.address < area.end()))

    def watch_error_beats(self):
        """Record (cycle, port) of every read beat taken at the pins with an error response."""
        self.error_beats = []
        cocotb.start_soon(self._watch_error_beats())

    async def _watch_error_beats(self):
        dut = self.dut
        ports = [(index, getattr(dut, f"m_axi{index}_rvalid"), getattr(dut, f"m_axi{index}_rready"),
                  getattr(dut, f"m_axi{index}_rresp")) for index in (0, 1)]
        while True:
            await RisingEdge(dut.clk)
            for index, valid, ready, resp in ports:
                valid_bit = pins.known(valid)
                ready_bit = pins.known(ready)
                if valid_bit is None or ready_bit is None:
                    continue
                if valid_bit and ready_bit and pins.known(resp):
                    self.error_beats.append((self.cycle, index))
