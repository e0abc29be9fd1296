# Late victims beside more aggressor shapes

import cocotb
from cocotb.triggers import ClockCycles

from graphs import uniform_degree, varied_degree
from model import regs

from env import Env, cycles_ns
from layers import bf16_layer, gcn_int8, gin_chain
from test_shares import (AGGRESSOR_LEAD, MEMORY_LATENCY, VICTIM_VERTICES, enable, fixed_memory,
                         time_beside, time_solo)
from test_top import _quiesce_within

AGGRESSOR_SIZES = (1 << 20, 1 << 21, 3 << 20, 1 << 21)


def victim_layers(env, victim, seed, varied=False):
    if varied:
        graph = varied_degree(VICTIM_VERTICES, 16, seed=seed)
    else:
        graph = uniform_degree(VICTIM_VERTICES, 8, seed=seed)
    return [gcn_int8(env, victim, VICTIM_VERTICES, 64, 64, seed + layer, graph=graph)
            for layer in range(3)]


def int8_1024_to_256(env, aggressor):
    return [gcn_int8(env, aggressor, 256, 1024, 256, 543 + layer,
                     graph=uniform_degree(256, 2, seed=543 + layer))
            for layer in range(2)]


def bf16_two_intervals(env, aggressor):
    return [bf16_layer(env, aggressor, 512, 512, 512, 553 + layer,
                       graph=uniform_degree(512, 2, seed=553 + layer))
            for layer in range(2)]


def gin_512(env, aggressor):
    return gin_chain(env, aggressor, 256, 512, 512, 512, 563)


def wide_rows(env, aggressor):
    return [gcn_int8(env, aggressor, 128, 512, 512, 573 + layer,
                     graph=uniform_degree(128, 64, seed=573 + layer))
            for layer in range(2)]


def wide_sum_units(env, aggressor):
    return [gcn_int8(env, aggressor, 256, 1024, 1024, 583 + layer,
                     graph=uniform_degree(256, 128, seed=583 + layer), agg=regs.AGG_SUM,
                     self_loop=0)
            for layer in range(2)]


async def spoil_victim(env, victim, layer):
    """Post a layer with a reserved bit set, wait for its DESC_RSV fault and close the victim."""
    base = regs.ctx_reg(victim.ctx, 0)
    await env.post(victim, [layer.copy(extra_bits={3: 1 << 12})])
    await env.wait_done(victim, 5_000, count=victim.expected_done + 1)
    await _quiesce_within(env, victim)
    await env.check_context(victim)
    await env.write_ok(base + regs.CTRL, 0)


async def time_late_victim(dut, seed, make_wide, fault=False, open_early=False, varied=False):
    """Time the victim alone, then open it AGGRESSOR_LEAD cycles after the wide layers started
    alone.

    Without fault the block is reset after the solo run, so the victim is opened for the first
    time. With fault the victim faults a descriptor, is closed and is then reopened. With
    open_early the victim is opened after the reset, before the aggressor's doorbell, and only
    its layer is posted AGGRESSOR_LEAD cycles later. With varied the victim's vertices have 0 to
    16 in-edges instead of 8.
    """
    env = Env(dut, seed=seed)
    await env.start()
    fixed_memory(env, MEMORY_LATENCY)
    victim = env.context(2, stream=0xE02, qos=0, weight=4)
    aggressor = env.context(0, stream=0xE00, qos=0, weight=4, sizes=AGGRESSOR_SIZES)
    layers = victim_layers(env, victim, seed, varied)
    wide = make_wide(env, aggressor)
    completions = sum(1 for desc in wide if not desc.chained)

    # Time the victim alone
    await env.open(victim)
    solo_cycles = await time_solo(env, victim, layers[0])

    # Fault and close the victim, or reset and configure it closed
    if fault:
        await spoil_victim(env, victim, layers[1])
        env.log.info("victim faulted DESC_RSV and closed at cycle %d", env.cycle)
    else:
        await env.reset_all()
        await env.open(victim, enable=open_early)
        env.log.info("block reset, victim configured %s", "open" if open_early else "closed")

    # Start the aggressor alone
    await env.open(aggressor)
    env.recording = True
    await env.post(aggressor, wide)
    await ClockCycles(dut.clk, AGGRESSOR_LEAD)

    # Open the victim unless it is open already, and time a fresh layer
    if not open_early:
        await enable(env, victim)
    await time_beside(env, victim, aggressor, layers[2], solo_cycles, completions)


LATE_TIMEOUT = cycles_ns(60_000)


@cocotb.test(timeout_time=LATE_TIMEOUT, timeout_unit="ns")
async def test_victim_after_fault_beside_bf16(dut):
    """A victim reopened after a descriptor fault beside two BF16 layers of two intervals."""
    await time_late_victim(dut, 511, bf16_two_intervals, fault=True)


@cocotb.test(timeout_time=LATE_TIMEOUT, timeout_unit="ns")
async def test_victim_after_fault_beside_int8(dut):
    """A victim reopened after a descriptor fault beside two INT8 layers of 1,024 to 256."""
    await time_late_victim(dut, 541, int8_1024_to_256, fault=True)


@cocotb.test(timeout_time=LATE_TIMEOUT, timeout_unit="ns")
async def test_victim_beside_gin_chain(dut):
    """A victim opened late beside a GIN chain of 512, 512 and 512."""
    await time_late_victim(dut, 521, gin_512)


@cocotb.test(timeout_time=LATE_TIMEOUT, timeout_unit="ns")
async def test_victim_beside_wide_row_units(dut):
    """A victim opened late beside work units of 4,095 terms on 512-byte rows."""
    await time_late_victim(dut, 531, wide_rows)


@cocotb.test(timeout_time=LATE_TIMEOUT, timeout_unit="ns")
async def test_victim_open_beside_wide_row_units(dut):
    """A victim open from the start, its layer posted 3,000 cycles after work units of 4,095
    terms on 512-byte rows."""
    await time_late_victim(dut, 591, wide_rows, open_early=True, varied=True)


@cocotb.test(timeout_time=LATE_TIMEOUT, timeout_unit="ns")
async def test_victim_beside_wide_sum_units(dut):
    """A victim opened late beside work units of 4,096 terms on 1,024-byte rows, whose
    aggregation and combination estimates are equal."""
    await time_late_victim(dut, 601, wide_sum_units, varied=True)


@cocotb.test(timeout_time=LATE_TIMEOUT, timeout_unit="ns")
async def test_victim_open_beside_wide_sum_units(dut):
    """A victim open from the start, its layer posted 3,000 cycles after work units of 4,096
    terms on 1,024-byte rows."""
    await time_late_victim(dut, 611, wide_sum_units, open_early=True, varied=True)
