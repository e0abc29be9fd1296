# Reopen and quiesce beside another context's output traffic

import cocotb
from cocotb.triggers import ClockCycles

from model import regs

from env import Env, cycles_ns
from graphs import citation_like
from layers import bf16_layer, gcn_int8
from port_trace import ResponseTrace, TileTrace
from test_reduced import _seed

LAYER_CYCLES = 30_000
FEEDER_LAYERS = 4
QUICK_REOPENS = 10


class Feeder:
    """Keep a context's ring holding a few small layers, so its output groups keep coming."""

    def __init__(self, env, context, make):
        self.env = env
        self.context = context
        self.make = make
        self.posted = 0
        self.running = True
        self.paused = False
        self.task = None

    async def run(self):
        env = self.env
        address = regs.ctx_reg(self.context.ctx, regs.DONE_COUNT)
        while self.running:
            done = await env.read_ok(address)
            while self.posted - done < FEEDER_LAYERS and self.running and not self.paused:
                await env.post(self.context, [self.make(self.posted)])
                self.posted += 1
            await ClockCycles(env.dut.clk, 100)

    async def drain(self):
        """Stop posting until resumed, and wait until every posted layer has completed."""
        self.paused = True
        await self.env.wait_done(self.context, LAYER_CYCLES, count=self.posted)

    def resume(self):
        self.paused = False

    def start(self):
        self.task = cocotb.start_soon(self.run())

    async def stop(self):
        """Stop posting and wait until every posted layer has completed."""
        self.running = False
        await self.task
        await self.env.wait_done(self.context, LAYER_CYCLES)


async def _quiesced(env, context, limit):
    taken, status = await env.wait_quiesced(context, limit)
    assert taken is not None, (f"watchdog: context {context.ctx} not quiesced within {limit} "
                               f"cycles (STATUS {status:#x})")
    return taken, status


async def _reopen(env, context, delay, trigger=None):
    """Write CTRL 0, read STATUS until it shows quiesced, wait for trigger and delay cycles, and
    write CTRL 1.

    Returns the CTRL and STATUS read back right after the write.
    """
    base = regs.ctx_reg(context.ctx, 0)
    await env.write_ok(base + regs.CTRL, 0)
    deadline = env.cycle + regs.QUIESCE_CYCLES
    status = await env.read_ok(base + regs.STATUS)
    while not status & regs.STATUS_QUIESCED:
        assert env.cycle < deadline, (f"watchdog: context {context.ctx} not quiesced "
                                      f"{regs.QUIESCE_CYCLES} cycles after CTRL 0 "
                                      f"(STATUS {status:#x})")
        status = await env.read_ok(base + regs.STATUS)
    if trigger is not None:
        await trigger()
    if delay:
        await ClockCycles(env.dut.clk, delay)
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE)
    control = await env.read_ok(base + regs.CTRL)
    status = await env.read_ok(base + regs.STATUS)
    return control, status


def _sparse_int8(env, context, nv, seed):
    """INT8 layer of nv vertices with about two in-edges each and rows of 16 elements."""
    return gcn_int8(env, context, nv, 16, 16, seed, graph=citation_like(nv, 2.0, seed))


async def _reopen_open(env, context):
    control, status = await _reopen(env, context, 0)
    assert control & regs.CTRL_ENABLE and status & regs.STATUS_OPEN, \
        f"context {context.ctx} did not open: CTRL {control:#x}, STATUS {status:#x}"
    context.tail = 0
    context.expected_done = 0
    context.expected_fault = regs.FAULT_NONE


