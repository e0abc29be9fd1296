# Port and combination traces

from dataclasses import dataclass

import numpy as np
import cocotb
from cocotb.triggers import Event, RisingEdge

import pins
from model import regs

# Context in bits 514:512 and half in bit 515 of the work-unit info
INFO_CTX_LSB = 512
BEAT = 64

# Keep the old name for the watchers that test modules build on it
_bit = pins.bit


def _field(value, lsb, width):
    """Bits lsb .. lsb + width - 1 of a vector, or None when any of them is unknown."""
    text = str(value)
    bits = text[len(text) - lsb - width:len(text) - lsb]
    return int(bits, 2) if set(bits) <= {"0", "1"} else None


@dataclass
class Span:
    ctx: int
    first: int
    last: int = None
    beats: int = 0


def expected_spans(context, descs):
    """Feat_out spans (offset, length) that the completed layers of descs write."""
    spans = []
    done = 0
    index = 0
    while index < len(descs):
        desc = descs[index]
        final = descs[index + 1] if desc.mlp_next else desc
        spans.append((final.x_out, final.nv * final.flen_out * final.esize))
        if desc.readout:
            spans.append((desc.ro_ptr, 4 * desc.flen_out))
        spans.append((context.cq_base + 64 * (done % context.cq_size), 64))
        done += 1
        index += 2 if desc.mlp_next else 1
    return spans


class WriteTrace:
    """Every write burst and W beat at both memory ports, matched in AW order per port."""

    def __init__(self, env):
        self.env = env
        self.bursts = [[], []]
        self.words = [[], []]
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        ports = []
        for index in (0, 1):
            prefix = f"m_axi{index}_"
            ports.append([getattr(dut, prefix + name) for name in (
                "awvalid", "awready", "awaddr", "awlen", "awuser",
                "wvalid", "wready", "wstrb", "wlast")])
        while True:
            await RisingEdge(dut.clk)
            if not pins.bit(dut.rst_n):
                continue
            for index, (awvalid, awready, awaddr, awlen, awuser,
                        wvalid, wready, wstrb, wlast) in enumerate(ports):
                if pins.bit(awvalid) and pins.bit(awready):
                    self.bursts[index].append((pins.unsigned(awuser), pins.unsigned(awaddr),
                                               pins.unsigned(awlen) + 1))
                if pins.bit(wvalid) and pins.bit(wready):
                    strobe = pins.known(wstrb)
                    self.words[index].append(0 if strobe is None else strobe)

    def written(self, context):
        """Return (beats, per-byte write counts over the feat_out window) of one context."""
        window = context.windows[regs.WIN_FEAT_OUT]
        counts = np.zeros(window.length, dtype=np.int32)
        beats = 0
        for index in (0, 1):
            position = 0
            for user, address, length in self.bursts[index]:
                strobes = self.words[index][position:position + length]
                position += length
                if user != context.stream:
                    continue
                beats += length
                for beat, strobe in enumerate(strobes):
                    base = address - window.base + BEAT * beat
                    if not 0 <= base < window.length:
                        continue
                    lanes = np.unpackbits(np.frombuffer(strobe.to_bytes(BEAT, "little"),
                                                        dtype=np.uint8), bitorder="little")
                    counts[base:base + BEAT] += lanes[:min(BEAT, window.length - base)]
        return beats, counts

    def check_bytes(self, context, spans):
        """Every byte of spans (feat_out offset, length) is written exactly once and no other."""
        beats, counts = self.written(context)
        expected = np.zeros_like(counts)
        for offset, length in spans:
            expected[offset:offset + length] += 1
        problems = []
        extra = np.nonzero((counts > 0) & (expected == 0))[0]
        missing = np.nonzero((counts == 0) & (expected > 0))[0]
        twice = np.nonzero(counts > 1)[0]
        if len(extra):
            problems.append(f"{len(extra)} bytes written outside the expected output, first at "
                            f"feat_out offset {int(extra[0]):#x}")
        if len(missing):
            problems.append(f"{len(missing)} expected bytes never written, first at "
                            f"{int(missing[0]):#x}")
        if len(twice):
            problems.append(f"{len(twice)} bytes written more than once, first at "
                            f"{int(twice[0]):#x}")
        self.env.log.info("context %d wrote %d beats carrying %d bytes, %d bytes expected",
                          context.ctx, beats, int(counts.sum()), int(expected.sum()))
        return problems


@dataclass
class Burst:
    port: int
    awid: int
    user: int
    address: int
    beats: int
    offered: int
    accepted: int
    answered: int = None
    resp: int = None


