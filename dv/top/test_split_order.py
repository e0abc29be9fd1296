# Split combination of four BF16 tenants

import cocotb
from cocotb.triggers import ClockCycles

from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import bf16_layer
from port_trace import ResponseTrace, WriteTrace, expected_spans
from test_reduced import AGGREGATIONS, _seed, _shape

LAYER_CYCLES = 40_000

# One work unit per turn, so that every work unit closes an interval and the intervals of the
# four contexts take the two halves in turn
QUANTUM = 64
WU_CAP = 64

CONTEXTS = 4
ROWS_IN = (32, 48, 65, 96, 128)
ROWS_OUT = (65, 96, 128, 160, 192)
RANDOM_PORTS = Timing(read_latency=(20, 170), write_latency=(10, 120), ar_stall=0.2,
                      aw_stall=0.2, w_stall=0.2, r_gap=0.2, b_gap=0.2)


def _ring(env, context, seed, nv_range):
    """Five BF16 layers, one of each aggregation, starting at a different one per context."""
    rng = env.rng
    descs = []
    for index in range(len(AGGREGATIONS)):
        agg = AGGREGATIONS[(context.ctx + index) % len(AGGREGATIONS)]
        readout = regs.RO_SUM if index == 2 else regs.RO_NONE
        desc = bf16_layer(env, context, rng.randint(*nv_range), rng.choice(ROWS_IN),
                          rng.choice(ROWS_OUT), seed + 10 * index, agg=agg,
                          self_loop=(index + context.ctx) % 2, act=regs.ACT_NONE,
                          readout=readout)
        if readout:
            desc = desc.copy(ro_first=desc.nv // 4, ro_last=desc.nv - 1)
        descs.append(desc)
    return descs


def _layer_order(responses, context, descs):
    """Each layer's first output burst is offered only after the OKAY of every row of the last."""
    problems = []
    previous = None
    for index, desc in enumerate(descs):
        rows = responses.of(context, desc.x_out, desc.nv * desc.flen_out * desc.esize)
        if desc.readout:
            rows += responses.of(context, desc.ro_ptr, 4 * desc.flen_out)
        if not rows:
            problems.append(f"context {context.ctx}: layer {index} wrote no rows")
            continue
        if previous is not None:
            last = max(burst.answered or 1 << 62 for burst in previous)
            first = min(burst.offered for burst in rows)
            if first <= last:
                problems.append(f"context {context.ctx}: layer {index} offered a row at cycle "
                                f"{first}, before the last OKAY of layer {index - 1} at {last}")
        previous = rows
    return problems


def _record_order(responses, context, count):
    """Records go to consecutive queue slots, one at a time, each after the OKAY of the last."""
    queue = context.cq_base, 64 * context.cq_size
    records = sorted(responses.of(context, *queue), key=lambda burst: burst.offered)
    window = context.windows[regs.WIN_FEAT_OUT].base
    problems = []
    if len(records) != count:
        problems.append(f"context {context.ctx}: {len(records)} records written, {count} expected")
    for index, record in enumerate(records):
        slot = (record.address - window - context.cq_base) // 64
        if slot != index % context.cq_size or record.beats != 1:
            problems.append(f"context {context.ctx}: record {index} written to slot {slot} "
                            f"with {record.beats} beats")
        if index and (records[index - 1].answered is None
                      or records[index - 1].answered >= record.offered):
            problems.append(f"context {context.ctx}: record {index} offered at cycle "
                            f"{record.offered} before the OKAY of record {index - 1}")
    return problems


async def _wait_all(env, contexts, cycles):
    start = env.cycle
    while True:
        left = []
        for context in contexts:
            done = await env.read_ok(regs.ctx_reg(context.ctx, regs.DONE_COUNT))
            fault = await env.read_ok(regs.ctx_reg(context.ctx, regs.FAULT))
            if fault:
                raise AssertionError(f"context {context.ctx} faulted with {fault:#x}")
            if done < context.expected_done:
                left.append(f"context {context.ctx} at {done} of {context.expected_done}")
        if not left:
            return env.cycle - start
        if env.cycle - start > cycles:
            raise AssertionError(f"watchdog: {', '.join(left)} after {cycles} cycles")
        await ClockCycles(env.dut.clk, 200)


@cocotb.test(timeout_time=cycles_ns(4 * LAYER_CYCLES), timeout_unit="ns")
async def test_split_four_bf16_tenants(dut):
    """Four contexts of BF16 layers of the five aggregations, many intervals each, on random port
    timing: every output byte, the layer order of the writes and every record match the model."""
    seed = _seed(int(cocotb.plusargs.get("split_seed", 4101)))
    env = Env(dut, seed=seed)
    await env.start()
    await env.write_ok(regs.QUANTUM, QUANTUM)
    await env.write_ok(regs.WU_CAP, WU_CAP)
    for port in env.ports:
        port.set_timing(RANDOM_PORTS)
    env.log.info("seed %d, QUANTUM %d, WU_CAP %d, random port timing", seed, QUANTUM, WU_CAP)
    writes, responses = WriteTrace(env), ResponseTrace(env)

    # Place five layers per context, with room for every record in the queue
    weights = [int(w) for w in cocotb.plusargs.get("split_weights", "1,2,1,2").split(",")]
    contexts = [env.context(ctx, weight=weights[ctx], cq_size=8) for ctx in range(CONTEXTS)]
    # The reduced build combines at a fraction of the rate, so its bench passes smaller layers
    nv_range = tuple(int(n) for n in cocotb.plusargs.get("split_nv", "48,96").split(","))
    rings = [(context, _ring(env, context, seed + 100 * context.ctx, nv_range))
             for context in contexts]
    for context in contexts:
        await env.open(context)

    # Post every ring before waiting, so the intervals of the contexts meet in combination
    for context, descs in rings:
        for desc in descs:
            env.log.info("context %d: %s", context.ctx, _shape(desc))
        await env.post(context, descs)
    cycles = await _wait_all(env, contexts, 3 * LAYER_CYCLES)
    env.log.info("all %d layers done in %d cycles", sum(len(descs) for _, descs in rings), cycles)

    # Check bytes, order and records of every context
    await check_rings(env, writes, responses, rings, lambda context, descs: (
        _layer_order(responses, context, descs) + _record_order(responses, context, len(descs))))
    env.finish()


async def check_rings(env, writes, responses, rings, extra=None):
    """Check the records, written bytes and registers of every context of rings, with the
    problems that extra(context, descs) finds, and fail on any."""
    await ClockCycles(env.dut.clk, 8)
    problems = []
    for context, descs in rings:
        if extra is not None:
            problems += extra(context, descs)
        problems += responses.check_records(context, descs)
        problems += [f"context {context.ctx} write trace: {problem}"
                     for problem in writes.check_bytes(context, expected_spans(context, descs))]
        try:
            await env.check_context(context)
        except AssertionError as failure:
            problems.append(str(failure).splitlines()[0])
    for problem in problems:
        env.log.error("%s", problem)
    assert not problems, "; ".join(problems[:6])
