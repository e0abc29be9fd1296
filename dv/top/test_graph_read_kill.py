# Aborts of contexts whose graph reads wait for the memory arbiter

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import pins
from graphs import uniform_degree
from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import bf16_layer, gcn_int8
from port_trace import ResponseTrace, WriteTrace
from test_reduced import _seed, _shape
from test_split_order import check_rings

LAYER_CYCLES = 40_000
CONTEXTS = 8

# Long enough that every requester fills its four entries on both ports
AR_HOLD = 900
ABORT_AFTER = 400

# A graph read offered at the ports in the last QUIET cycles before a hold is of the victim only
QUIET = 300

RANDOM_PORTS = Timing(read_latency=(20, 170), write_latency=(10, 120), ar_stall=0.2,
                      aw_stall=0.2, w_stall=0.2, r_gap=0.2, b_gap=0.2)


class HeldTime:
    """Cycles in which the memory holds a request or response of one context.

    A cycle counts while arready is held low on either port, because a read of the context
    may wait behind the read offered on AR, and while the context has a read or burst offered
    and not taken or accepted and not answered.
    """

    def __init__(self, env, context):
        self.env = env
        self.context = context
        self.cycles = 0
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        channels = [(getattr(dut, f"m_axi{index}_{kind}valid"),
                     getattr(dut, f"m_axi{index}_{kind}ready"),
                     getattr(dut, f"m_axi{index}_{kind}user"))
                    for index in (0, 1) for kind in ("ar", "aw")]
        stream = self.context.stream
        while True:
            await RisingEdge(dut.clk)
            now = self.env.cycle
            held = any(start <= now < end for port in self.env.ports
                       for start, end in port.ar_holds)
            held = held or any(port.outstanding(stream) for port in self.env.ports)
            held = held or any(pins.bit(valid) and not pins.bit(ready)
                               and pins.known(user) == stream for valid, ready, user in channels)
            self.cycles += held

    def stop(self):
        self.task.cancel()
        return self.cycles


def _graph_reads(env, context, since):
    """Reads of a context's graph window taken at the ports from cycle since."""
    area = context.windows[regs.WIN_GRAPH]
    found = []
    for cycle, _, user, address, _ in reversed(env.requests):
        if cycle < since:
            break
        if user == context.stream and area.base <= address < area.end():
            found.append(cycle)
    return found


def _offered_graph_reads(env, context):
    """Ports that offer a read of the context's graph window on AR in this cycle."""
    area = context.windows[regs.WIN_GRAPH]
    dut = env.dut
    ports = []
    for index in (0, 1):
        if not pins.bit(getattr(dut, f"m_axi{index}_arvalid")):
            continue
        user = pins.known(getattr(dut, f"m_axi{index}_aruser"))
        address = pins.known(getattr(dut, f"m_axi{index}_araddr"))
        if user == context.stream and address is not None and area.base <= address < area.end():
            ports.append(index)
    return ports


def _bystander_layers(env, context, seed, count=2):
    """Short layers of few edges and long rows, so the context reads little of its graph."""
    if context.ctx % 2:
        descs = [bf16_layer(env, context, 48, 96, 64, seed, agg=regs.AGG_MAX),
                 bf16_layer(env, context, 40, 64, 96, seed + 1, agg=regs.AGG_MEAN, self_loop=0)]
    else:
        descs = [gcn_int8(env, context, 64, 256, 128, seed),
                 gcn_int8(env, context, 48, 128, 64, seed + 1, agg=regs.AGG_MIN)]
    return descs[:count]


def _victim_layer(env, context, seed):
    """A graph of 1,500 vertices of eight in-edges and 16-byte rows, read mostly as graph."""
    return gcn_int8(env, context, 1500, 16, 16, seed, graph=uniform_degree(1500, 8, seed))