class ResponseTrace:
    """Every write burst at both memory ports with the cycles of its AW offer, AW handshake and B."""

    def __init__(self, env):
        self.env = env
        self.bursts = []
        self.waiting = [None, None]
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        ports = []
        for index in (0, 1):
            prefix = f"m_axi{index}_"
            ports.append([getattr(dut, prefix + name) for name in (
                "awvalid", "awready", "awid", "awaddr", "awlen", "awuser",
                "bvalid", "bready", "bid", "bresp")])
        self.waiting = [None, None]
        offered = [None, None]
        waiting = [{}, {}]
        while True:
            await RisingEdge(dut.clk)
            if not pins.bit(dut.rst_n):
                offered = [None, None]
                waiting = [{}, {}]
                continue
            cycle = self.env.cycle
            for index, (awvalid, awready, awid, awaddr, awlen, awuser,
                        bvalid, bready, bid, bresp) in enumerate(ports):
                if pins.bit(bvalid) and pins.bit(bready):
                    queue = waiting[index].get(pins.unsigned(bid))
                    if not queue:
                        self.env.error(f"port {index}: B of ID {pins.unsigned(bid)} "
                                       f"with no burst")
                    else:
                        burst = queue.pop(0)
                        burst.answered = cycle
                        burst.resp = pins.unsigned(bresp)
                if not pins.bit(awvalid):
                    self.waiting[index] = None
                    continue
                if offered[index] is None:
                    offered[index] = cycle
                self.waiting[index] = pins.unsigned(awuser)
                if pins.bit(awready):
                    burst = Burst(index, pins.unsigned(awid), pins.unsigned(awuser),
                                  pins.unsigned(awaddr), pins.unsigned(awlen) + 1, offered[index],
                                  cycle)
                    self.bursts.append(burst)
                    waiting[index].setdefault(burst.awid, []).append(burst)
                    offered[index] = None

    def of(self, context, start, length):
        """Bursts of a context that touch feat_out offsets start .. start + length - 1."""
        base = context.windows[regs.WIN_FEAT_OUT].base
        return [burst for burst in self.bursts if burst.user == context.stream
                and burst.address < base + start + length
                and base + start < burst.address + BEAT * burst.beats]

    def check_records(self, context, descs):
        """Each completion record is offered on AW only after the OKAY of every write of its layer.

        The records of a context are written one at a time in completion order, so the n-th
        burst to the completion queue is the record of the n-th completed layer of descs.
        """
        queue = context.cq_base, 64 * context.cq_size
        records = sorted(self.of(context, *queue), key=lambda burst: burst.offered)
        problems = []
        layers = [desc for desc in descs if not desc.chained]
        finals = []
        for index, desc in enumerate(descs):
            if desc.chained:
                continue
            finals.append((desc, descs[index + 1] if desc.mlp_next else desc))
        for record, (desc, final) in zip(records, finals):
            spans = [(final.x_out, final.nv * final.flen_out * final.esize)]
            if desc.readout:
                spans.append((desc.ro_ptr, 4 * final.flen_out))
            rows = [burst for span in spans for burst in self.of(context, *span)]
            late = [burst for burst in rows
                    if burst.answered is None or burst.answered >= record.offered]
            if late:
                first = min(late, key=lambda burst: burst.answered or 1 << 62)
                problems.append(
                    f"context {context.ctx}: record offered at cycle {record.offered} before the "
                    f"OKAY of {len(late)} of the layer's {len(rows)} bursts, first at "
                    f"{first.address:#x} answered at cycle {first.answered}")
            errors = [burst for burst in rows if burst.resp]
            if errors:
                problems.append(f"context {context.ctx}: {len(errors)} row bursts answered "
                                f"with an error")
        if len(records) > len(layers):
            problems.append(f"context {context.ctx}: {len(records)} records for "
                            f"{len(layers)} layers")
        return problems


