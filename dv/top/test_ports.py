# Memory system at the top-level ports

from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from graphs import uniform_degree
from model import regs

from axi_port import Timing
from env import CONTEXT_REGION, CONTEXT_SPAN, Env, cycles_ns, parity
from layers import gcn_int8
from port_trace import (RequestTrace, WriteTrace, expected_spans, rate_excess, request_bank,
                        request_class)
from test_top import _quiesce_within

LAYER_CYCLES = 40_000
AGING_OFF = 0xFFFF
OUTPUT_BUFFER_BEATS = 1024
HIGH_REGION = 0x40_0000_0000 + 0x2000_0000
WRITE_WINDOW = 12_000
RATE_SPAN = 4_096


def token_bucket(rate, depth):
    return rate | depth << 16


def context_of(env, request):
    return env.streams.get(request.user)


def descents(classes, rank=(0, 1, 2, 3)):
    return sum(1 for before, after in zip(classes, classes[1:]) if rank[after] < rank[before])


# Port and bank remapping

# Requests accepted before a PORT_MASK write that may still leave on the old port
OLD_PORT_READS = 21
OLD_PORT_BURSTS = 5


def _port_of(address, mask):
    """The port that PORT_MASK selects for an address: the parity of addr[38:7] & mask."""
    return parity((address >> 7) & mask & 0xFFFFFFFF)


def _check_ports(env, trace, masks, span):
    """Requests whose port is not the one selected by any mask in force."""
    wrong = []
    for request in trace.requests:
        if not span[0] <= request.cycle < span[1]:
            continue
        if request.port not in {_port_of(request.address, mask) for mask in masks}:
            wrong.append(request)
    return wrong


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_port_and_bank_remap(dut):
    """PORT_MASK on address bits 7, 9 and 38 with two contexts on either side of bit 38, then 0."""
    env = Env(dut, seed=1121)
    await env.start()
    port_mask = (1 << 0) | (1 << 2) | (1 << 31)
    bank_masks = ((1 << 1) | (1 << 3), (1 << 4) | (1 << 30))
    await env.write_ok(regs.PORT_MASK, port_mask)
    await env.write_ok(regs.BANK_MASK0, bank_masks[0])
    await env.write_ok(regs.BANK_MASK1, bank_masks[1])
    env.port_mask = port_mask
    trace = RequestTrace(env)
    low = env.context(0, stream=0x600, qos=4, weight=1, region=CONTEXT_REGION)
    high = env.context(6, stream=0x606, qos=5, weight=1, region=HIGH_REGION)
    layers = [(low, gcn_int8(env, low, 200, 128, 100, 1121)),
              (high, gcn_int8(env, high, 200, 128, 100, 1122))]
    for context, _ in layers:
        await env.open(context)
    first = env.cycle
    for context, layer in layers:
        await env.post(context, [layer])
    for context, _ in layers:
        await env.wait_done(context, LAYER_CYCLES)
    for context, _ in layers:
        await env.check_context(context)
    wrong = _check_ports(env, trace, [port_mask], (first, env.cycle))

    # Count requests per port, context and bank
    counts = {}
    for request in trace.on_port(0, first) + trace.on_port(1, first):
        key = (request.port, request.user, request_bank(request.address, bank_masks))
        counts[key] = counts.get(key, 0) + 1
    for context, _ in layers:
        per_port = [sum(count for (port, user, _), count in counts.items()
                        if port == index and user == context.stream) for index in (0, 1)]
        per_bank = [sum(count for (_, user, bank), count in counts.items()
                        if bank == index and user == context.stream) for index in range(4)]
        env.log.info("context %d: requests per port %s, per bank %s", context.ctx, per_port,
                     per_bank)
        if min(per_port) == 0:
            env.error(f"context {context.ctx} used only one port under PORT_MASK {port_mask:#x}: "
                      f"{per_port}")

    # Set PORT_MASK to 0 in mid-layer, after which every request must use port 0
    more = [(low, gcn_int8(env, low, 200, 128, 100, 1123)),
            (high, gcn_int8(env, high, 200, 128, 100, 1124))]
    for context, layer in more:
        await env.post(context, [layer])
    await ClockCycles(dut.clk, 600)

    # Replace the environment's port check, which knows one mask, by the check of both below
    env.port_mask = None
    env._check_port = lambda port, address, kind: None
    written = env.cycle
    await env.write_ok(regs.PORT_MASK, 0)
    answered = env.cycle
    for context, _ in more:
        await env.wait_done(context, LAYER_CYCLES)
    for context, _ in more:
        await env.check_context(context)
    wrong += _check_ports(env, trace, [port_mask, 0], (written, answered + 2))
    late = _check_ports(env, trace, [0], (answered + 2, env.cycle))
    env.log.info("after PORT_MASK 0 (written at %d, answered at %d): %d requests on port 1, last "
                 "at %s", written, answered, len(late), late[-1].cycle if late else None)

    # Allow the requests accepted before the write, on the old mask's port and within its queues
    wrong += [request for request in late if _port_of(request.address, port_mask) != request.port]
    late_reads = [request for request in late if not request.write]
    late_bursts = [request for request in late if request.write]
    if len(late_reads) > OLD_PORT_READS or len(late_bursts) > OLD_PORT_BURSTS:
        env.error(f"{len(late_reads)} reads and {len(late_bursts)} bursts left on port 1 after "
                  f"PORT_MASK 0, more than {OLD_PORT_READS} and {OLD_PORT_BURSTS}")
    for request in wrong[:4]:
        env.error(f"{'write' if request.write else 'read'} at {request.address:#x} on port "
                  f"{request.port} at cycle {request.cycle}")
    env.finish()


# Token buckets

def _beats_of(trace, context, writes):
    return [(request.cycle, request.beats) for request in trace.requests
            if request.user == context.stream and request.write == writes]


