# Top-level tests of bw_gnn

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from model import regs

from axi_port import Timing
from env import Env, cycles_ns
from layers import gcn_int8, powerlaw_int8

LAYER_CYCLES = 40_000


async def _check_register(env, address, expected, label):
    value, resp = await env.read(address)
    if resp != 0 or value != expected:
        env.error(f"{label} at {address:#06x} reads {value:#x} resp {resp}, expected {expected:#x}")


async def _quiesce_within(env, context, limit=regs.QUIESCE_CYCLES):
    taken, status = await env.wait_quiesced(context, limit + 200)
    env.log.info("context %d quiesced after %s cycles, STATUS %#x", context.ctx, taken, status)
    assert taken is not None and taken <= limit, (
        f"context {context.ctx} not quiesced within {limit} cycles (STATUS {status:#x})")
    outstanding = sum(port.outstanding(context.stream) for port in env.ports)
    assert outstanding == 0, (
        f"context {context.ctx} shows quiesced with {outstanding} transactions outstanding")
    return status


@cocotb.test(timeout_time=cycles_ns(60_000), timeout_unit="ns")
async def test_registers(dut):
    """Reset values, access rules, config refusal while open, W1C IRQ, first-cycle access."""
    env = Env(dut, seed=11)
    await env.start(first_access=True)

    # Check reset values of every register
    env.log.info("checking reset values of global registers")
    for address, (_, reset) in regs.GLOBAL_REGS.items():
        await _check_register(env, address, reset, "global reset value")
    env.log.info("checking reset values of the registers of eight contexts")
    for ctx in range(regs.NUM_CONTEXTS):
        for offset, (_, reset) in regs.CONTEXT_REGS.items():
            await _check_register(env, regs.ctx_reg(ctx, offset), reset, f"context {ctx} reset")
    assert int(dut.irq.value) == 0, "irq is not zero after reset"

    # Check that unlisted addresses read zero and that writes to them and to read-only registers do nothing
    env.log.info("checking unlisted addresses and read-only registers")
    for address in (0x002C, 0x0100, 0x0FFC, regs.ctx_reg(0, 0x88), regs.ctx_reg(7, 0xFC), 0x1FFC):
        assert await env.write(address, 0xFFFFFFFF) == 0, f"write of unlisted {address:#x} refused"
        await _check_register(env, address, 0, "unlisted address")
    for address in (regs.ID, regs.QSTATUS, regs.IRQ_STATUS, regs.ctx_reg(2, regs.STATUS),
                    regs.ctx_reg(2, regs.DONE_COUNT), regs.ctx_reg(2, regs.RING_HEAD)):
        reset = regs.GLOBAL_REGS.get(address, (None, None))[1]
        if reset is None:
            reset = regs.CONTEXT_REGS[address & 0xFF][1]
        assert await env.write(address, 0x5A5A5A5A) == 0, f"write of RO {address:#x} refused"
        await _check_register(env, address, reset, "read-only register after write")

    # Check global read-write registers
    env.log.info("checking global read-write registers")
    for address, mask in regs.GLOBAL_RW_MASKS.items():
        if address == regs.QUIESCE:
            continue
        for pattern in (0xFFFFFFFF, 0x5A5AA5A5):
            await env.write_ok(address, pattern)
            await _check_register(env, address, pattern & mask, "global register")
        await env.write_ok(address, regs.GLOBAL_REGS[address][1])
    for written, expected in ((5, 16), (100, 100), (4097, 4096), (4096, 4096)):
        await env.write_ok(regs.WU_CAP, written)
        await _check_register(env, regs.WU_CAP, expected, f"WU_CAP after writing {written}")

    # Check that byte strobes are ignored
    await env.write_ok(regs.QUANTUM, 0x1234)
    await env.axil.write(regs.QUANTUM + 1, b"\x56")
    value = await env.read_ok(regs.QUANTUM)
    if value & 0xFF00 == 0x1200:
        env.error(f"QUANTUM {value:#x} after a one-byte write kept bytes it should have replaced")
    await env.write_ok(regs.QUANTUM, 1024)

    # Check config registers of a closed context
    env.log.info("checking config registers of a closed context")
    ctx = 6
    base = regs.ctx_reg(ctx, 0)
    for offset, mask in regs.CONFIG_MASKS.items():
        pattern = 0xA5A5F0F0 if offset != regs.SCHED else 0x00000A33
        await env.write_ok(base + offset, pattern)
        await _check_register(env, base + offset, pattern & mask, f"config {offset:#x}")
    await env.write_ok(base + regs.SCHED, 0x300)
    await _check_register(env, base + regs.SCHED, 0x301, "SCHED weight 0 reads as 1")

    # Check that config writes while open are refused with SLVERR
    env.log.info("checking config refusal while open")
    context = env.context(ctx, stream=0x606, qos=3, weight=2, ring_size=4)
    await env.open(context)
    for offset in regs.CONFIG_MASKS:
        before = await env.read_ok(base + offset)
        resp = await env.write(base + offset, before ^ 0x00000FC0)
        if resp != 2:
            env.error(f"config write {offset:#x} while open answered {resp}, expected SLVERR")
        await _check_register(env, base + offset, before, f"config {offset:#x} after refused write")
    status = await env.read_ok(base + regs.STATUS)
    assert status & regs.STATUS_OPEN, f"STATUS {status:#x} after ENABLE"
    await _check_register(env, base + regs.CTRL, regs.CTRL_ENABLE, "CTRL after ENABLE")

    # Fault the context with a tail at the ring size
    env.log.info("doorbell beyond the ring faults the context")
    await env.write_ok(base + regs.RING_TAIL, 4)
    await ClockCycles(dut.clk, 4)
    await _check_register(env, base + regs.FAULT, regs.FAULT_RING_TAIL, "FAULT")
    await _check_register(env, base + regs.FAULT_ADDR_LO, 4, "FAULT_ADDR_LO")
    await _check_register(env, base + regs.IRQ, 1, "IRQ.PENDING after fault")
    await _check_register(env, regs.IRQ_STATUS, 1 << ctx, "IRQ_STATUS after fault")
    await RisingEdge(dut.clk)
    assert env.irq_bits() == 1 << ctx, f"irq {env.irq_bits():#x} after fault of context {ctx}"
    await _quiesce_within(env, context)

    # Check IRQ write-one-to-clear and IRQ_EN
    env.log.info("checking IRQ W1C and IRQ_EN")
    await env.write_ok(base + regs.IRQ_EN, 0)
    await RisingEdge(dut.clk)
    assert env.irq_bits() == 0, "irq stays high with IRQ_EN clear"
    await env.write_ok(base + regs.IRQ_EN, 1)
    await env.write_ok(base + regs.IRQ, 0)
    await _check_register(env, base + regs.IRQ, 1, "IRQ after writing 0")
    await env.write_ok(base + regs.IRQ, 1)
    await _check_register(env, base + regs.IRQ, 0, "IRQ after writing 1")
    await RisingEdge(dut.clk)
    assert env.irq_bits() == 0, "irq stays high after IRQ clear"

    # Check that CTRL.ABORT reads 0 and a doorbell on a killed context is ignored
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_ABORT)
    await _check_register(env, base + regs.CTRL, regs.CTRL_ENABLE, "CTRL.ABORT reads 0")
    await env.write_ok(base + regs.RING_TAIL, 1)
    await _check_register(env, base + regs.RING_TAIL, 0, "RING_TAIL after a doorbell while killed")

    # Reopen, which clears the fault and the ring pointers
    env.log.info("reopening the context")
    await env.write_ok(base + regs.CTRL, 0)
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE)
    await _check_register(env, base + regs.FAULT, 0, "FAULT after reopen")
    await _check_register(env, base + regs.RING_HEAD, 0, "RING_HEAD after reopen")
    await _check_register(env, base + regs.RING_TAIL, 0, "RING_TAIL after reopen")
    await _check_register(env, base + regs.STATUS, regs.STATUS_OPEN, "STATUS after reopen")

    # Set QUIESCE, which kills every context and keeps them closed
    env.log.info("checking QUIESCE")
    await env.write_ok(regs.QUIESCE, 1)
    _, status = await env.wait_quiesced(context, regs.QUIESCE_CYCLES)
    await _check_register(env, base + regs.FAULT, regs.FAULT_ABORT, "FAULT after QUIESCE")
    qstatus = await env.read_ok(regs.QSTATUS)
    if qstatus != 0x1FF:
        env.error(f"QSTATUS {qstatus:#x} under QUIESCE, expected 0x1ff")
    await env.write_ok(base + regs.CTRL, 0)
    await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE)
    status = await env.read_ok(base + regs.STATUS)
    if status & regs.STATUS_OPEN:
        env.error(f"context opened under QUIESCE, STATUS {status:#x}")
    await env.write_ok(regs.QUIESCE, 0)
    env.finish()


