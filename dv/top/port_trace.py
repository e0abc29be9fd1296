# Port and combination traces

from dataclasses import dataclass

import numpy as np
import cocotb
from cocotb.triggers import RisingEdge

from model import regs

# Context in bits 514:512 and half in bit 515 of the work-unit info
INFO_CTX_LSB = 512
BEAT = 64


def _bit(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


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
            if not _bit(dut.rst_n):
                continue
            for index, (awvalid, awready, awaddr, awlen, awuser,
                        wvalid, wready, wstrb, wlast) in enumerate(ports):
                if _bit(awvalid) and _bit(awready):
                    self.bursts[index].append((int(awuser.value), int(awaddr.value),
                                               int(awlen.value) + 1))
                if _bit(wvalid) and _bit(wready):
                    strobe = wstrb.value
                    self.words[index].append(int(strobe) if strobe.is_resolvable else 0)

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
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        tile_valid, tile_ready, tile_info, iv_last, iv_valid, iv_ready, iv_info = self.signals
        width = self.info_width
        open_spans = {}
        while True:
            await RisingEdge(dut.clk)
            if not _bit(dut.rst_n):
                open_spans.clear()
                continue
            cycle = self.env.cycle
            if _bit(iv_valid) and _bit(iv_ready):
                self.intervals_taken.append((cycle, int(iv_info.value) >> INFO_CTX_LSB & 7))
            if not (tile_valid.value.is_resolvable and tile_ready.value.is_resolvable):
                continue
            fired = int(tile_valid.value) & int(tile_ready.value)
            if not fired:
                continue
            for stream in (0, 1):
                if not (fired >> stream) & 1:
                    continue
                # Key intervals by context and half, since two halves of one context may interleave
                key = _field(tile_info.value, width * stream + INFO_CTX_LSB, 4)
                last = _field(iv_last.value, stream, 1)
                assert key is not None and last is not None, f"unknown info on tile stream {stream}"
                span = open_spans.get(key)
                if span is None:
                    span = Span(key & 7, cycle)
                    open_spans[key] = span
                    self.spans.append(span)
                span.beats += 1
                span.last = cycle
                if last:
                    del open_spans[key]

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
