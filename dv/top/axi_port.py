# AXI4 memory port model over shared memory

import random
from dataclasses import dataclass

from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink

import pins

BEAT = 64
OKAY = 0
SLVERR = 2
MAX_READS = 128


@dataclass
class ReadBurst:
    arid: int
    address: int
    beats: int
    user: int
    accepted: int
    ready: int
    data: list
    resp: int
    sent: int = 0


@dataclass
class WriteBurst:
    awid: int
    address: int
    beats: int
    user: int
    accepted: int
    ready: int = 0
    resp: int = OKAY


@dataclass
class Timing:
    """Slave behaviour of one port: latency in cycles and stall probabilities."""

    read_latency: tuple = (20, 20)
    write_latency: tuple = (10, 10)
    ar_stall: float = 0.0
    aw_stall: float = 0.0
    w_stall: float = 0.0
    r_gap: float = 0.0
    b_gap: float = 0.0


# Translation tables that split a binary string into known value and unknown mask
_KNOWN_BITS = str.maketrans({character: "0" for character in "xXzZuUwWlLhH-"})
_UNKNOWN_BITS = str.maketrans({**{character: "1" for character in "xXzZuUwWlLhH-"},
                               "0": "0", "1": "0"})


def _strobe_runs(strobe):
    """Yield (first, end) byte lanes of each run of set strobe bits."""
    lane = 0
    while lane < BEAT:
        if strobe >> lane & 1:
            start = lane
            while lane < BEAT and strobe >> lane & 1:
                lane += 1
            yield start, lane
        else:
            lane += 1


def _pauses(rng, probability):
    while True:
        yield rng.random() < probability