async def _single_layer(dut, seed, shapes, timing=None, nv=300, tight_feat_in=False, cycles=None):
    env = Env(dut, seed=seed)
    await env.start()
    if timing is not None:
        for port in env.ports:
            port.set_timing(timing)
    feat_in = sum(nv * flen_in for flen_in, _ in shapes) + (1 << 16)
    feat_out = sum(nv * flen_out for _, flen_out in shapes) + (1 << 16)
    context = env.context(3, stream=0x103, qos=2, weight=4,
                          sizes=(1 << 20, max(feat_in, 1 << 20), 1 << 20, max(feat_out, 1 << 20)))
    descs = [gcn_int8(env, context, nv, flen_in, flen_out, seed + index)
             for index, (flen_in, flen_out) in enumerate(shapes)]
    if tight_feat_in:
        env.shrink(context, regs.WIN_FEAT_IN)
    await env.open(context)
    env.log.info("posting %d INT8 GCN layers of %d vertices, shapes %s", len(descs), nv, shapes)
    start = env.cycle
    await env.post(context, descs)
    await env.wait_done(context, cycles or LAYER_CYCLES * len(descs))
    env.log.info("layers done in %d cycles", env.cycle - start)
    await env.check_context(context)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_gcn_int8(dut):
    """One INT8 GCN layer (flen 128 to 128), then one with flen_in 500, bit-exact."""
    await _single_layer(dut, 21, [(128, 128), (500, 128)])


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_two_contexts(dut):
    """The same layer on two contexts at once, each with its own windows and StreamID."""
    env = Env(dut, seed=31)
    await env.start()
    first = env.context(3, stream=0x103, qos=2, weight=4)
    second = env.context(5, stream=0x2A5, qos=1, weight=2)
    layer_first = gcn_int8(env, first, 300, 128, 128, 31)
    layer_second = gcn_int8(env, second, 300, 128, 128, 32)
    await env.open(first)
    await env.open(second)
    await env.post(first, [layer_first])
    await env.post(second, [layer_second])
    await env.wait_done(first, LAYER_CYCLES * 2)
    await env.wait_done(second, LAYER_CYCLES)
    await env.check_context(first)
    await env.check_context(second)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_random_latency(dut):
    """Random read and write latency with stalls on every channel of both ports."""
    timing = Timing(read_latency=(5, 170), write_latency=(2, 120), ar_stall=0.3, aw_stall=0.3,
                    w_stall=0.3, r_gap=0.3, b_gap=0.3)
    await _single_layer(dut, 41, [(128, 128)], timing=timing)


