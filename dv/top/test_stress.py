# Random mixes, ring wrap, reopen, quiesce and port masks

import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from graphs import power_law
from layers import gcn_int8

LAYER_CYCLES = 40_000
AGGS = (regs.AGG_SUM, regs.AGG_SUM_COEF, regs.AGG_MEAN, regs.AGG_MAX, regs.AGG_MIN)
FLEN_IN = (1, 16, 37, 64, 100, 128, 200, 500, 602)
FLEN_OUT = (1, 8, 33, 64, 100, 128)


def _random_layer(env, context, rng, seed):
    nv = rng.randint(20, 160)
    readout = rng.choice((regs.RO_NONE, regs.RO_NONE, regs.RO_SUM, regs.RO_MEAN, regs.RO_MAX))
    desc = gcn_int8(env, context, nv, rng.choice(FLEN_IN), rng.choice(FLEN_OUT), seed,
                    agg=rng.choice(AGGS), self_loop=rng.randint(0, 1),
                    act=rng.randint(0, 1), readout=readout)
    if readout:
        first = rng.randint(0, nv - 1)
        desc = desc.copy(ro_first=first, ro_last=rng.randint(first, nv - 1))
    return desc


async def random_mix(dut, seed):
    rng = random.Random(seed)
    env = Env(dut, seed=seed)
    await env.start()
    timing = Timing(read_latency=(10, 120), write_latency=(5, 80), ar_stall=0.1, aw_stall=0.1,
                    w_stall=0.1, r_gap=0.1, b_gap=0.1)
    for port in env.ports:
        port.set_timing(timing)
    cap = rng.choice((16, 40, 256, 4096))
    await env.write_ok(regs.WU_CAP, cap)
    chosen = rng.sample(range(regs.NUM_CONTEXTS), 4)
    contexts = []
    plans = []
    for ctx in chosen:
        context = env.context(ctx, stream=rng.randrange(1 << 16) & ~0xFF | ctx, qos=rng.randrange(16),
                              weight=rng.choice((1, 2, 4, 8)))
        plans.append([_random_layer(env, context, rng, seed + 10 * ctx + index) for index in (0, 1)])
        contexts.append(context)
    for context, descs in zip(contexts, plans):
        env.log.info("context %d: %s", context.ctx, "; ".join(
            f"agg {d.agg} self {d.self_loop} nv {d.nv} flen {d.flen_in}->{d.flen_out} "
            f"readout {d.readout}" for d in descs))
        await env.open(context)
    env.log.info("WU_CAP %d", cap)
    for context, descs in zip(contexts, plans):
        await env.post(context, descs)
    for context in contexts:
        await env.wait_done(context, 3 * LAYER_CYCLES)
    for context in contexts:
        await env.check_context(context)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_random_mix(dut):
    """Four contexts with two random INT8 layers each, random WU_CAP and random port timing."""
    await random_mix(dut, 401)


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_ring_wrap(dut):
    """Six layers through a ring of 4 entries and a completion queue of 2, in three doorbells."""
    env = Env(dut, seed=411)
    await env.start()
    context = env.context(7, stream=0x707, qos=5, weight=3, ring_size=4, cq_size=2)
    context.ring_base = 0x40 * 4
    env.alloc(context, regs.WIN_GRAPH, 0x40 * 8)
    layers = [gcn_int8(env, context, 60, 32, 16, 411 + index) for index in range(6)]
    await env.open(context)
    for batch in (layers[0:3], layers[3:5], layers[5:6]):
        await env.post(context, batch)
        await env.wait_done(context, LAYER_CYCLES * len(batch))
    head = await env.read_ok(regs.ctx_reg(7, regs.RING_HEAD))
    assert head == 6 % 4, f"RING_HEAD {head} after six layers in a ring of four"
    await env.check_context(context)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_reopen_new_rows(dut):
    """The same rows rewritten between layers and across a reopen are read afresh."""
    env = Env(dut, seed=421)
    await env.start()
    context = env.context(3, stream=0x103, qos=2, weight=4)
    desc = gcn_int8(env, context, 120, 64, 32, 421)
    rng = np.random.default_rng(421)
    await env.open(context)
    await env.post(context, [desc])
    await env.wait_done(context, LAYER_CYCLES)
    await env.check_context(context)

    # Post the same descriptor over new feature bytes at the same offset
    env.put(context, regs.WIN_FEAT_IN, desc.x_in,
            rng.integers(-128, 128, size=desc.nv * desc.flen_in).astype(np.int8).tobytes())
    await env.post(context, [desc])
    await env.wait_done(context, LAYER_CYCLES)
    await env.check_context(context)

    # Abort the idle context, reopen it and rewrite the rows again
    base = regs.ctx_reg(3, 0)
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_ABORT)
    taken, status = await env.wait_quiesced(context, regs.QUIESCE_CYCLES)
    assert taken is not None, f"idle context not quiesced after abort, STATUS {status:#x}"
    await env.write_ok(base + regs.CTRL, 0)
    env.put(context, regs.WIN_FEAT_IN, desc.x_in,
            rng.integers(-128, 128, size=desc.nv * desc.flen_in).astype(np.int8).tobytes())
    await env.open(context)
    await _check_zero(env, base + regs.DONE_COUNT, "DONE_COUNT after reopen")
    await env.post(context, [desc])
    await env.wait_done(context, LAYER_CYCLES)
    await env.check_context(context)
    env.finish()