class TileTrace:
    """Tile beats of bw_comb on both streams with their context, grouped into intervals."""

    def __init__(self, env):
        self.env = env
        self.spans = []
        self.intervals_taken = []
        comb = env.dut.u_comb
        self.signals = (comb.m_tile_valid, comb.m_tile_ready, comb.m_tile_info,
                        comb.m_tile_iv_last, comb.s_iv_valid, comb.s_iv_ready, comb.s_iv_info)
        self.info_width = len(comb.m_tile_info) // 2
        self.started = Event()
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        tile_valid, tile_ready, tile_info, iv_last, iv_valid, iv_ready, iv_info = self.signals
        width = self.info_width
        open_spans = {}
        while True:
            await RisingEdge(dut.clk)
            if not pins.bit(dut.rst_n):
                open_spans.clear()
                continue
            cycle = self.env.cycle
            if pins.bit(iv_valid) and pins.bit(iv_ready):
                key = pins.unsigned(iv_info) >> INFO_CTX_LSB
                self.intervals_taken.append((cycle, key & 7, key >> 3 & 1))
            valid = pins.known(tile_valid)
            ready = pins.known(tile_ready)
            if valid is None or ready is None:
                continue
            fired = valid & ready
            if not fired:
                continue
            for stream in (0, 1):
                if not (fired >> stream) & 1:
                    continue
                # Key intervals by context and half, since two halves of one context may interleave
                key = _field(pins.text(tile_info), width * stream + INFO_CTX_LSB, 4)
                last = _field(pins.text(iv_last), stream, 1)
                assert key is not None and last is not None, f"unknown info on tile stream {stream}"
                span = open_spans.get(key)
                if span is None:
                    span = Span(key & 7, cycle)
                    open_spans[key] = span
                    self.spans.append(span)
                    self.started.set()
                span.beats += 1
                span.last = cycle
                if last:
                    del open_spans[key]

    async def next_start(self, contexts):
        """Wait for the first tile beat of the next interval of one of contexts."""
        while True:
            self.started.clear()
            await self.started.wait()
            if self.spans[-1].ctx in contexts:
                return self.spans[-1]

    def overlaps(self):
        """Pairs of intervals of different contexts whose tile beats interleave."""
        pairs = []
        closed = [span for span in self.spans if span.last is not None]
        for index, first in enumerate(closed):
            for second in closed[index + 1:]:
                if first.ctx != second.ctx and first.first < second.last and \
                        second.first < first.last:
                    pairs.append((first, second))
        return pairs

    def busy(self, ctx, cycle):
        """True when an interval of ctx is between its first and last tile beat at cycle."""
        return any(span.ctx == ctx and span.first <= cycle <= (span.last or cycle)
                   for span in self.spans)

    def summary(self):
        return ", ".join(f"ctx {span.ctx} {span.first}..{span.last} ({span.beats})"
                         for span in self.spans[:12])


@dataclass
class Request:
    cycle: int
    port: int
    write: bool
    user: int
    address: int
    beats: int


class RequestTrace:
    """Every AR and AW handshake at both memory ports, with the ports' stall windows."""

    def __init__(self, env):
        self.env = env
        self.requests = []
        self.presented = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        channels = []
        for index in (0, 1):
            for write, kind in ((False, "ar"), (True, "aw")):
                prefix = f"m_axi{index}_{kind}"
                channels.append((index, write) + tuple(
                    getattr(dut, prefix + name) for name in ("valid", "ready", "user", "addr",
                                                             "len")))
        while True:
            await RisingEdge(dut.clk)
            if not pins.bit(dut.rst_n):
                continue
            cycle = self.env.cycle
            for index, write, valid, ready, user, address, length in channels:
                if not pins.bit(valid):
                    continue
                request = Request(cycle, index, write, pins.unsigned(user),
                                  pins.unsigned(address), pins.unsigned(length) + 1)
                if pins.bit(ready):
                    self.requests.append(request)
                else:
                    self.presented.append(request)

    def on_port(self, port, start=0, end=None):
        return [request for request in self.requests if request.port == port
                and request.cycle >= start and (end is None or request.cycle < end)]

    def waiting_at(self, port, cycle):
        """Requests offered on a port and not taken in the cycle before cycle."""
        return [request for request in self.presented
                if request.port == port and request.cycle == cycle - 1]


def request_class(context, request):
    """Priority class of a request, told apart by its window: 0 graph, 1 feat_in, 2 weights, 3 writes."""
    if context is None:
        return None
    if request.write:
        return 3
    for window in (regs.WIN_GRAPH, regs.WIN_FEAT_IN, regs.WIN_WEIGHTS):
        area = context.windows[window]
        if area.base <= request.address < area.end():
            return window
    return None


def request_bank(address, masks):
    """Bank of an address: bit i is the XOR of address bits 38..7 under masks[i]."""
    bits = (address >> 7) & 0xFFFFFFFF
    return sum((bin(bits & mask).count("1") & 1) << index for index, mask in enumerate(masks))


def rate_excess(events, rate, depth):
    """Largest excess of beats in one span over depth + rate * T / 16, T the span rounded up to 16.

    events holds (cycle, beats) in cycle order. The span from cycle a to cycle b is
    counted as b - a + 16 cycles, which is never less than the span rounded up to a
    multiple of 16. Returns (excess, first cycle, last cycle) of the worst span.
    """
    worst = (float("-inf"), 0, 0)
    lowest = None
    total = 0
    for cycle, beats in events:
        start = total - rate * cycle / 16
        if lowest is None or start < lowest[0]:
            lowest = (start, cycle)
        total += beats
        excess = total - rate * cycle / 16 - lowest[0] - depth - rate
        if excess > worst[0]:
            worst = (excess, lowest[1], cycle)
    return worst