# Faults of one context while another completes

async def _fault_case(dut, seed, spoil, expected_fault=None, addresses=None, setup=None):
    """Run a good layer on context 2 while context 1 runs a spoiled one."""
    env = Env(dut, seed=seed)
    await env.start()
    victim = env.context(1, stream=0x311, qos=1, weight=2)
    bystander = env.context(2, stream=0x322, qos=2, weight=2)
    bad = gcn_int8(env, victim, 160, 128, 64, seed)
    good = gcn_int8(env, bystander, 120, 64, 32, seed + 1)
    bad_descs = spoil(env, victim, bad)
    if setup is not None:
        setup(env, victim, bad_descs)
    await env.open(victim)
    await env.open(bystander)
    env.recording = True
    await env.post(victim, bad_descs)
    if expected_fault is not None:
        victim.expect_kill(expected_fault, addresses(victim, bad_descs),
                           [(bad.x_out, bad.nv * bad.flen_out)])
    env.log.info("context 1 expects fault %s", regs.FAULT_NAMES.get(victim.expected_fault))
    await env.post(bystander, [good])
    await env.wait_done(bystander, LAYER_CYCLES)
    await env.wait_done(victim, LAYER_CYCLES)
    await _quiesce_within(env, victim)
    await env.check_context(victim)
    await env.check_context(bystander)

    # Check that a descriptor refused by validation dispatched no work
    if regs.FAULT_DESC_RSV <= victim.expected_fault <= regs.FAULT_DESC_CHAIN:
        ring = victim.bus(regs.WIN_GRAPH, victim.ring_base)
        stray = [address for _, _, user, address, _ in env.requests
                 if user == victim.stream and not ring <= address < ring + 64 * victim.ring_size]
        assert not stray, (f"context 1 read {len(stray)} times outside its ring after "
                           f"{regs.FAULT_NAMES[victim.expected_fault]}, first at {stray[0]:#x}")
    env.finish()


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_desc_rsv(dut):
    """A reserved descriptor bit faults only its context with DESC_RSV."""
    await _fault_case(dut, 51, lambda env, ctx, desc: [desc.copy(extra_bits={3: 1 << 12})])


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_desc_code(dut):
    """An illegal aggregation code faults only its context with DESC_CODE."""
    await _fault_case(dut, 52, lambda env, ctx, desc: [desc.copy(agg=6)])


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_desc_align(dut):
    """An x_in that is not a multiple of 128 faults only its context with DESC_ALIGN."""
    await _fault_case(dut, 53, lambda env, ctx, desc: [desc.copy(x_in=desc.x_in + 64)])


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_desc_range(dut):
    """flen_in of 1,025 faults only its context with DESC_RANGE."""
    await _fault_case(dut, 54, lambda env, ctx, desc: [desc.copy(flen_in=1025)])


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_desc_chain(dut):
    """A chain whose second descriptor is not posted faults only its context with DESC_CHAIN."""
    await _fault_case(dut, 55, lambda env, ctx, desc: [desc.copy(mlp_next=1, hidden=64)])