async def _abort_and_quiesce(env, victim, label):
    """Abort a context, wait until it shows quiesced and check the time against the bound."""
    held = HeldTime(env, victim)
    kill = env.cycle
    await env.write_ok(regs.ctx_reg(victim.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    taken, status = await env.wait_quiesced(victim, 4 * LAYER_CYCLES)
    held_cycles = held.stop()
    limit = regs.QUIESCE_CYCLES + held_cycles
    taken = None if taken is None else env.cycle - kill
    env.log.info("%s: context %d aborted at cycle %d, quiesced after %s cycles, memory held it "
                 "%d cycles, limit %d", label, victim.ctx, kill, taken, held_cycles, limit)
    assert taken is not None and taken <= limit, (
        f"{label}: context {victim.ctx} quiesced after {taken} cycles, limit {limit} "
        f"(STATUS {status:#x})")
    outstanding = sum(port.outstanding(victim.stream) for port in env.ports)
    assert outstanding == 0, (
        f"{label}: context {victim.ctx} shows quiesced with {outstanding} transactions outstanding")


def _queue(context):
    return slice(context.cq_base, context.cq_base + 64 * context.cq_size)


def _records(context):
    """Expected completion queue, taken before a layer that will be aborted is posted."""
    return bytes(context.mirror[regs.WIN_FEAT_OUT][_queue(context)])


def _expect_abort(context, layer, records, done_before=0):
    """Expect ABORT with the layer's rows left partial and the records and count of earlier
    runs kept."""
    context.expect_kill(regs.FAULT_ABORT, (0, 1),
                        [(layer.x_out, layer.nv * layer.flen_out * layer.esize)])
    context.expected_done = done_before
    context.mirror[regs.WIN_FEAT_OUT][_queue(context)] = records


async def _reopen_and_run(env, context, seed):
    """Reopen a quiesced context and check one layer on it, bytes and records included."""
    base = regs.ctx_reg(context.ctx, 0)
    await env.write_ok(base + regs.IRQ, 1)
    await env.write_ok(base + regs.CTRL, 0)
    descs = [gcn_int8(env, context, 80, 32, 16, seed)]
    await env.open(context)
    start = env.cycle
    await env.post(context, descs)
    await env.wait_done(context, LAYER_CYCLES)
    env.log.info("context %d reopened and ran %s in %d cycles", context.ctx, _shape(descs[0]),
                 env.cycle - start)
    await env.check_context(context)
    return descs


async def _finish_bystanders(env, rings, traces):
    writes, responses = traces
    for context, descs in rings:
        await env.wait_done(context, 2 * LAYER_CYCLES)
    await check_rings(env, writes, responses, rings)


@cocotb.test(timeout_time=cycles_ns(8 * LAYER_CYCLES), timeout_unit="ns")
async def test_abort_graph_read_held(dut):
    """Eight contexts; AR is held low on both ports until the queues fill, and a context whose
    graph reads wait there is aborted. It quiesces within the bound, the other seven complete
    exactly, and it reopens and runs a layer. Done for two victims in turn."""
    seed = _seed(4201)
    env = Env(dut, seed=seed)
    await env.start()
    env.recording = True
    traces = ()
    contexts = [env.context(ctx, weight=1 + ctx % 3, cq_size=8) for ctx in range(CONTEXTS)]
    for context in contexts:
        await env.open(context)

    for round_index, victim_ctx in enumerate((5, 2)):
        victim = contexts[victim_ctx]
        bystanders = [context for context in contexts if context is not victim]
        round_seed = seed + 1000 * round_index
        for trace in traces:
            trace.task.cancel()
        traces = (WriteTrace(env), ResponseTrace(env))

        # Start the bystanders, then the victim once their graph reads are done
        # Give each bystander one layer, whose graph is read at its start, so that no later
        # layer of theirs reads its graph while the victim's reads wait
        rings = [(context, _bystander_layers(env, context, round_seed + context.ctx, 1))
                 for context in bystanders]
        for context, descs in rings:
            await env.post(context, descs)
        posted = env.cycle
        while any(_graph_reads(env, context, env.cycle - QUIET) for context in bystanders):
            assert env.cycle - posted < LAYER_CYCLES, "watchdog: bystanders keep reading graphs"
            await ClockCycles(dut.clk, 16)
        layer = _victim_layer(env, victim, round_seed + victim.ctx)
        env.log.info("round %d: context %d posts %s at cycle %d", round_index, victim.ctx,
                     _shape(layer), env.cycle)
        records = _records(victim)
        done_before = await env.read_ok(regs.ctx_reg(victim.ctx, regs.DONE_COUNT))
        await env.post(victim, [layer])
        started = env.cycle
        while True:
            alone = len(_graph_reads(env, victim, started)) >= 64 and \
                _graph_reads(env, victim, env.cycle - 64) and not any(
                    _graph_reads(env, context, env.cycle - QUIET) for context in bystanders)
            if alone:
                break
            assert env.cycle - started < LAYER_CYCLES, (
                f"watchdog: context {victim.ctx} never read its graph alone for {QUIET} cycles")
            await ClockCycles(dut.clk, 4)

        # Hold AR until the queues fill, and abort the victim while its reads wait
        release = env.hold_ar(AR_HOLD)
        await ClockCycles(dut.clk, ABORT_AFTER)
        offered = _offered_graph_reads(env, victim)
        env.log.info("round %d: graph reads of context %d offered on AR of ports %s at the abort",
                     round_index, victim.ctx, offered)
        assert offered, (f"no graph read of context {victim.ctx} waits on AR at the abort; "
                         f"the stimulus missed the case")
        await _assert_running(env, victim, done_before)
        await _abort_and_quiesce(env, victim, f"round {round_index}")
        _expect_abort(victim, layer, records, done_before)
        await env.check_context(victim)
        await ClockCycles(dut.clk, max(release - env.cycle, 0))

        # Let the bystanders finish, then reopen the victim
        await _finish_bystanders(env, rings, traces)
        await _reopen_and_run(env, victim, round_seed + 77)
    env.finish()


async def _assert_running(env, context, done_before):
    done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
    assert done == done_before, f"context {context.ctx} completed its layer before the abort"


@cocotb.test(timeout_time=cycles_ns(8 * LAYER_CYCLES), timeout_unit="ns")
async def test_aborts_in_random_traffic(dut):
    """Eight contexts on random port timing with short AR holds at random times; three of them
    are aborted at random cycles of a hold while they read their graphs. Each quiesces within
    the bound, the others complete exactly, and each aborted context reopens and runs a layer."""
    seed = _seed(4211)
    env = Env(dut, seed=seed)
    await env.start()
    env.recording = True
    for port in env.ports:
        port.set_timing(RANDOM_PORTS)
    traces = (WriteTrace(env), ResponseTrace(env))
    rng = env.rng
    contexts = [env.context(ctx, weight=1 + ctx % 4, cq_size=8) for ctx in range(CONTEXTS)]
    victims = [contexts[ctx] for ctx in rng.sample(range(CONTEXTS), 3)]
    env.log.info("seed %d, victims %s", seed, [context.ctx for context in victims])
    rings = []
    layers = {}
    records = {context.ctx: _records(context) for context in contexts}
    for context in contexts:
        if any(context is victim for victim in victims):
            layers[context.ctx] = [_victim_layer(env, context, seed + context.ctx)]
        else:
            layers[context.ctx] = _bystander_layers(env, context, seed + context.ctx)
            rings.append((context, layers[context.ctx]))
        await env.open(context)
    for context in contexts:
        descs = layers[context.ctx]
        for desc in descs:
            env.log.info("context %d: %s", context.ctx, _shape(desc))
        await env.post(context, descs)

    # Abort each victim at a random cycle of a random AR hold, once it reads its graph
    for victim in victims:
        started = env.cycle
        while not _graph_reads(env, victim, env.cycle - 64):
            assert env.cycle - started < LAYER_CYCLES, f"watchdog: context {victim.ctx} reads no graph"
            await ClockCycles(dut.clk, 4)
        await ClockCycles(dut.clk, rng.randint(0, 400))
        hold = rng.randint(200, 700)
        release = env.hold_ar(hold)
        await ClockCycles(dut.clk, rng.randint(1, hold))
        env.log.info("graph reads of context %d offered on AR of ports %s at the abort",
                     victim.ctx, _offered_graph_reads(env, victim))
        await _assert_running(env, victim, 0)
        await _abort_and_quiesce(env, victim, f"victim {victim.ctx}")
        _expect_abort(victim, layers[victim.ctx][0], records[victim.ctx])
        await ClockCycles(dut.clk, max(release - env.cycle, 0))

    # Check the others, then every victim once reopened
    await _finish_bystanders(env, rings, traces)
    for victim in victims:
        await env.check_context(victim)
        await _reopen_and_run(env, victim, seed + 50 + victim.ctx)
    env.finish()