@cocotb.test(timeout_time=cycles_ns(8 * LAYER_CYCLES), timeout_unit="ns")
async def test_reopen_beside_output_traffic(dut):
    """A context reopened right after STATUS shows it quiesced, while two other contexts place
    output groups in slots that the reopened context held last, opens every time: CTRL and STATUS
    read back open, and a layer then runs."""
    seed = _seed(3801)
    env = Env(dut, seed=seed)
    await env.start()
    tiles = TileTrace(env)
    tenant = env.context(0, sizes=(1 << 20, 1 << 20, 1 << 20, 4 << 20))
    others = [env.context(ctx, sizes=(1 << 20, 1 << 20, 4 << 20, 4 << 20)) for ctx in (1, 2)]
    await env.open(tenant)
    feeders = []
    for context in others:
        await env.open(context)
        feeder = Feeder(env, context, lambda index, context=context: _sparse_int8(
            env, context, 64, seed + 1000 * context.ctx + index))
        feeder.start()
        feeders.append(feeder)

    # Fault the tenant with a write error on its output rows
    layer = _sparse_int8(env, tenant, 96, seed)
    window = tenant.windows[regs.WIN_FEAT_OUT]
    env.error_ranges.append((window.base + layer.x_out, window.base + layer.x_out + 96 * 16))
    await env.post(tenant, [layer])
    done, fault = await env.wait_done(tenant, LAYER_CYCLES, count=1)
    assert fault == regs.FAULT_WR_ERR, f"expected WR_ERR, FAULT reads {fault:#x}"
    await _quiesced(env, tenant, regs.QUIESCE_CYCLES)
    env.error_ranges.clear()
    tenant.expect_kill(regs.FAULT_WR_ERR, (0, 1 << 48), [(layer.x_out, 96 * 16)])
    await _reopen_open(env, tenant)

    # Fill the output group slots with the tenant's groups alone, abort it, then reopen it again
    # and again while the other contexts take those slots over. Each write of CTRL 1 is issued 3
    # to 12 cycles after the first tile beat of another context's interval, about when bw_post
    # places the interval's first group.
    async def group_start():
        await tiles.next_start({context.ctx for context in others})

    problems = []
    attempts = 0
    rounds = int(cocotb.plusargs.get("reopen_rounds", 2))
    for round_index in range(rounds):
        for feeder in feeders:
            await feeder.drain()
        layers = [_sparse_int8(env, tenant, 256, seed + 10 * round_index + index)
                  for index in (1, 2)]
        await env.post(tenant, layers)
        await env.wait_done(tenant, LAYER_CYCLES)
        await env.write_ok(regs.ctx_reg(tenant.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
        for feeder in feeders:
            feeder.resume()
        for quick in range(QUICK_REOPENS):
            delay = 3 + (quick + round_index) % QUICK_REOPENS
            attempts += 1
            control, status = await _reopen(env, tenant, delay, group_start)
            if control & regs.CTRL_ENABLE and status & regs.STATUS_OPEN:
                continue
            problems.append(f"reopen {attempts} (delay {delay}) at cycle {env.cycle} ignored: "
                            f"CTRL {control:#x}, STATUS {status:#x}")
            env.log.error("%s", problems[-1])

            # Check that it stays closed, then open it as software would
            await ClockCycles(dut.clk, 1000)
            control = await env.read_ok(regs.ctx_reg(tenant.ctx, regs.CTRL))
            status = await env.read_ok(regs.ctx_reg(tenant.ctx, regs.STATUS))
            env.log.info("1,000 cycles later CTRL %#x, STATUS %#x", control, status)
            await _reopen_open(env, tenant)
        tenant.tail = 0
        tenant.expected_done = 0
        tenant.expected_fault = regs.FAULT_NONE
        env.log.info("round %d: %d reopens, %d ignored", round_index, attempts, len(problems))

    # Run a layer on the reopened context, and let the other contexts finish
    final = _sparse_int8(env, tenant, 96, seed + 500)
    await env.post(tenant, [final])
    await env.wait_done(tenant, LAYER_CYCLES)
    for feeder in feeders:
        await feeder.stop()
    for context in [tenant] + others:
        await env.check_context(context)
    env.finish()
    assert not problems, f"{len(problems)} of {attempts} reopens ignored, first: {problems[0]}"


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_kill_beside_held_burst(dut):
    """Three contexts write rows while AW is held low on both ports for 4,500 cycles. Context 2,
    aborted during the hold, quiesces within 1,500 cycles, plus the rest of the hold if a burst of
    its own waits on AW, and the others complete after it."""
    seed = _seed(3811)
    env = Env(dut, seed=seed)
    await env.start()
    responses = ResponseTrace(env)
    contexts = [env.context(ctx) for ctx in range(3)]
    rings = [
        (contexts[0], [gcn_int8(env, contexts[0], 256, 32, 64, seed)]),
        (contexts[1], [bf16_layer(env, contexts[1], 192, 16, 256, seed + 1)]),
        (contexts[2], [gcn_int8(env, contexts[2], 320, 16, 128, seed + 2),
                       gcn_int8(env, contexts[2], 320, 16, 128, seed + 3)]),
    ]
    for context, _ in rings:
        await env.open(context)
    for context, descs in rings:
        await env.post(context, descs)

    # Hold AW once contexts 1 and 2 have both written rows, right after a burst of context 1 is
    # taken while none of context 2 waits, so that the writer stops on context 1's next burst
    deadline = env.cycle + LAYER_CYCLES
    while env.cycle < deadline and not all(
            any(burst.user == context.stream for burst in responses.bursts)
            for context in contexts[1:]):
        await ClockCycles(dut.clk, 8)
    assert env.cycle < deadline, "watchdog: contexts 1 and 2 wrote no rows"
    while env.cycle < deadline and not (responses.bursts[-1].user == contexts[1].stream
                                        and contexts[2].stream not in responses.waiting):
        await ClockCycles(dut.clk, 1)
    assert env.cycle < deadline, "watchdog: no burst of context 1 taken alone"
    release = env.hold_aw(4500)
    await ClockCycles(dut.clk, 600)

    # Abort context 2 while no burst of it waits on AW, because such a burst cannot be
    # withdrawn and would hold its quiesce to the end of the hold
    victim = contexts[2]
    while victim.stream in responses.waiting and env.cycle < release - 2000:
        await ClockCycles(dut.clk, 1)
    # A burst of context 2 still on AW is held by the memory until the release, and the
    # interface specification adds that time to the bound
    own_held = victim.stream in responses.waiting
    kill = env.cycle
    limit = regs.QUIESCE_CYCLES + (release - kill if own_held else 0)
    env.log.info("context 2 %s a burst waiting on AW at the abort, limit %d cycles",
                 "has" if own_held else "has no", limit)
    await env.write_ok(regs.ctx_reg(victim.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    env.log.info("aborted context 2 at cycle %d, AW released at cycle %d", kill, release)
    taken, status = await env.wait_quiesced(victim, 6000)
    taken = None if taken is None else env.cycle - kill
    env.log.info("context 2 quiesced %s cycles after the abort, STATUS %#x", taken, status)
    problems = []
    if taken is None or taken > limit:
        problems.append(f"context 2 quiesced after {taken} cycles, limit {limit} "
                        f"(STATUS {status:#x})")
    done = await env.read_ok(regs.ctx_reg(victim.ctx, regs.DONE_COUNT))
    assert done == 0, "context 2 completed a layer before the abort; make its layers larger"
    descs = rings[2][1]
    victim.expect_kill(regs.FAULT_ABORT, (0, 1),
                       [(desc.x_out, desc.nv * desc.flen_out) for desc in descs])

    # Let the others finish after the release
    for context in contexts[:2]:
        await env.wait_done(context, LAYER_CYCLES)
        await env.check_context(context)
    await env.check_context(victim)
    env.finish()
    assert not problems, "; ".join(problems)