def _rate_report(env, label, context, events, rate, depth, allowance=0):
    """Log the achieved rate and return a problem when a span exceeds the bound."""
    total = sum(beats for _, beats in events)
    span = events[-1][0] - events[0][0] + 1
    achieved = 16 * total / span
    excess, first, last = rate_excess(events, rate, depth + allowance)
    env.log.info("context %d %s: %d beats over %d cycles, %.2f beats per 16 cycles of %d "
                 "(%.1f%%), worst span %d..%d at %.1f beats from depth %d + allowance %d + rate",
                 context.ctx, label, total, span, achieved, rate, 100 * achieved / rate, first,
                 last, excess, depth, allowance)

    # Report the busiest span of RATE_SPAN cycles, where the context was surely backlogged
    busiest = 0
    tail = 0
    inside = 0
    for cycle, beats in events:
        inside += beats
        while events[tail][0] <= cycle - RATE_SPAN:
            inside -= events[tail][1]
            tail += 1
        busiest = max(busiest, inside)
    env.log.info("context %d %s: busiest %d cycles carry %d beats, %.1f%% of the rate", context.ctx,
                 label, RATE_SPAN, busiest, 100 * busiest / (rate * RATE_SPAN / 16))
    if excess > 0:
        return (f"context {context.ctx} {label}: {excess:.1f} beats above {depth} + {allowance} "
                f"+ {rate} * T / 16 in cycles {first}..{last}")
    return None


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_read_bucket(dut):
    """Two read-limited contexts next to an unlimited one: read beats at the ports within the bucket."""
    env = Env(dut, seed=1131)
    await env.start()
    for port in env.ports:
        port.set_timing(Timing(read_latency=(20, 120), write_latency=(10, 40)))
    trace = RequestTrace(env)
    fast = env.context(1, stream=0x701, qos=0, weight=2, sizes=(1 << 20, 2 << 20, 1 << 20, 1 << 20))
    slow = env.context(2, stream=0x702, qos=0, weight=2)
    free = env.context(3, stream=0x703, qos=0, weight=2)
    buckets = [(fast, 16, 512), (slow, 4, 128)]
    for context, rate, depth in buckets:
        context.rd_tb = token_bucket(rate, depth)
    layers = [
        (fast, gcn_int8(env, fast, 160, 500, 64, 1131, graph=uniform_degree(160, 4, 1131))),
        (slow, gcn_int8(env, slow, 100, 128, 64, 1132, graph=uniform_degree(100, 4, 1132))),
        (free, gcn_int8(env, free, 400, 128, 128, 1133, graph=uniform_degree(400, 8, 1133))),
    ]
    for context, _ in layers:
        await env.open(context)
    for context, layer in layers:
        await env.post(context, [layer])
    for context, _ in layers:
        await env.wait_done(context, LAYER_CYCLES)
    for context, _ in layers:
        await env.check_context(context)
    env.finish()
    problems = []
    for context, rate, depth in buckets:
        problem = _rate_report(env, "reads", context, _beats_of(trace, context, False), rate, depth)
        if problem:
            problems.append(problem)
    assert not problems, "; ".join(problems)