async def _check_zero(env, address, label):
    value = await env.read_ok(address)
    assert value == 0, f"{label} is {value}"


@cocotb.test(timeout_time=cycles_ns(3 * LAYER_CYCLES), timeout_unit="ns")
async def test_quiesce_then_reset(dut):
    """QUIESCE under traffic reaches ALL_IDLE within 1,500 cycles; then the block alone is reset."""
    env = Env(dut, seed=431)
    await env.start()
    first = env.context(1, stream=0x111, qos=1, weight=1)
    second = env.context(6, stream=0x166, qos=2, weight=3)
    layers = [gcn_int8(env, first, 300, 256, 64, 431), gcn_int8(env, second, 300, 128, 128, 432)]
    await env.open(first)
    await env.open(second)
    await env.post(first, [layers[0]])
    await env.post(second, [layers[1]])
    deadline = env.cycle + 20_000
    while env.cycle < deadline and sum(port.outstanding() for port in env.ports) < 8:
        await ClockCycles(dut.clk, 8)

    # Quiesce every context
    qstatus, taken = await env.quiesce_all()
    env.log.info("QSTATUS %#x after %d cycles", qstatus, taken)
    assert qstatus & regs.QSTATUS_ALL_IDLE and taken <= regs.QUIESCE_CYCLES, (
        f"QSTATUS {qstatus:#x} after {taken} cycles of QUIESCE")
    outstanding = sum(port.outstanding() for port in env.ports)
    assert outstanding == 0, f"{outstanding} transactions outstanding under ALL_IDLE"
    for context in (first, second):
        fault = await env.read_ok(regs.ctx_reg(context.ctx, regs.FAULT))
        assert fault == regs.FAULT_ABORT, f"context {context.ctx} FAULT {fault:#x} under QUIESCE"

    # Reset the block alone, then run a layer
    await env.reset_all(memory_too=False)
    fresh = env.context(2, stream=0x222, qos=0, weight=1)
    layer = gcn_int8(env, fresh, 100, 64, 64, 433)
    await env.open(fresh)
    await env.post(fresh, [layer])
    await env.wait_done(fresh, LAYER_CYCLES)
    await env.check_context(fresh)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_port_and_bank_masks(dut):
    """PORT_MASK 0x6 and changed bank masks: every request on its port, outputs bit-exact."""
    env = Env(dut, seed=441)
    await env.start()
    await env.write_ok(regs.PORT_MASK, 0x6)
    await env.write_ok(regs.BANK_MASK0, 0x18)
    await env.write_ok(regs.BANK_MASK1, 0x21)
    env.port_mask = 0x6
    context = env.context(4, stream=0x444, qos=7, weight=2)
    layer = gcn_int8(env, context, 200, 128, 64, 441)
    await env.open(context)
    await env.post(context, [layer])
    await env.wait_done(context, LAYER_CYCLES)
    await env.check_context(context)
    counts = env.port_counts("read")
    env.log.info("reads per port %s, writes per port %s", counts, env.port_counts("write"))
    assert min(counts) > 0, f"a port carried no read under PORT_MASK 0x6: {counts}"
    env.finish()


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES), timeout_unit="ns")
async def test_max_all_negative(dut):
    """INT8 MAX with only negative features over hubs whose edges span many source windows."""
    env = Env(dut, seed=451)
    await env.start()
    context = env.context(5, stream=0x555, qos=1, weight=1)
    colptr, rowidx, _ = power_law(600, 6.0, hubs=3, hub_degree=900, seed=451)
    layer = gcn_int8(env, context, 600, 64, 32, 451, graph=(colptr, rowidx), agg=regs.AGG_MAX,
                     self_loop=0, act=regs.ACT_NONE, negative=True)
    await env.open(context)
    await env.post(context, [layer])
    await env.wait_done(context, LAYER_CYCLES)
    await env.check_context(context)
    env.finish()