def _colptr_outside(env, context, desc):
    graph = context.windows[regs.WIN_GRAPH]
    return [desc.copy(colptr=graph.length + 0x100)]


def _colptr_fault_range(context, descs):
    start = context.bus(regs.WIN_GRAPH, descs[0].colptr)
    return start - start % 64, start + 4 * (descs[0].nv + 1)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_window(dut):
    """A colptr pointer past the graph window faults only its context with WINDOW."""
    await _fault_case(dut, 56, _colptr_outside, regs.FAULT_WINDOW, _colptr_fault_range)


def _inject_rowidx_error(env, context, descs):
    start = context.bus(regs.WIN_GRAPH, descs[0].rowidx)
    env.error_ranges.append((start + 256, start + 320))


def _rowidx_fault_range(context, descs):
    start = context.bus(regs.WIN_GRAPH, descs[0].rowidx) + 256
    return start - 128, start + 64


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_slverr(dut):
    """An SLVERR on one rowidx beat faults only its context with RD_ERR."""
    await _fault_case(dut, 57, lambda env, ctx, desc: [desc], regs.FAULT_RD_ERR,
                      _rowidx_fault_range, setup=_inject_rowidx_error)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_abort(dut):
    """Abort of a running context quiesces within 1,500 cycles while the other completes."""
    env = Env(dut, seed=61)
    await env.start()
    victim = env.context(1, stream=0x311, qos=1, weight=2)
    bystander = env.context(2, stream=0x322, qos=2, weight=2)
    big = gcn_int8(env, victim, 600, 256, 128, 61)
    good = gcn_int8(env, bystander, 200, 128, 64, 62)
    await env.open(victim)
    await env.open(bystander)
    await env.post(victim, [big])
    await env.post(bystander, [good])

    # Abort once the victim has reads in flight
    deadline = env.cycle + 20_000
    while env.cycle < deadline:
        in_flight = sum(port.outstanding(victim.stream) for port in env.ports)
        if in_flight >= 4:
            break
        await ClockCycles(dut.clk, 8)
    env.log.info("aborting context 1 with %d transactions outstanding",
                 sum(port.outstanding(victim.stream) for port in env.ports))
    await env.write_ok(regs.ctx_reg(1, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    await _quiesce_within(env, victim)
    done = await env.read_ok(regs.ctx_reg(1, regs.DONE_COUNT))
    assert done == 0, "the aborted layer completed before the abort; make it larger"
    victim.expect_kill(regs.FAULT_ABORT, (0, 1), [(big.x_out, big.nv * big.flen_out)])
    await env.wait_done(bystander, LAYER_CYCLES)
    await env.check_context(victim)
    await env.check_context(bystander)
    env.finish()


# Corner cases

@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_dependent_layers(dut):
    """Two layers on one context, the second reading the first's output, under slow writes."""
    env = Env(dut, seed=71)
    await env.start()
    for port in env.ports:
        port.set_timing(Timing(read_latency=(20, 40), write_latency=(50, 400), b_gap=0.5))
    context = env.context(4, stream=0x404, qos=0, weight=1)

    # Give feat_in the feat_out region so the second layer reads the first one's rows
    env.alias(context, regs.WIN_FEAT_IN, regs.WIN_FEAT_OUT)
    first = gcn_int8(env, context, 200, 64, 128, 71)
    second = gcn_int8(env, context, 200, 128, 64, 72)
    second = second.copy(x_in=first.x_out)
    await env.open(context)
    await env.post(context, [first, second])
    await env.wait_done(context, 2 * LAYER_CYCLES)
    await env.check_context(context)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_mean_empty_vertex(dut):
    """MEAN without self loop over a graph with vertices that have no in-edges."""
    env = Env(dut, seed=81)
    await env.start()
    context = env.context(0, stream=0x100, qos=0, weight=1)
    nv = 150
    rng = np.random.default_rng(81)
    degree = rng.integers(0, 4, size=nv)
    degree[::7] = 0
    colptr = np.concatenate([[0], np.cumsum(degree)]).astype(np.uint32)
    rowidx = np.concatenate([np.sort(rng.choice(nv, size=d, replace=False)) for d in degree])
    desc = gcn_int8(env, context, nv, 64, 64, 81, graph=(colptr, rowidx.astype(np.uint32)),
                    agg=regs.AGG_MEAN, self_loop=0, act=regs.ACT_NONE)
    await env.open(context)
    await env.post(context, [desc])
    await env.wait_done(context, LAYER_CYCLES)
    await env.check_context(context)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_hub_small_wu_cap(dut):
    """Hubs cut into many work units (WU_CAP 64) while a second context runs."""
    env = Env(dut, seed=91)
    await env.start()
    await env.write_ok(regs.WU_CAP, 64)
    hub_context = env.context(2, stream=0x502, qos=1, weight=1)
    other = env.context(6, stream=0x506, qos=1, weight=1)
    hub_layer = powerlaw_int8(env, hub_context, 200, 64, 64, 91, hubs=2, hub_degree=500)
    plain = gcn_int8(env, other, 150, 64, 64, 92)
    await env.open(hub_context)
    await env.open(other)
    await env.post(hub_context, [hub_layer])
    await env.post(other, [plain])
    await env.wait_done(hub_context, 2 * LAYER_CYCLES)
    await env.wait_done(other, LAYER_CYCLES)
    await env.check_context(hub_context)
    await env.check_context(other)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_flen_1_and_1024(dut):
    """Rows of 1 and 1,024 elements interleaved on two contexts, feat_in windows cut tight."""
    env = Env(dut, seed=101)
    await env.start()
    narrow = env.context(3, stream=0x603, qos=0, weight=1)
    wide = env.context(4, stream=0x604, qos=0, weight=1)
    narrow_layer = gcn_int8(env, narrow, 200, 1, 16, 101)
    wide_layer = gcn_int8(env, wide, 40, 1024, 64, 102)
    env.shrink(narrow, regs.WIN_FEAT_IN)
    env.shrink(wide, regs.WIN_FEAT_IN)
    await env.open(narrow)
    await env.open(wide)
    await env.post(narrow, [narrow_layer])
    await env.post(wide, [wide_layer])
    await env.wait_done(narrow, 2 * LAYER_CYCLES)
    await env.wait_done(wide, LAYER_CYCLES)
    await env.check_context(narrow)
    await env.check_context(wide)
    env.finish()


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_reset_mid_traffic(dut):
    """Reset of the block and memory with reads in flight, then a clean layer after it."""
    env = Env(dut, seed=131)
    await env.start()
    context = env.context(3, stream=0x103, qos=2, weight=4)
    big = gcn_int8(env, context, 400, 256, 64, 131)
    await env.open(context)
    await env.post(context, [big])

    # Reset once reads are outstanding
    deadline = env.cycle + 20_000
    while env.cycle < deadline and sum(port.outstanding() for port in env.ports) < 8:
        await ClockCycles(dut.clk, 8)
    env.log.info("resetting with %d transactions outstanding",
                 sum(port.outstanding() for port in env.ports))
    await env.reset_all()

    # Check that every register is back at its reset value
    for address, (_, reset) in regs.GLOBAL_REGS.items():
        await _check_register(env, address, reset, "global after reset")
    for offset, (_, reset) in regs.CONTEXT_REGS.items():
        await _check_register(env, regs.ctx_reg(3, offset), reset, "context 3 after reset")

    # Run a fresh layer on a fresh context
    fresh = env.context(5, stream=0x205, qos=1, weight=2)
    layer = gcn_int8(env, fresh, 200, 128, 64, 132)
    await env.open(fresh)
    await env.post(fresh, [layer])
    await env.wait_done(fresh, LAYER_CYCLES)
    await env.check_context(fresh)
    env.finish()


# Streaming and write faults

def _overwrite_word(env, context, offset, value):
    env.put(context, regs.WIN_GRAPH, offset, int(value).to_bytes(4, "little"))


def _spoil_colptr(env, context, desc):
    _overwrite_word(env, context, desc.colptr + 4 * 120, 0)
    return [desc]


def _spoil_row_range(env, context, desc):
    _overwrite_word(env, context, desc.rowidx + 4 * 333, desc.nv + 5)
    return [desc]


def _spoil_row_order(env, context, desc):
    # Put a row below its predecessor in a column with at least three edges
    colptr = np.frombuffer(bytes(context.mirror[regs.WIN_GRAPH][desc.colptr:desc.colptr + 4 * (desc.nv + 1)]),
                           dtype="<u4")
    for vertex in range(40, desc.nv):
        if colptr[vertex + 1] - colptr[vertex] >= 3:
            last = int(colptr[vertex + 1]) - 1
            _overwrite_word(env, context, desc.rowidx + 4 * last, 0)
            return [desc]
    raise AssertionError("no column with three edges")


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_colptr(dut):
    """A decreasing colptr entry faults only its context with COLPTR and its address."""
    await _fault_case(dut, 141, _spoil_colptr)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_row_range(dut):
    """A row index at or above nv faults only its context with ROW_RANGE and its address."""
    await _fault_case(dut, 142, _spoil_row_range)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_row_order(dut):
    """A row index below its predecessor faults only its context with ROW_ORDER."""
    await _fault_case(dut, 143, _spoil_row_order)


def _inject_output_error(env, context, descs):
    start = context.bus(regs.WIN_FEAT_OUT, descs[0].x_out) + 4096
    env.error_ranges.append((start, start + 64))


def _output_error_range(context, descs):
    start = context.bus(regs.WIN_FEAT_OUT, descs[0].x_out) + 4096
    return start - 1024 + 64, start + 64


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_wr_err(dut):
    """SLVERR on one output beat faults only its context with WR_ERR and the burst address."""
    await _fault_case(dut, 144, lambda env, ctx, desc: [desc], regs.FAULT_WR_ERR,
                      _output_error_range, setup=_inject_output_error)


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_cq_err(dut):
    """SLVERR on the completion record faults the context with CQ_ERR; DONE_COUNT stays 0."""
    env = Env(dut, seed=145)
    await env.start()
    context = env.context(1, stream=0x311, qos=1, weight=2)
    bystander = env.context(2, stream=0x322, qos=2, weight=2)
    layer = gcn_int8(env, context, 200, 128, 64, 145)
    good = gcn_int8(env, bystander, 200, 128, 64, 146)
    record = context.bus(regs.WIN_FEAT_OUT, context.cq_base)
    env.error_ranges.append((record, record + 64))
    await env.open(context)
    await env.open(bystander)
    await env.post(context, [layer])
    await env.post(bystander, [good])

    # Expect the record to be refused, so its bytes keep the fill and the layer does not count
    context.expect_kill(regs.FAULT_CQ_ERR, (record, record + 1))
    await env.wait_done(bystander, LAYER_CYCLES)
    await env.wait_done(context, LAYER_CYCLES, count=1)
    await _quiesce_within(env, context)
    await env.check_context(context)
    await env.check_context(bystander)
    env.finish()


def _inject_last_row_error(env, context, descs):
    desc = descs[0]
    start = context.bus(regs.WIN_FEAT_IN, desc.x_in + (desc.nv - 1) * desc.flen_in)
    env.error_ranges.append((start, start + desc.flen_in))


def _last_row_range(context, descs):
    desc = descs[0]
    start = context.bus(regs.WIN_FEAT_IN, desc.x_in + (desc.nv - 1) * desc.flen_in)
    return start - start % 128, start + desc.flen_in


@cocotb.test(timeout_time=cycles_ns(2 * LAYER_CYCLES + 20_000), timeout_unit="ns")
async def test_fault_last_gather(dut):
    """SLVERR on the feature row of the last vertex faults only its context with RD_ERR."""
    await _fault_case(dut, 147, lambda env, ctx, desc: [desc], regs.FAULT_RD_ERR,
                      _last_row_range, setup=_inject_last_row_error)