def _write_allowance(desc, quantum, weight, wu_cap):
    """Output beats that a write-limited context may still write after its level falls below zero.

    Writes are never held, and the context only stops dispatching. Rows already dispatched
    are at most the in-flight limit (max(WEIGHT * QUANTUM, 4096) plus two charges, or
    three charges), the rows of both aggregation-buffer halves and one output-buffer
    region. A charge is at least the combination estimate, so the in-flight charge bounds
    the vertices it holds.
    """
    per_group = -(-desc.flen_out // 64) * desc.flen_in
    largest = max(wu_cap * -(-desc.flen_in // 256), per_group)
    limit = max(weight * quantum, 4096)
    in_flight = max(limit + 2 * largest, 3 * largest)
    vertices = 32 * -(-in_flight // per_group) + 2 * min(1024, 131072 // (-(-desc.flen_in // 16) * 16))
    row_beats = desc.flen_out * desc.esize / 64
    region = OUTPUT_BUFFER_BEATS // 2 if 32 * row_beats <= OUTPUT_BUFFER_BEATS // 2 else OUTPUT_BUFFER_BEATS
    return int(vertices * row_beats) + 1 + region


@cocotb.test(timeout_time=cycles_ns(WRITE_WINDOW + 20_000), timeout_unit="ns")
async def test_write_bucket(dut):
    """A context writing 64-byte rows at close to a beat per cycle, held to 1 beat per 16 cycles.

    The layer would take about 262,000 cycles at the rate, so the writes are measured over a
    fixed window and the context is then aborted. Writes are not held, so the bound is
    depth + rate * T / 16 plus every row that can be dispatched before the level shows debt.
    """
    env = Env(dut, seed=1141)
    await env.start()
    wu_cap = 64
    await env.write_ok(regs.WU_CAP, wu_cap)
    trace = RequestTrace(env)
    limited = env.context(4, stream=0x804, qos=0, weight=1,
                          sizes=(1 << 20, 2 << 20, 1 << 20, 2 << 20))
    rate, depth = 1, 64
    limited.wr_tb = token_bucket(rate, depth)
    layer = gcn_int8(env, limited, 16384, 64, 64, 1141, graph=uniform_degree(16384, 1, 1141))
    await env.open(limited)
    await env.post(limited, [layer])
    start = env.cycle
    await ClockCycles(dut.clk, WRITE_WINDOW)
    end = env.cycle
    done = await env.read_ok(regs.ctx_reg(limited.ctx, regs.DONE_COUNT))
    assert done == 0, "the layer completed within the window; make it larger"
    await env.write_ok(regs.ctx_reg(limited.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    await _quiesce_within(env, limited)
    limited.expect_kill(regs.FAULT_ABORT, (0, 1), [(layer.x_out, layer.nv * layer.flen_out)])
    await env.check_context(limited)
    env.finish()

    # Check the window's writes and report the rate of its second half
    events = [event for event in _beats_of(trace, limited, True) if event[0] < end]
    assert events, "the context wrote nothing in the window"
    allowance = _write_allowance(layer, 1024, limited.weight, wu_cap)
    problem = _rate_report(env, "writes", limited, events, rate, depth, allowance)
    middle = (start + end) // 2
    late = sum(beats for cycle, beats in events if cycle >= middle)
    env.log.info("second half of the window: %d beats against %.0f at the rate (%.1f%%)", late,
                 rate * (end - middle) / 16, 100 * late / (rate * (end - middle) / 16))
    assert problem is None, problem


# Wide outputs and input geometry changes

@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_flen_out_1000(dut):
    """INT8 GCN layers of 128 and 64 to 1,000 on two contexts taking turns: bytes written once.

    WU_CAP and QUANTUM of 64 end intervals in mid-group, so rows of 1,000 bytes start
    and end inside beats of separate bursts.
    """
    env = Env(dut, seed=1151)
    await env.start()
    await env.write_ok(regs.WU_CAP, 64)
    await env.write_ok(regs.QUANTUM, 64)
    writes = WriteTrace(env)
    wide = env.context(6, stream=0x906, qos=1, weight=2)
    other = env.context(2, stream=0x902, qos=1, weight=1)
    layers = [(wide, gcn_int8(env, wide, 64, 128, 1000, 1151)),
              (other, gcn_int8(env, other, 48, 64, 1000, 1152))]
    for context, _ in layers:
        await env.open(context)
    for context, layer in layers:
        await env.post(context, [layer])
    problems = []
    for context, layer in layers:
        await env.wait_done(context, LAYER_CYCLES)
        await env.check_context(context)
        problems += writes.check_bytes(context, expected_spans(context, [layer]))
    partial = sum(1 for index in (0, 1) for strobe in writes.words[index]
                  if strobe not in (0, (1 << 64) - 1))
    env.log.info("%d partial write beats", partial)
    if not partial:
        problems.append("no partial write beat, though rows of 1,000 bytes end inside beats")
    env.finish()
    assert not problems, "; ".join(problems)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_flen_500_then_128(dut):
    """One context runs 500 to 128 and then 128 to 64 on the first layer's rows, beside flen 64."""
    env = Env(dut, seed=1161)
    await env.start()
    context = env.context(7, stream=0xA07, qos=0, weight=2)
    other = env.context(0, stream=0xA00, qos=0, weight=1)
    env.alias(context, regs.WIN_FEAT_IN, regs.WIN_FEAT_OUT)
    first = gcn_int8(env, context, 160, 500, 128, 1161)
    second = gcn_int8(env, context, 160, 128, 64, 1162).copy(x_in=first.x_out)
    bystander = gcn_int8(env, other, 200, 64, 64, 1163)
    await env.open(context)
    await env.open(other)
    await env.post(context, [first, second])
    await env.post(other, [bystander])
    await env.wait_done(context, 2 * LAYER_CYCLES)
    await env.wait_done(other, LAYER_CYCLES)
    await env.check_context(context)
    await env.check_context(other)
    env.finish()


# Batches after a full queue

EPISODE_STALL = 400
PULSE_COUNT = 32
PULSE_GAP = 16
EPISODE_WATCH = 400
EPISODE_REST = 500
EPISODE_COUNT = 6
EPISODE_CYCLES = 40_000
READ_CLASSES = {0, 1, 2}
CLASS_RANK = (0, 1, 2, 3)
STEADY = 2
AGING_SHORT = 8
BANK_MASKS = (1 << 5, 1 << 6)
SPLIT_PORT_MASK = 1 << 13
OPEN_WATCH = 300
ORDER_EPISODES = 8
FULL_CLASSES = {1, 2}
SHARE = 4
SET_ASIDE_READS = 3
SET_ASIDE_BURSTS = 2
BATCH_READS = 20
NEEDED = {0: 1, 1: SHARE, 2: SHARE}
HOLD_BURSTS = 7
HOLD_READS = 4
QUIET_WATCH = 400
MIN_RELEASES = 3
WRITER_SIZES = (1 << 20, 1 << 20, 2 << 20, 1 << 20)


@dataclass
class Episode:
    stall: int
    release: int
    end: int
    aging: int = AGING_OFF
    gap: int = PULSE_GAP


class PortGate:
    """Pause pattern of AR and AW of port 0: a long stall, then one open cycle per pulse."""

    def __init__(self, env, writes_held=True):
        self.env = env
        self.episodes = []
        self.writes_held = writes_held
        self.requiet = []

    def paused(self, cycle):
        for episode in self.episodes[-2:]:
            if episode.stall <= cycle < episode.release:
                return True
            if episode.release <= cycle < episode.end:
                return (cycle - episode.release) % (episode.gap + 1) != 0
        return False

    def pauses(self):
        while True:
            yield self.paused(self.env.cycle)

    def attach(self, port):
        self.env.watch_stalls()
        port.ar.set_pause_generator(self.pauses())
        if self.writes_held:
            port.aw.set_pause_generator(self.pauses())


def classes_seen(env, trace, port, first, end, writes=True):
    return [request_class(context_of(env, request), request)
            for request in trace.on_port(port, first, end) if writes or not request.write]


def episode_takes(env, trace, episode):
    """Port 0 requests taken from the release to the end of the pulses, with class and offered flag."""
    taken = trace.on_port(0, episode.release, episode.end)
    offered = {(request.write, request.address) for request in trace.waiting_at(0, episode.release)}
    return [(request, request_class(context_of(env, request), request),
             (request.write, request.address) in offered and request.cycle <= episode.release + 2)
            for request in taken]


def describe_takes(takes, release, masks):
    """Class, bank and cycle after the release of each take; o marks a request offered in the stall."""
    return " ".join(f"{'o' if offered else ''}{'w' if request.write else ''}{cls}"
                    f"b{request_bank(request.address, masks)}@{request.cycle - release}"
                    for request, cls, offered in takes)


async def run_episodes(env, trace, gate, count, wanted, masks, aging_of=None, open_release=False):
    """Stall port 0 whenever its recent requests carried wanted classes, then release it in pulses.

    aging_of maps an episode index to the AGING value written before its stall. With
    open_release the port is opened for good at the release, and the episode's takes are
    watched for OPEN_WATCH cycles.
    """
    while len(gate.episodes) < count:
        await ClockCycles(env.dut.clk, 32)
        now = env.cycle
        recent = classes_seen(env, trace, 0, now - EPISODE_WATCH, now)
        if len(wanted & set(recent)) < len(wanted):
            continue
        aging = AGING_OFF if aging_of is None else aging_of(len(gate.episodes))
        if aging_of is not None:
            await env.write_ok(regs.AGING, aging)
        now = env.cycle
        stall = now + 2
        release = stall + EPISODE_STALL
        if open_release:
            episode = Episode(stall, release, release + OPEN_WATCH, aging, gap=0)
        else:
            episode = Episode(stall, release, release + PULSE_COUNT * (PULSE_GAP + 1), aging)
        gate.episodes.append(episode)
        await ClockCycles(env.dut.clk, episode.end - now + 2)
        before = classes_seen(env, trace, 0, stall - EPISODE_WATCH, stall)
        env.log.info("episode %d, AGING %d: stalled port 0 at cycle %d, released at %d, "
                     "requests of each class before the stall %s: %s", len(gate.episodes), aging,
                     stall, release, [before.count(cls) for cls in range(len(CLASS_RANK))],
                     describe_takes(episode_takes(env, trace, episode), release, masks))
        await ClockCycles(env.dut.clk, EPISODE_REST)


def rank_runs(classes, rank):
    """Split classes into maximal runs whose rank never falls."""
    runs = []
    for cls in classes:
        if runs and rank[cls] >= rank[runs[-1][-1]]:
            runs[-1].append(cls)
        else:
            runs.append([cls])
    return runs


def set_aside(takes):
    """Split an episode's takes into those set aside at the release and the rest.

    The read and the burst offered in the stall, the next SET_ASIDE_READS reads taken on AR
    and the next SET_ASIDE_BURSTS bursts taken on AW were chosen before the release or are
    the first of the batch in progress, and they leave in any order.
    """
    aside = []
    rest = []
    reads = 0
    bursts = 0
    for take in takes:
        request, _, offered = take
        if offered:
            aside.append(take)
        elif not request.write and reads < SET_ASIDE_READS:
            reads += 1
            aside.append(take)
        elif request.write and bursts < SET_ASIDE_BURSTS:
            bursts += 1
            aside.append(take)
        else:
            rest.append(take)
    return aside, rest


def pending_reads(env, trace, episode, wanted):
    """The reads of an episode past those set aside, and which of them were pending at the release.

    A class of wanted counts as pending when it was read at least STEADY times in the
    EPISODE_WATCH cycles before the stall, so its requesters were busy and filled their
    entries of port 0 in the stall, and when its NEEDED-th read past those set aside comes
    within two batches of BATCH_READS reads. The layouts keep every such requester's reads
    on port 0 and free of data from port 0. Classes 1 and 2 have one requester each, whose
    SHARE entries were then all pending, and class 0 has three, of which one at least had a
    read pending. Returns (reads set aside, reads past them as (request, class), pending
    classes, positions of the reads known to have been pending), or None when a read lies
    outside every window.
    """
    aside, rest = set_aside(episode_takes(env, trace, episode))
    ahead = [(request, cls) for request, cls, _ in aside if not request.write]
    reads = [(request, cls) for request, cls, _ in rest if not request.write]
    if None in [cls for _, cls in ahead + reads]:
        return None
    classes = [cls for _, cls in reads]
    before = classes_seen(env, trace, 0, episode.stall - EPISODE_WATCH, episode.stall, writes=False)
    reach = classes[:2 * BATCH_READS]
    pending = {cls for cls in wanted
               if before.count(cls) >= STEADY and reach.count(cls) >= NEEDED[cls]}
    known = sorted(position for cls in pending
                   for position in [index for index, other in enumerate(classes)
                                    if other == cls][:NEEDED[cls]])
    return ahead, reads, pending, known


def two_batch_problems(env, trace, episode, wanted, rank=CLASS_RANK):
    """Check that the reads pending at a release leave in the two batches after those set aside.

    The reads known to have been pending (see pending_reads) leave in the rest of the batch
    in progress or in the next batch, each in class order, so the reads up to the last of
    them step down in class at most once. Returns (problems, pending classes, classes of
    the reads set aside, classes of the reads checked).
    """
    found = pending_reads(env, trace, episode, wanted)
    if found is None:
        return [f"release at cycle {episode.release}: a read outside every window"], set(), [], []
    ahead, reads, pending, known = found
    ahead = [cls for _, cls in ahead]
    if not pending:
        return [], pending, ahead, []
    checked = [cls for _, cls in reads[:known[-1] + 1]]
    problems = []
    if descents(checked, rank) > 1:
        problems.append(f"release at cycle {episode.release}: reads of classes {sorted(pending)} "
                        f"pending, but {ahead} set aside then {rank_runs(checked, rank)} step "
                        f"down {descents(checked, rank)} times before the last of them")
    return problems, pending, ahead, checked


def held_problems(env, trace, episode, rank=CLASS_RANK):
    """The reads set aside and the first two runs hold at least as many reads as each later run.

    A stall of EPISODE_STALL cycles lets every requester queue at least as much as a pulse
    gap does, so the batch of everything pending after the stall is never smaller than a
    batch formed in the pulses.
    """
    aside, rest = set_aside(episode_takes(env, trace, episode))
    ahead = [cls for request, cls, _ in aside if not request.write]
    runs = rank_runs([cls for request, cls, _ in rest if not request.write], rank)
    later = [len(run) for run in runs[2:-1]]
    held = len(ahead) + sum(len(run) for run in runs[:2])
    if later and held < min(later):
        return [f"the release at cycle {episode.release} issued {held} reads before its third "
                f"run, fewer than the {min(later)} of every later batch: {ahead} then {runs}"]
    return []


def rotation_problems(env, trace, episode, masks, wanted, rank=CLASS_RANK):
    """Check the banks of the reads of the two batches that follow a release.

    The rotation pointer moves with every read taken on AR of port 0, of whatever class,
    batch or age. A read chosen by class order that goes to bank b + k after a read in
    bank b skipped banks b + 1 .. b + k - 1, so no read of its class in those banks was
    left in its batch. Batch sizes are not known at the ports, so a miss is flagged only
    against reads known to share the batch. The reads past those set aside form the rest
    of the batch in progress and then the next batch, each in class order, up to the last
    read known to have been pending (see pending_reads). A fall in class before that read
    therefore splits them into the two batches, and every read before the fall, or from
    the fall to that last read, has its batch known. A second fall there would break the
    batch rule, which two_batch_problems reports, and ends the second batch here. The first
    read after the fall takes its pointer from the batch before. Returns (problems, reads checked against a later
    read of their batch, those of them first in the second batch).
    """
    found = pending_reads(env, trace, episode, wanted)
    if found is None or not found[0] or not found[3]:
        return [], 0, 0
    ahead, reads, _, known = found
    classes = [cls for _, cls in reads]
    last = known[-1]
    falls = [index for index in range(1, last + 1) if rank[classes[index]] < rank[classes[index - 1]]]
    if not falls:
        return [], 0, 0
    first = falls[0]
    last = falls[1] - 1 if len(falls) > 1 else last
    banks = [request_bank(request.address, masks) for request, _ in reads]
    before = request_bank(ahead[-1][0].address, masks)
    problems = []
    checked = 0
    starts = 0
    for index in range(last + 1):
        request, cls = reads[index]
        end = first if index < first else last + 1
        skipped = {(before + step) % 4 for step in range(1, (banks[index] - before - 1) % 4 + 1)}
        later = [position for position in range(index + 1, end) if classes[position] == cls]
        if later:
            checked += 1
            starts += index == first
            witness = next((position for position in later if banks[position] in skipped), None)
            if witness is not None:
                other = reads[witness][0]
                problems.append(f"class {cls} read at {request.address:#x} (cycle {request.cycle}) "
                                f"went to bank {banks[index]} after bank {before}, while the read "
                                f"at {other.address:#x} (cycle {other.cycle}) in bank "
                                f"{banks[witness]} was in the same batch")
        before = banks[index]
    return problems, checked, starts


async def _watch_quiet(env, gate, context):
    """Poll STATUS of a quiesced context, which takes no new work, for QUIET_WATCH cycles."""
    start = env.cycle
    address = regs.ctx_reg(context.ctx, regs.STATUS)
    while env.cycle < start + QUIET_WATCH:
        status = await env.read_ok(address)
        if not status & regs.STATUS_QUIESCED:
            gate.requiet.append(f"context {context.ctx} showed quiesced after its abort, and "
                                f"STATUS read {status:#x} {env.cycle - start} cycles later")
            return


async def _full_queue_run(dut, seed, masks, wanted, writer, aging_of=None, split=False,
                          other_sizes=(1 << 20,) * 4, more=(), count=EPISODE_COUNT,
                          open_release=False, writes_held=True, other_region=None,
                          edges_on_port_1=False, watch_quiet=False):
    """A feature-heavy layer beside a writer layer, with port 0 stalled in episodes.

    writer(env, context, seed) places the second context's layer, and more holds
    (writer, window sizes) of further contexts from context 3 on, and other_region moves the
    second context's windows. Without writes_held only AR of port 0 is stalled. With split,
    PORT_MASK selects the port by address bit 20 alone. The feature-heavy context is laid out so
    that its rowidx and coefficients go to port 1 and its ring, colptr, self coefficients
    and input rows to port 0, and the weights of the other context lie wholly on port 0.
    Edges then keep arriving while port 0 is stalled, so row reads can fill their share
    of port 0, and the weight stream does not depend on any read of port 0. With
    edges_on_port_1 the colptr and self coefficients go to port 1 as well, so the planner
    does not wait for port 0 either. With watch_quiet every aborted context must keep
    showing quiesced for QUIET_WATCH cycles, and gate.requiet lists those that did not.
    """
    env = Env(dut, seed=seed)
    await env.start()
    await env.write_ok(regs.AGING, AGING_OFF)
    await env.write_ok(regs.WU_CAP, 64)
    await env.write_ok(regs.BANK_MASK0, masks[0])
    await env.write_ok(regs.BANK_MASK1, masks[1])
    if split:
        await env.write_ok(regs.PORT_MASK, SPLIT_PORT_MASK)
        env.port_mask = SPLIT_PORT_MASK
    trace = RequestTrace(env)

    # Align the graph arrays to 512 KB and put the input rows at 0x224000, below bit 20
    sizes = (0x220000, 1 << 20, 1 << 20, 1 << 20) if split else (1 << 20,) * 4
    gather = env.context(1, stream=0x571, qos=1, weight=2, sizes=sizes)
    other = env.context(2, stream=0x572, qos=2, weight=2, sizes=other_sizes, region=other_region)
    # A split run keeps a context of long combination to one half while the other is open, so
    # its weight reads flow in fewer spans and its episodes take longer to gather
    nv = 2000 if split else 1200
    align = 0x80000 if split else None

    # Start the graph arrays at 1 MB, 256 KB apart, so all four lie above bit 20
    if edges_on_port_1:
        env.alloc(gather, regs.WIN_GRAPH, EDGE_START - gather.windows[regs.WIN_GRAPH].used)
        align = EDGE_ALIGN
    layers = [
        (gather, gcn_int8(env, gather, nv, 128, 64, seed, graph=uniform_degree(nv, 8, seed),
                          graph_align=align)),
        (other, writer(env, other, seed + 1)),
    ]
    for index, (build, window_sizes) in enumerate(more):
        extra = env.context(3 + index, stream=0x573 + index, qos=3 + index, weight=2,
                            sizes=window_sizes)
        layers.append((extra, build(env, extra, seed + 2 + index)))
    for context, _ in layers:
        await env.open(context)
    gate = PortGate(env, writes_held)
    gate.attach(env.ports[0])
    episodes = cocotb.start_soon(run_episodes(env, trace, gate, count, wanted, masks, aging_of,
                                              open_release))
    for context, layer in layers:
        await env.post(context, [layer])
    limit = 2 * EPISODE_CYCLES if split else EPISODE_CYCLES
    deadline = env.cycle + limit
    while not episodes.done():
        assert env.cycle < deadline, (f"watchdog: {len(gate.episodes)} of {count} "
                                      f"episodes after {limit} cycles")
        await ClockCycles(dut.clk, 256)

    # Abort both layers, which are sized to outlast the episodes
    for context, layer in layers:
        done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
        assert done == 0, f"context {context.ctx} completed its layer before the last episode"
        await env.write_ok(regs.ctx_reg(context.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
        await _quiesce_within(env, context)
        if watch_quiet:
            await _watch_quiet(env, gate, context)
        context.expect_kill(regs.FAULT_ABORT, (0, 1),
                            [(layer.x_out, layer.nv * layer.flen_out * layer.esize)])
        await env.check_context(context)
    env.finish()
    return env, trace, gate


def streamed_weights(env, context, seed):
    """300 to 1,024: 300 KB of weights, more than a weight-buffer half, read again for every group."""
    return gcn_int8(env, context, 256, 300, 1024, seed)


def steady_writes(env, context, seed):
    """64 to 256 on 2,048 vertices: every group of 32 rows writes 128 beats after 256 cycles."""
    return gcn_int8(env, context, 2048, 64, 256, seed)


@cocotb.test(timeout_time=cycles_ns(5 * EPISODE_CYCLES), timeout_unit="ns")
async def test_class_order_full_queue(dut):
    """Edge, feature and weight reads pending together at port 0 leave batch by batch in class order.

    Port 0 is stalled for EPISODE_STALL cycles whenever its recent reads carried all three
    read classes, then opened for one cycle every PULSE_GAP + 1 cycles. Banks are taken
    from address bits 12 and 13, so a sequential stream stays in one bank for 4 KB and
    the bank check sees reads of one class arrive in clumps.
    """
    env, trace, gate = await _full_queue_run(dut, 1171, BANK_MASKS, READ_CLASSES,
                                              streamed_weights, split=True, count=10)
    problems = []
    full = 0
    reads = 0
    for episode in gate.episodes:
        order, pending, _, _ = two_batch_problems(env, trace, episode, READ_CLASSES)
        banks, checked, _ = rotation_problems(env, trace, episode, BANK_MASKS, READ_CLASSES)
        problems += order + held_problems(env, trace, episode) + banks
        full += pending == READ_CLASSES
        reads += checked
    env.log.info("%d episodes, %d with all three read classes pending; %d reads checked for "
                 "banks against a later read of their batch", len(gate.episodes), full, reads)
    for problem in problems:
        env.log.info("order: %s", problem)
    assert full >= 3, f"only {full} episodes had all three read classes pending, 3 needed"
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test(timeout_time=cycles_ns(3 * EPISODE_CYCLES), timeout_unit="ns")
async def test_aging_reads_before_writes(dut):
    """With AGING below the pulse gap, no write leaves port 0 while aged reads remain.

    After a stall longer than AGING every pending request is aged, and during the pulses
    every read that a requester adds ages before the next pulse. Aged reads go before
    aged writes for every request past those set aside at the release, so no such write
    may be taken at a pulse that lies between reads taken at the pulse before it and at
    the two after it, which shows that reads were pending.
    Episodes alternate between AGING_SHORT and AGING off, and the episodes with AGING
    off must take writes in their pulses, which shows that writes were pending. The
    layout of the split run keeps edges on port 1, so row reads do not wait for port 0,
    and a weights window of 2 MB puts the writer's output rows on port 0.
    """
    env, trace, gate = await _full_queue_run(
        dut, 1201, (2, 4), {1, 3}, steady_writes,
        aging_of=lambda index: AGING_SHORT if index % 2 else AGING_OFF, split=True,
        other_sizes=(1 << 20, 1 << 20, 2 << 20, 1 << 20))
    problems = []
    batch_writes = 0
    short = 0
    for episode in gate.episodes:
        takes = episode_takes(env, trace, episode)
        _, rest = set_aside(takes)
        reads = [request.cycle for request, _, _ in takes if not request.write]
        writes = [request for request, _, _ in rest if request.write]
        if episode.aging == AGING_OFF:
            batch_writes += len(writes)
            continue
        short += 1
        pulses = sorted({request.cycle for request, _, _ in takes})
        read_pulses = set(reads)
        for write in writes:
            position = pulses.index(write.cycle)
            around = pulses[max(0, position - 1):position + 3]
            steady = len(around) == 4 and around[-1] - around[0] <= 3 * (PULSE_GAP + 1) + 2
            if steady and all(cycle in read_pulses for cycle in around if cycle != write.cycle):
                problems.append(f"write at {write.address:#x} taken at cycle {write.cycle}, "
                                f"{write.cycle - episode.release} after the release with AGING "
                                f"{episode.aging}, among reads taken at cycles {around}")
    env.log.info("%d episodes with AGING %d; writes taken in the pulses of episodes with AGING "
                 "off: %d", short, AGING_SHORT, batch_writes)
    for problem in problems:
        env.log.info("aging: %s", problem)
    assert short >= 2, f"only {short} episodes with AGING {AGING_SHORT}"
    assert batch_writes, "no write was taken in the pulses with AGING off, so none was pending"
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test(timeout_time=cycles_ns(3 * EPISODE_CYCLES), timeout_unit="ns")
async def test_class_order_after_stall(dut):
    """After each long stall of port 0 the requests it held leave in class order, batch by batch.

    Port 0 is stalled on AR and AW for EPISODE_STALL cycles whenever its recent requests
    carried feature and weight reads, and is then opened for good. One
    context reads edges on port 1 and features on port 0, one streams weights and one
    writes 256-byte rows, both on port 0, so none of them waits for port 0 data to queue
    its next request. Aging is set out of reach.
    """
    env, trace, gate = await _full_queue_run(
        dut, 1101, BANK_MASKS, FULL_CLASSES, streamed_weights, split=True,
        more=[(steady_writes, WRITER_SIZES)], count=ORDER_EPISODES, open_release=True)
    problems = []
    carried = {}
    for episode in gate.episodes:
        order, pending, ahead, checked = two_batch_problems(env, trace, episode, FULL_CLASSES)
        problems += order
        if pending:
            classes = len(set(checked))
            carried[classes] = carried.get(classes, 0) + 1
        env.log.info("release at %d: pending classes %s, reads set aside %s, checked %s",
                     episode.release, sorted(pending), ahead, checked)
    checked = sum(carried.values())
    several = sum(count for classes, count in carried.items() if classes >= 3)
    env.log.info("%d of %d releases checked; %s", checked, len(gate.episodes),
                 ", ".join(f"{count} carried {classes} read classes"
                           for classes, count in sorted(carried.items())))
    for problem in problems:
        env.log.info("order: %s", problem)
    assert several >= MIN_RELEASES, (f"only {several} releases carried three read classes, "
                                      f"{MIN_RELEASES} needed ({carried})")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# Bank rotation across batches and a read held beside a write

SWAPPED_BANKS = (1 << 1, 1 << 0)
EDGES_ON_PORT_1 = CONTEXT_REGION + 2 * CONTEXT_SPAN + (1 << 20)
EDGE_START = 1 << 20
EDGE_ALIGN = 0x40000
EDGES_ON_PORT_1_SIZES = (1 << 20, 0x1F8000, 1 << 20, 1 << 20)
ROTATION_EPISODES = 10
MIN_ROTATION_READS = 20
MIN_BATCH_STARTS = 3


@cocotb.test(timeout_time=cycles_ns(5 * EPISODE_CYCLES), timeout_unit="ns")
async def test_bank_rotation_across_batches(dut):
    """The rotation over banks runs on from one batch to the next and from one class to the next.

    Bank bit 0 is address bit 8 and bank bit 1 is address bit 7, so a stream of 128-byte
    reads arrives in banks 0, 2, 1, 3 and the rotation must reorder it. Port 0 is stalled
    whenever feature and weight reads flow and then released one request in every
    PULSE_GAP + 1 cycles. Every graph array of both contexts lies on port 1 (the weight
    context's windows start 1 MB into its region and its weights, 4 MB in, lie on port 0),
    so no requester waits for data from port 0. In the two batches after each
    release every read is checked against the later reads of its batch, and the first
    read of the second batch takes its pointer from the first. The reads pending at each
    release must leave in those two batches, as in test_class_order_full_queue, and each
    aborted context must still show quiesced after both aborts. At least
    MIN_ROTATION_READS reads must be checked, MIN_BATCH_STARTS of them first in a batch.
    """
    env, trace, gate = await _full_queue_run(
        dut, 1221, SWAPPED_BANKS, FULL_CLASSES, streamed_weights, split=True, count=ROTATION_EPISODES,
        other_region=EDGES_ON_PORT_1, other_sizes=EDGES_ON_PORT_1_SIZES, edges_on_port_1=True,
        watch_quiet=True)
    problems = []
    reads = 0
    starts = 0
    for episode in gate.episodes:
        banks, checked, started = rotation_problems(env, trace, episode, SWAPPED_BANKS,
                                                    READ_CLASSES)
        order, _, _, _ = two_batch_problems(env, trace, episode, READ_CLASSES)
        problems += order + banks
        reads += checked
        starts += started
    env.log.info("%d episodes: %d reads checked for banks against a later read of their batch, "
                 "%d of them first in the batch", len(gate.episodes), reads, starts)
    problems += gate.requiet
    for problem in problems:
        env.log.info("rotation, order or status: %s", problem)
    assert reads >= MIN_ROTATION_READS, (f"only {reads} reads checked for banks, "
                                         f"{MIN_ROTATION_READS} needed")
    assert starts >= MIN_BATCH_STARTS, (f"only {starts} reads first in a batch checked for "
                                        f"banks, {MIN_BATCH_STARTS} needed")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test(timeout_time=cycles_ns(3 * EPISODE_CYCLES), timeout_unit="ns")
async def test_read_held_beside_write(dut):
    """A read held on AR stops the writes that port 0 would choose after the reads behind it.

    Only AR of port 0 is stalled, for EPISODE_STALL cycles whenever feature reads and
    writes flow, while AW stays open and a writer keeps 256-byte rows coming to port 0.
    When HOLD_READS reads leave AR in HOLD_READS cycles from the first read after the
    release, the port had chosen a read it could not hand on, so it had stopped and chose
    no write after it. AW can then have taken at most HOLD_BURSTS bursts in the stall: the burst
    offered, the one behind it, one chosen and not yet taken, and the 4 bursts of the
    batch in progress.
    """
    env, trace, gate = await _full_queue_run(
        dut, 1231, BANK_MASKS, {1, 3}, steady_writes, split=True, other_sizes=WRITER_SIZES,
        count=ORDER_EPISODES, open_release=True, writes_held=False)
    problems = []
    stopped = 0
    written = 0
    for episode in gate.episodes:
        taken = [request for request in trace.on_port(0, episode.release, episode.end)
                 if not request.write]
        first = taken[0].cycle if taken else episode.release
        reads = [request for request in taken if request.cycle < first + HOLD_READS]
        held = [request for request in trace.on_port(0, episode.stall, episode.release)
                if request.write]
        after = [request for request in trace.on_port(0, episode.release, episode.end)
                 if request.write]
        env.log.info("AR held %d..%d: %d bursts taken on AW in the hold at cycles %s, %d reads "
                     "in the first %d cycles after it, %d bursts after it", episode.stall,
                     episode.release, len(held), [request.cycle - episode.stall for request in held],
                     len(reads), HOLD_READS, len(after))
        if len(reads) < HOLD_READS:
            continue
        stopped += 1
        written += bool(after)
        if len(held) > HOLD_BURSTS:
            problems.append(f"AR held from cycle {episode.stall} to {episode.release} with a read "
                            f"chosen behind it, yet AW took {len(held)} bursts, the last "
                            f"{held[-1].cycle - episode.stall} cycles into the hold")
    env.log.info("%d of %d holds stopped the port on a read, %d of those with bursts after the "
                 "release", stopped, len(gate.episodes), written)
    for problem in problems:
        env.log.info("held: %s", problem)
    assert written >= MIN_RELEASES, (f"only {written} holds stopped the port on a read with "
                                     f"writes waiting, {MIN_RELEASES} needed")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# Reset under port traffic

RESET_SCHED = 3 | 5 << 8


async def first_cycle_write(env, address, value):
    """Release reset with a register write already offered; return (edge taken, bresp).

    Edge 1 is the first rising edge that samples rst_n high. The address and data must
    both be taken by edge 2, as for a read.
    """
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_axil_awaddr.value = address
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    taken = {"aw": None, "w": None}
    response = None
    for edge in range(1, 40):
        await ReadOnly()
        ready = {kind: int(getattr(dut, f"s_axil_{kind}ready").value) == 1 for kind in taken}
        if int(dut.s_axil_bvalid.value):
            response = int(dut.s_axil_bresp.value)
        await RisingEdge(dut.clk)
        for kind in taken:
            if taken[kind] is None and ready[kind]:
                taken[kind] = edge
        await FallingEdge(dut.clk)
        for kind in taken:
            if taken[kind] is not None:
                getattr(dut, f"s_axil_{kind}valid").value = 0
        if response is not None:
            break
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_bready.value = 0

    # Drop the response that the register master's own B sink also took
    await RisingEdge(dut.clk)
    env.axil.write_if.b_channel.clear()
    return taken, response


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_reset_then_first_cycle_write(dut):
    """Reset of block and memory with reads and write bursts in flight, a register write offered
    as reset ends, then a layer at once on another context."""
    env = Env(dut, seed=1181)
    await env.start()
    trace = RequestTrace(env)
    busy = env.context(3, stream=0x583, qos=2, weight=2)
    writer = env.context(4, stream=0x584, qos=1, weight=2)
    fresh = env.context(5, stream=0x585, qos=5, weight=3)
    for port in env.ports:
        port.set_timing(Timing(read_latency=(150, 250), write_latency=(150, 250)))
    for context in (busy, writer):
        await env.open(context)
    await env.post(busy, [gcn_int8(env, busy, 1200, 128, 64, 1181,
                                   graph=uniform_degree(1200, 8, 1181))])
    await env.post(writer, [steady_writes(env, writer, 1182)])

    # Wait for reads and write bursts outstanding at the ports
    deadline = env.cycle + LAYER_CYCLES
    while env.cycle < deadline:
        await ClockCycles(dut.clk, 4)
        reads = sum(len(port.reads) for port in env.ports)
        writes = sum(len(port.writes) for port in env.ports)
        if reads >= 8 and writes >= 2:
            break
    reads = sum(len(port.reads) for port in env.ports)
    writes = sum(len(port.writes) for port in env.ports)
    env.log.info("resetting at cycle %d with %d reads and %d write bursts outstanding", env.cycle,
                 reads, writes)
    assert reads >= 8 and writes >= 2, (f"only {reads} reads and {writes} write bursts outstanding "
                                        f"when the reset was due")

    # Reset block and memory, then offer a write of a config register as rst_n rises
    await FallingEdge(dut.clk)
    env.dut.rst_n.value = 0
    await env.hold_reset(8)
    reset_end = env.cycle
    address = regs.ctx_reg(fresh.ctx, regs.SCHED)
    taken, response = await first_cycle_write(env, address, RESET_SCHED)
    env.log.info("first-cycle write taken at edges %s, response %s", taken, response)
    for port in env.ports:
        port.start(cocotb.start_soon)
    for port in env.ports:
        port.set_timing(Timing())
    for context in (busy, writer, fresh):
        context.tail = 0
        context.expected_done = 0
        context.expected_fault = regs.FAULT_NONE
    problems = []
    late = [kind for kind, edge in taken.items() if edge is None or edge > 2]
    if late:
        problems.append(f"first-cycle write: {' and '.join(late)} taken at edges {taken}, "
                        f"not by edge 2")
    if response != 0:
        problems.append(f"first-cycle write answered {response}, expected OKAY")
    value = await env.read_ok(address)
    if value != RESET_SCHED:
        problems.append(f"SCHED of context {fresh.ctx} reads {value:#x} after the first-cycle "
                        f"write of {RESET_SCHED:#x}")

    # Run a layer on the other context at once, and check the killed one stays silent
    layer = gcn_int8(env, fresh, 200, 128, 64, 1182)
    await env.open(fresh)
    await env.post(fresh, [layer])
    await env.wait_done(fresh, LAYER_CYCLES)
    await env.check_context(fresh)
    stale = [request for request in trace.requests
             if request.cycle >= reset_end and request.user in (busy.stream, writer.stream)]
    if stale:
        problems.append(f"{len(stale)} requests of the contexts reset in mid-layer, first "
                        f"{'write' if stale[0].write else 'read'} at {stale[0].address:#x} in "
                        f"cycle {stale[0].cycle}")
    for context in (busy, writer):
        status = await env.read_ok(regs.ctx_reg(context.ctx, regs.STATUS))
        if status != regs.CONTEXT_REGS[regs.STATUS][1]:
            problems.append(f"STATUS of context {context.ctx}, reset in mid-layer, reads {status:#x}")
    env.finish()
    assert not problems, "; ".join(problems)


# A read-throttled context beside an unlimited one

THROTTLE_RATE = 1
THROTTLE_DEPTH = 128
SLOWDOWN_LIMIT = 2.2
SHARED_WAIT = 3.0
SOLO_LIMIT = 60_000


async def _timed_layers(env, context, descs, limit):
    """Post descs on context and return the cycles until all of them complete, or None."""
    start = env.cycle
    await env.post(context, descs)
    try:
        await env.wait_done(context, limit)
    except AssertionError as error:
        env.log.info("context %d not done after %d cycles: %s", context.ctx, limit, error)
        return None
    return env.cycle - start


async def _time_alone(env, context, descs):
    """Time the unlimited context's layers alone, which must finish within SOLO_LIMIT cycles."""
    cycles = await _timed_layers(env, context, descs, SOLO_LIMIT)
    assert cycles is not None, f"the unlimited context alone took over {SOLO_LIMIT} cycles"
    env.log.info("unlimited context alone: %d cycles", cycles)
    return cycles


async def _wait_first_read(env, trace, context, window, since, limit):
    """Wait until context has read from one of its windows at a port since a cycle, or limit passes."""
    area = context.windows[window]
    deadline = env.cycle + limit
    while env.cycle < deadline:
        await ClockCycles(env.dut.clk, 64)
        if any(request.user == context.stream and area.base <= request.address < area.end()
               for request in trace.requests if request.cycle >= since):
            return env.cycle
    return None


async def _abort_backlogged(env, context, layer):
    """Abort a layer that would take far longer at its rate, and check the context after it."""
    await env.write_ok(regs.ctx_reg(context.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    await _quiesce_within(env, context)
    context.expect_kill(regs.FAULT_ABORT, (0, 1), [(layer.x_out, layer.nv * layer.flen_out)])
    await env.check_context(context)


@cocotb.test(timeout_time=cycles_ns(6 * SOLO_LIMIT), timeout_unit="ns")
async def test_throttled_reads_beside_unlimited(dut):
    """An unlimited context's 500 to 128 layer within 2.2 times its solo time while a context
    read-limited to 1 beat per 16 cycles loads its own 500 to 128 weights.

    The specification bounds no context's layer time beside another, so the limit is the
    victim target of the requirements. The unlimited layer fetches a descriptor and 64 KB
    of weights, the reads that the limited context's held ring and weight reads could block.
    """
    env = Env(dut, seed=1191)
    await env.start()
    trace = RequestTrace(env)
    victim = env.context(1, stream=0x591, qos=0, weight=2, sizes=(1 << 20, 1 << 20, 1 << 20, 1 << 20))
    throttled = env.context(2, stream=0x592, qos=0, weight=2,
                            sizes=(1 << 20, 2 << 20, 1 << 20, 1 << 20))
    throttled.rd_tb = token_bucket(THROTTLE_RATE, THROTTLE_DEPTH)
    graph = uniform_degree(96, 8, 1191)
    solo = [gcn_int8(env, victim, 96, 500, 128, 1191, graph=graph)]
    again = [gcn_int8(env, victim, 96, 500, 128, 1193, graph=graph)]
    large = gcn_int8(env, throttled, 2000, 500, 128, 1195, graph=uniform_degree(2000, 8, 1195))
    await env.open(victim)
    await env.open(throttled)

    solo_cycles = await _time_alone(env, victim, solo)

    # Start the throttled layer and wait for its first weight read at a port
    first = env.cycle
    await env.post(throttled, [large])
    weights = throttled.windows[regs.WIN_WEIGHTS]
    await _wait_first_read(env, trace, throttled, regs.WIN_WEIGHTS, first, SOLO_LIMIT)
    env.log.info("throttled context's first weight read by cycle %d, %d cycles after its doorbell",
                 env.cycle, env.cycle - first)

    # Time the unlimited context again beside it
    limit = int(SHARED_WAIT * solo_cycles)
    shared_cycles = await _timed_layers(env, victim, again, limit)
    held = [request for request in trace.requests
            if request.user == throttled.stream and request.cycle >= first]
    env.log.info("throttled context issued %d reads, %d of them weight reads, by cycle %d",
                 len(held), sum(1 for request in held
                                if weights.base <= request.address < weights.end()), env.cycle)
    if shared_cycles is not None:
        env.log.info("unlimited context beside the throttled one: %d cycles, %.2f times solo "
                     "(limit %.1f)", shared_cycles, shared_cycles / solo_cycles, SLOWDOWN_LIMIT)
        await env.check_context(victim)

    # Abort the throttled layer, which would take far longer at its rate
    await _abort_backlogged(env, throttled, large)
    env.finish()
    assert shared_cycles is not None, (f"unlimited context not done within {SHARED_WAIT} times "
                                       f"its solo time of {solo_cycles} cycles")
    ratio = shared_cycles / solo_cycles
    assert ratio <= SLOWDOWN_LIMIT, (f"unlimited context slowed {ratio:.2f} times, limit "
                                     f"{SLOWDOWN_LIMIT}")


# A read-limited context waiting for its bucket beside a backlogged unlimited one

REFILL_RATE = 2
REFILL_DEPTH = 256
REFILL_SETTLE = 1_000


@cocotb.test(timeout_time=cycles_ns(6 * SOLO_LIMIT), timeout_unit="ns")
async def test_read_limited_turn_beside_unlimited(dut):
    """An unlimited context finishes within 2.2 times its solo time while a read-limited
    context's turns wait for its bucket to refill.

    The limited context reads 2 beats per 16 cycles with depth 256. Its 128 to 64 layer
    gets work units of about 240 reserved beats, each dispatched only when the bucket is
    full again, so after its first unit every turn waits about 2,000 cycles for the refill.
    The unlimited context is posted once the limited one has read REFILL_SETTLE cycles
    past its first feature read, and must not be slowed by the waits (the requirements'
    victim figure). The limited context must still be backlogged when the other finishes.
    """
    env = Env(dut, seed=1211)
    await env.start()
    trace = RequestTrace(env)
    victim = env.context(1, stream=0x5A1, qos=0, weight=2)
    limited = env.context(2, stream=0x5A2, qos=0, weight=2)
    limited.rd_tb = token_bucket(REFILL_RATE, REFILL_DEPTH)
    graph = uniform_degree(384, 8, 1211)
    solo = [gcn_int8(env, victim, 384, 128, 64, 1211, graph=graph)]
    again = [gcn_int8(env, victim, 384, 128, 64, 1212, graph=graph)]
    large = gcn_int8(env, limited, 2000, 128, 64, 1213, graph=uniform_degree(2000, 8, 1213))
    await env.open(victim)
    await env.open(limited)

    solo_cycles = await _time_alone(env, victim, solo)

    # Start the limited layer and let it drain its bucket on its first work units
    first = env.cycle
    await env.post(limited, [large])
    read = await _wait_first_read(env, trace, limited, regs.WIN_FEAT_IN, first, SOLO_LIMIT)
    assert read is not None, "the limited context read no feature row"
    await ClockCycles(dut.clk, REFILL_SETTLE)
    env.log.info("limited context posted at cycle %d, first feature read by %d", first,
                 env.cycle - REFILL_SETTLE)

    # Time the unlimited context beside it
    start = env.cycle
    shared_cycles = await _timed_layers(env, victim, again, int(SHARED_WAIT * solo_cycles))
    end = env.cycle
    done = await env.read_ok(regs.ctx_reg(limited.ctx, regs.DONE_COUNT))
    beats = sum(request.beats for request in trace.requests
                if request.user == limited.stream and start <= request.cycle < end and not request.write)
    env.log.info("limited context read %d beats in the %d cycles of the shared run, %.2f per 16 "
                 "cycles at a rate of %d", beats, end - start, 16 * beats / max(end - start, 1),
                 REFILL_RATE)
    if shared_cycles is not None:
        env.log.info("unlimited context beside the limited one: %d cycles, %.2f times solo "
                     "(limit %.1f)", shared_cycles, shared_cycles / solo_cycles, SLOWDOWN_LIMIT)
        await env.check_context(victim)

    # Abort the limited layer, which would take far longer at its rate
    await _abort_backlogged(env, limited, large)
    env.finish()
    assert done == 0, "the limited layer completed beside the unlimited one; make it larger"
    assert shared_cycles is not None, (f"unlimited context not done within {SHARED_WAIT} times "
                                       f"its solo time of {solo_cycles} cycles")
    ratio = shared_cycles / solo_cycles
    assert ratio <= SLOWDOWN_LIMIT, (f"unlimited context slowed {ratio:.2f} times beside a "
                                     f"read-limited context waiting for its bucket, limit "
                                     f"{SLOWDOWN_LIMIT}")