class MemoryPort:
    """AXI4 slave with random latency, stalls, interleaved read beats and injected SLVERR.

    Every request is handed to env.check_read or env.check_write before it is served.
    """

    def __init__(self, env, index, seed):
        self.env = env
        self.index = index
        self.rng = random.Random(seed)
        dut = env.dut
        bus = AxiBus.from_prefix(dut, f"m_axi{index}")
        self.ar = AxiARSink(bus.read.ar, dut.clk, dut.rst_n, False)
        self.r = AxiRSource(bus.read.r, dut.clk, dut.rst_n, False)
        self.aw = AxiAWSink(bus.write.aw, dut.clk, dut.rst_n, False)
        self.w = AxiWSink(bus.write.w, dut.clk, dut.rst_n, False)
        self.b = AxiBSource(bus.write.b, dut.clk, dut.rst_n, False)
        self.ar.queue_occupancy_limit = 2
        self.aw.queue_occupancy_limit = 2
        self.r.queue_occupancy_limit = 1
        self.b.queue_occupancy_limit = 1
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.log.setLevel("WARNING")
        self.reads = []
        self.writes = []
        self.last_read_ready = {}
        self.last_write_ready = {}
        self.read_count = 0
        self.write_count = 0
        self.read_beats = 0
        self.timing = Timing()
        self.aw_holds = []
        self.ar_holds = []
        self.tasks = []
        self.read_waiting = Event()
        self.write_waiting = Event()

    def set_timing(self, timing):
        self.timing = timing
        if timing.ar_stall or timing.aw_stall or timing.w_stall:
            self.env.watch_stalls()
        self._set_ar_pauses()
        self._set_aw_pauses()
        self.w.set_pause_generator(_pauses(self.rng, timing.w_stall) if timing.w_stall else None)
        self.r.set_pause_generator(_pauses(self.rng, timing.r_gap) if timing.r_gap else None)
        self.b.set_pause_generator(_pauses(self.rng, timing.b_gap) if timing.b_gap else None)

    def hold_aw(self, start, cycles):
        """Hold awready low for cycles cycles from cycle start, on top of the random AW stalls."""
        self.aw_holds.append((start, start + cycles))
        self.env.watch_stalls()
        self._set_aw_pauses()

    def hold_ar(self, start, cycles):
        """Hold arready low for cycles cycles from cycle start, on top of the random AR stalls."""
        self.ar_holds.append((start, start + cycles))
        self.env.watch_stalls()
        self._set_ar_pauses()

    def _set_ar_pauses(self):
        if self.ar_holds:
            self.ar.set_pause_generator(self._held_pauses(self.ar_holds, self.timing.ar_stall))
        else:
            self.ar.set_pause_generator(
                _pauses(self.rng, self.timing.ar_stall) if self.timing.ar_stall else None)

    def _held_pauses(self, holds, stall):
        stalls = _pauses(self.rng, stall) if stall else None
        while True:
            now = self.env.cycle
            held = any(start <= now < end for start, end in holds)
            stalled = next(stalls) if stalls else False
            yield held or stalled

    def _set_aw_pauses(self):
        if self.aw_holds:
            self.aw.set_pause_generator(self._aw_pauses())
        else:
            self.aw.set_pause_generator(
                _pauses(self.rng, self.timing.aw_stall) if self.timing.aw_stall else None)

    def _aw_pauses(self):
        stalls = _pauses(self.rng, self.timing.aw_stall) if self.timing.aw_stall else None
        while True:
            now = self.env.cycle
            held = any(start <= now < end for start, end in self.aw_holds)
            stalled = next(stalls) if stalls else False
            yield held or stalled

    def start(self, start_soon):
        self.tasks = [start_soon(self._accept_reads()), start_soon(self._return_reads()),
                      start_soon(self._accept_writes()), start_soon(self._return_writes())]

    def reset(self):
        """Stop serving and forget every transaction, as the memory behind the port does."""
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        # Drop transfers the channel models still queue, or a beat queued before the reset
        # would be driven after it
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.clear()
        self.reads.clear()
        self.writes.clear()
        self.last_read_ready.clear()
        self.last_write_ready.clear()

    def outstanding(self, user=None):
        reads = [burst for burst in self.reads if user is None or burst.user == user]
        writes = [burst for burst in self.writes if user is None or burst.user == user]
        return len(reads) + len(writes)

    def _latency(self, bounds):
        return self.rng.randint(bounds[0], bounds[1])

    # Reads

    async def _accept_reads(self):
        while True:
            request = await self.ar.recv()
            env = self.env
            now = env.cycle
            arid = int(request.arid)
            address = int(request.araddr)
            beats = int(request.arlen) + 1
            user = int(request.aruser)
            self.read_count += 1
            env.check_read(self.index, request, arid, address, beats, user)
            if env.recording:
                env.requests.append((now, self.index, user, address, beats))
            if len(self.reads) >= MAX_READS:
                env.error(f"port {self.index}: read accepted with {len(self.reads)} reads "
                          f"already outstanding at {address:#x}")
            resp = SLVERR if env.injects_error(address, beats * BEAT) else OKAY
            first = address - address % BEAT
            data = [env.memory.read(first + BEAT * beat, BEAT) for beat in range(beats)]
            ready = max(now + self._latency(self.timing.read_latency),
                        self.last_read_ready.get(arid, 0))
            self.last_read_ready[arid] = ready
            self.reads.append(ReadBurst(arid, address, beats, user, now, ready, data, resp))
            self.read_waiting.set()

    async def _return_reads(self):
        clock = RisingEdge(self.env.dut.clk)
        while True:
            if not self.reads:
                self.read_waiting.clear()
                await self.read_waiting.wait()
                await clock
                continue
            now = self.env.cycle
            heads = {}
            for burst in self.reads:
                heads.setdefault(burst.arid, burst)
            ready = [burst for burst in heads.values() if burst.ready <= now]
            if not ready:
                # Sleep until the earliest head is due; a later arrival waits for it
                due = min(burst.ready for burst in heads.values())
                await ClockCycles(self.env.dut.clk, due - now)
                continue
            if self.r.full():
                await clock
                continue
            burst = self.rng.choice(ready)
            beat = self.r._transaction_obj()
            beat.rid = burst.arid
            beat.rdata = int.from_bytes(burst.data[burst.sent], "little")
            beat.rresp = burst.resp
            burst.sent += 1
            beat.rlast = int(burst.sent == burst.beats)
            self.read_beats += 1
            if self.env.recording:
                self.env.beats.append((now, self.index, burst.user, burst.address))
            self.r.send_nowait(beat)
            if burst.sent == burst.beats:
                self.reads.remove(burst)
            await clock

    # Writes

    async def _accept_writes(self):
        while True:
            request = await self.aw.recv()
            env = self.env
            awid = int(request.awid)
            address = int(request.awaddr)
            beats = int(request.awlen) + 1
            user = int(request.awuser)
            self.write_count += 1
            env.check_write(self.index, request, awid, address, beats, user)
            burst = WriteBurst(awid, address, beats, user, env.cycle)
            if env.injects_error(address, beats * BEAT):
                burst.resp = SLVERR
            first = address - address % BEAT
            for beat in range(beats):
                word = await self.w.recv()
                last = int(word.wlast)
                if last != (beat == beats - 1):
                    env.error(f"port {self.index}: wlast {last} on beat {beat} of {beats} "
                              f"at {address:#x}")
                strobe = pins.resolved(word.wstrb)
                if strobe is None:
                    env.error(f"port {self.index}: wstrb {word.wstrb} on beat {beat} at {address:#x}")
                    continue
                if not strobe:
                    continue
                data = self._strobed_bytes(word.wdata, strobe, address, beat)
                base = first + BEAT * beat
                for start, end in _strobe_runs(strobe):
                    if burst.resp == OKAY:
                        env.memory.write(base + start, data[start:end])
            burst.ready = max(env.cycle + self._latency(self.timing.write_latency)
                              + env.write_delay(address, beats * BEAT),
                              self.last_write_ready.get(awid, 0))
            self.last_write_ready[awid] = burst.ready
            self.writes.append(burst)
            self.write_waiting.set()

    def _strobed_bytes(self, wdata, strobe, address, beat):
        """Bytes of a W beat; an unknown bit is an error only in a strobed lane."""
        value = pins.resolved(wdata)
        if value is not None:
            return value.to_bytes(BEAT, "little")
        bits = str(wdata)
        value = int(bits.translate(_KNOWN_BITS), 2)
        unknown = int(bits.translate(_UNKNOWN_BITS), 2)
        lanes = int.from_bytes(bytes(0xFF if strobe >> lane & 1 else 0 for lane in range(BEAT)),
                               "little")
        if unknown & lanes:
            self.env.error(f"port {self.index}: strobed bits {unknown & lanes:#x} of beat {beat} "
                           f"of the write at {address:#x} are unknown")
        return value.to_bytes(BEAT, "little")

    async def _return_writes(self):
        clock = RisingEdge(self.env.dut.clk)
        while True:
            if not self.writes:
                self.write_waiting.clear()
                await self.write_waiting.wait()
                await clock
                continue
            now = self.env.cycle
            heads = {}
            for burst in self.writes:
                heads.setdefault(burst.awid, burst)
            ready = [burst for burst in heads.values() if burst.ready <= now]
            if not ready:
                due = min(burst.ready for burst in heads.values())
                await ClockCycles(self.env.dut.clk, due - now)
                continue
            if self.b.full():
                await clock
                continue
            burst = min(ready, key=lambda item: item.ready)
            response = self.b._transaction_obj()
            response.bid = burst.awid
            response.bresp = burst.resp
            self.b.send_nowait(response)
            self.writes.remove(burst)
            await clock
