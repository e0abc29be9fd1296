# Kill behind a stalled gather row stage

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model import regs

from env import Env, cycles_ns
from layers import gcn_int8

LAYER_CYCLES = 120_000
WUI_CTX_LOW = 512
CTX_MASK = 0x7


def spread_graph(nv, degree, seed):
    """Every vertex takes degree distinct sources spread over all rows, in ascending order."""
    rng = np.random.default_rng(seed)
    colptr = [0]
    rowidx = []
    for _ in range(nv):
        sources = np.sort(rng.choice(nv, size=degree, replace=False))
        rowidx.extend(int(source) for source in sources)
        colptr.append(len(rowidx))
    return np.array(colptr, dtype=np.int64), np.array(rowidx, dtype=np.int64)


async def shown_and_held(env, ctx, hold, limit):
    """Wait until bw_edge shows a row transfer of ctx to bw_gather that has waited hold cycles."""
    gather = env.dut.u_gather
    waited = 0
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        shown = int(gather.s_row_valid.value)
        info = gather.s_row_info.value
        owner = (int(info) >> WUI_CTX_LOW) & CTX_MASK if shown and info.is_resolvable else None
        if owner == ctx and not int(gather.s_row_ready.value):
            waited += 1
            if waited >= hold:
                return True
        else:
            waited = 0
    return False


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_kill_behind_full_slots(dut):
    """A context killed while its row transfer waits behind another context's rows, which wait
    for slots pinned by that context's windows, quiesces within 1,500 cycles."""
    env = Env(dut, seed=401)
    await env.start()
    owner = env.context(0, stream=0x600, qos=1, weight=8)
    victim = env.context(5, stream=0x605, qos=1, weight=1)

    # Rows of 1,024 bytes give 512 slots, which the two windows of one work unit fill
    big = gcn_int8(env, owner, 512, 1024, 64, 401, graph=spread_graph(512, 24, 401))
    small = gcn_int8(env, victim, 64, 1024, 64, 402, graph=spread_graph(64, 4, 402))
    await env.open(owner)
    await env.open(victim)
    await env.post(owner, [big])

    env.log.info("waiting for rows of context 0 held at bw_gather")
    assert await shown_and_held(env, owner.ctx, 200, 20_000), \
        "rows of context 0 were never held at bw_gather; make its windows larger"
    await env.post(victim, [small])

    env.log.info("waiting for a row transfer of context 5 shown behind them")
    assert await shown_and_held(env, victim.ctx, 100, 20_000), \
        "no row transfer of context 5 waited behind context 0"
    await ClockCycles(dut.clk, 1)
    env.log.info("aborting context 5 at cycle %d", env.cycle)
    await env.write_ok(regs.ctx_reg(victim.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    taken, status = await env.wait_quiesced(victim, regs.QUIESCE_CYCLES + 200)
    env.log.info("context 5 quiesced after %s cycles, STATUS %#x", taken, status)
    assert taken is not None and taken <= regs.QUIESCE_CYCLES, \
        f"context 5 not quiesced within {regs.QUIESCE_CYCLES} cycles (STATUS {status:#x})"
    outstanding = sum(port.outstanding(victim.stream) for port in env.ports)
    assert outstanding == 0, f"context 5 quiesced with {outstanding} transactions outstanding"
    victim.expect_kill(regs.FAULT_ABORT, (0, 1), [(small.x_out, small.nv * small.flen_out)])

    env.log.info("context 0 runs its layer to the end")
    await env.wait_done(owner, LAYER_CYCLES)
    await env.check_context(owner)
    await env.check_context(victim)
    env.finish()
