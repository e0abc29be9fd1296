"""Command unit tests: validation, work units, scheduling"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import cmd_model as model
from cmd_env import Env, decode_info, random_colptr

COLPTR_BASE = 0x200000
LAYER_STRIDE = 0x8000
CHECKER = "u_cmd_checker"

UNIT_KEYS = ("first_vertex", "num_vertex", "end_vertex", "first_edge", "num_edge", "hub",
             "hub_first", "hub_last", "layer_last", "agg_est", "agg_bound", "charge", "rd_beats")


def colptr_offset(ctx, layer):
    return COLPTR_BASE + (ctx * 8 + layer) * LAYER_STRIDE


async def post_layers(env, ctx, layers, start=0):
    """Write descriptors and colptr arrays, then ring the doorbell once."""
    index = start
    for desc, colptr in layers:
        env.write_desc(ctx, index, desc)
        if colptr is not None:
            env.write_words(model.field(desc, "colptr"), colptr)
        index = (index + 1) % env.ring_size[ctx]
    await env.doorbell(ctx, index)
    return index


async def start_env(dut, seed, *, latency=(20, 60), ready_rate=1.0, **settings):
    """Start the bench models with the given settings, and a random source of the same seed."""
    env = Env(dut, seed=seed, latency=latency, ready_rate=ready_rate)
    for name, value in settings.items():
        assert hasattr(env, name), f"the bench has no setting {name}"
        setattr(env, name, value)
    await env.start()
    return env, random.Random(seed)


async def open_and_post(env, ctx, weight, layers):
    """Open a context with its weight and post its layers."""
    await env.open_ctx(ctx, weight)
    return await post_layers(env, ctx, layers)


def plan_of(env, desc, colptr, ctx=None):
    """Work units of a layer as the model plans them, with the read bucket of ctx if given."""
    if ctx is None:
        return model.plan_layer(desc, colptr, env.wu_cap)
    return model.plan_layer(desc, colptr, env.wu_cap, env.rd_rate[ctx], env.rd_depth[ctx])


def check_layer(env, got, desc, colptr, what, ctx=None):
    """Compare dispatched work units with the model's plan of their layer."""
    expected = plan_of(env, desc, colptr, ctx)
    compare_units(env.dut._log, got, expected, desc, what)
    return expected


async def expect_layer(env, units, desc, colptr, limit, what):
    """Wait until a layer's work units are dispatched, then compare them with the model."""
    expected = plan_of(env, desc, colptr)
    await env.wait_for(lambda: len(units()) == len(expected), limit, what)
    compare_units(env.dut._log, units(), expected, desc, what)
    return expected


def check_checker(dut):
    failures = int(getattr(dut, CHECKER).failures.value)
    assert failures == 0, f"bound checker reported {failures} failures"


def units_of(env, ctx):
    return [u for u in env.units if u["ctx"] == ctx]


def compare_units(log, got, expected, desc, what):
    """Compare dispatched work units with the model, field by field."""
    for number, (unit, want) in enumerate(zip(got, expected)):
        if any(unit[key] != want[key] for key in UNIT_KEYS):
            log.error("%s: unit %d differs: got %s, model %s", what, number,
                      {k: unit[k] for k in UNIT_KEYS}, {k: want[k] for k in UNIT_KEYS})
            break
    assert len(got) == len(expected), f"{what}: {len(got)} work units, model has {len(expected)}"
    for number, (unit, want) in enumerate(zip(got, expected)):
        for key in UNIT_KEYS:
            assert unit[key] == want[key], \
                f"{what}: unit {number} {key} = {unit[key]}, model {want[key]} ({unit} vs {want})"
        assert unit["desc"] == desc, f"{what}: unit {number} carries another descriptor"
        if want["grid_end"] or want["layer_last"]:
            assert unit["iv_close"], f"{what}: unit {number} ends an interval without IV_CLOSE"
    log.info("%s: %d work units match the model", what, len(got))


def check_intervals(env, vmax_of_seq):
    """Intervals are runs of one context, one half, one base, within V_MAX rows."""
    open_unit = None
    for unit in env.units:
        if open_unit is None:
            assert unit["iv_first"], f"unit without IV_FIRST outside an interval: {unit}"
            open_unit = unit
        else:
            assert not unit["iv_first"], "IV_FIRST inside an open interval"
            assert unit["ctx"] == open_unit["ctx"], "intervals of two contexts interleave"
            assert unit["half"] == open_unit["half"], "half changed inside an interval"
        assert unit["iv_base"] == open_unit["first_vertex"], "IV_BASE is not the interval's first vertex"
        vmax = vmax_of_seq(unit["ctx"], unit["layer_seq"])
        assert unit["end_vertex"] - unit["iv_base"] <= vmax, \
            f"interval from {unit['iv_base']} reaches {unit['end_vertex']}, V_MAX {vmax}"
        if unit["iv_close"]:
            open_unit = None


@cocotb.test()
async def test_reset_state(dut):
    """Idle after reset, and a doorbell in the first cycle after reset is taken."""
    env, _ = await start_env(dut, 11)
    dut.db_valid.value = 1
    dut.db_ctx.value = 0
    dut.db_tail.value = 1
    env.open = 1
    env.drive_config()
    await RisingEdge(dut.clk)
    dut.db_valid.value = 0
    assert int(dut.m_wu_valid.value) == 0 and int(dut.fault_valid.value) == 0
    desc = model.make_desc(nv=4, colptr=colptr_offset(0, 0))
    env.write_desc(0, 0, desc)
    env.write_words(colptr_offset(0, 0), [0, 1, 2, 3, 4])
    await env.wait_for(lambda: len(env.units) == 1, 2000, "the work unit of the first doorbell")
    assert int(dut.ring_head.value) & 0xFFFF == 1, "ring head did not advance"
    dut._log.info("doorbell in the first cycle after reset ran its layer")
    check_checker(dut)


BAD_DESCRIPTORS = [
    ("reserved bit in word 0", dict(rsv=[(0, 3, 1)]), model.DESC_RSV),
    ("reserved bits in word 6", dict(rsv=[(6, 24, 8)]), model.DESC_RSV),
    ("aggregation code 5", dict(agg=5), model.DESC_CODE),
    ("SUM_COEF under sampled", dict(agg=1, sampled=1, samples=4), model.DESC_CODE),
    ("chained on a first descriptor", dict(chained=1), model.DESC_CODE),
    ("x_in not 128-aligned", dict(x_in=0x40), model.DESC_ALIGN),
    ("colptr not 4-aligned", dict(colptr=0x1002), model.DESC_ALIGN),
    ("selfcoef odd", dict(selfcoef=0xA001), model.DESC_ALIGN),
    ("nv zero", dict(nv=0), model.DESC_RANGE),
    ("flen_in 1025", dict(flen_in=1025), model.DESC_RANGE),
    ("flen_out zero", dict(flen_out=0), model.DESC_RANGE),
    ("samples 65", dict(sampled=1, samples=65), model.DESC_RANGE),
    ("samples without sampled", dict(samples=3), model.DESC_RANGE),
    ("hidden without mlp_next", dict(hidden=16), model.DESC_RANGE),
    ("readout last at nv", dict(readout=1, ro_first=0, ro_last=16), model.DESC_RANGE),
    ("agg_shift 48", dict(agg_shift=48), model.DESC_RANGE),
    ("reserved beats code", dict(rsv=[(0, 12, 1)], agg=6), model.DESC_RSV),
    ("misaligned beats range", dict(x_out=0x20, nv=0), model.DESC_ALIGN),
]


@cocotb.test()
async def test_validation(dut):
    """Each illegal descriptor faults its context with the first failing code and its address."""
    env, _ = await start_env(dut, 12)
    for batch in range(0, len(BAD_DESCRIPTORS), 4):
        cases = BAD_DESCRIPTORS[batch:batch + 4]
        env.faults.clear()
        env.units.clear()
        for slot, (name, fields, code) in enumerate(cases):
            ctx = 2 * slot
            assert model.check_desc(model.make_desc(**fields)) == code, f"model disagrees on {name}"
            await env.open_ctx(ctx)
            # A good layer first, then the bad one, so the fault address is of ring entry 1
            good = model.make_desc(nv=8, colptr=colptr_offset(ctx, 0))
            bad = model.make_desc(**fields)
            await post_layers(env, ctx, [(good, list(range(9))), (bad, None)])
        await env.wait_for(lambda: len(env.faults) == len(cases), 3000, "validation faults")
        for slot, (name, fields, code) in enumerate(cases):
            ctx = 2 * slot
            fault = [f for f in env.faults if f["ctx"] == ctx]
            assert len(fault) == 1, f"{name}: {len(fault)} faults"
            want_addr = env.bus_address(env.ring_base[ctx] + 64)
            assert fault[0]["code"] == code, f"{name}: code {fault[0]['code']:#x}, expected {code:#x}"
            assert fault[0]["addr"] == want_addr, f"{name}: address {fault[0]['addr']:#x}, expected {want_addr:#x}"
            dut._log.info("%s: fault %#x at %#x", name, code, want_addr)
        await env.cycles(200)
        for slot, (name, fields, code) in enumerate(cases):
            ctx = 2 * slot
            layers = {u["layer_seq"] for u in units_of(env, ctx)}
            assert layers == {0}, f"{name}: work of the faulting descriptor was dispatched ({layers})"
            await env.kill_ctx(ctx)
        await env.wait_for(lambda: all(env.idle(2 * s) for s in range(len(cases))), 100, "idle after kill")
        for slot in range(len(cases)):
            await env.close_ctx(2 * slot)
    check_checker(dut)


@cocotb.test()
async def test_validation_word2(dut):
    """Word 2 bits 31..27 are reserved and bits 15..11 hold out_shift, as the specification's table gives them."""
    env, _ = await start_env(dut, 18)
    await env.open_ctx(0)
    await env.open_ctx(1)
    reserved = model.make_desc(rsv=[(2, 27, 5)])
    shifted = model.make_desc(nv=8, out_shift=31, colptr=colptr_offset(1, 0))
    await post_layers(env, 0, [(reserved, None)])
    await post_layers(env, 1, [(shifted, list(range(9)))])
    await env.cycles(3000)
    faults = {f["ctx"]: f["code"] for f in env.faults}
    assert faults.get(0) == model.DESC_RSV, f"word 2 bits 31..27 set gave faults {faults}"
    assert 1 not in faults, f"out_shift 31 in word 2 bits 15..11 faulted context 1 ({faults[1]:#x})"
    check_checker(dut)


@cocotb.test()
async def test_chain(dut):
    """A chained pair runs as one layer; a missing or inconsistent second faults with the first's address."""
    env, _ = await start_env(dut, 13)
    first = model.make_desc(nv=20, mlp_next=1, hidden=32, flen_out=32, colptr=colptr_offset(0, 0))
    second = model.make_desc(nv=20, chained=1, flen_in=32, colptr=colptr_offset(0, 0))
    third = model.make_desc(nv=6, colptr=colptr_offset(0, 1))
    colptr = list(range(21))
    await open_and_post(env, 0, 1, [(first, colptr), (second, None), (third, list(range(7)))])
    await env.wait_for(lambda: any(u["layer_last"] and u["layer_seq"] == 1 for u in env.units), 5000,
                       "both layers")
    got = units_of(env, 0)
    assert {u["ring_idx"] for u in got if u["layer_seq"] == 0} == {0}
    assert {u["ring_idx"] for u in got if u["layer_seq"] == 1} == {2}, "layer after the chain is not ring entry 2"
    assert int(dut.ring_head.value) & 0xFFFF == 3
    assert not env.faults, f"unexpected faults {env.faults}"
    for unit in got:
        want = second if unit["layer_seq"] == 0 else 0
        assert unit["desc2"] == want, f"layer {unit['layer_seq']}: DESC2 is not the chained descriptor or zero"
    dut._log.info("chained pair ran as one layer with its second descriptor in DESC2, next layer is ring "
                  "entry 2 with DESC2 zero")

    # Second entry not posted
    first1 = model.make_desc(nv=20, mlp_next=1, hidden=32, flen_out=32, colptr=colptr_offset(1, 0))
    await open_and_post(env, 1, 1, [(first1, colptr)])
    # Second with another nv
    first2 = model.make_desc(nv=20, mlp_next=1, hidden=32, flen_out=32, colptr=colptr_offset(2, 0))
    second2 = model.make_desc(nv=21, chained=1, flen_in=32)
    await open_and_post(env, 2, 1, [(first2, colptr), (second2, None)])
    # Second with mlp_next set
    second3 = model.make_desc(nv=20, chained=1, flen_in=32, mlp_next=1, hidden=8)
    await open_and_post(env, 3, 1, [(first2, colptr), (second3, None)])
    # Second not marked chained
    second4 = model.make_desc(nv=20, flen_in=32)
    await open_and_post(env, 4, 1, [(first2, colptr), (second4, None)])
    # First with flen_out other than hidden
    first5 = model.make_desc(nv=20, mlp_next=1, hidden=32, flen_out=16, colptr=colptr_offset(5, 0))
    await open_and_post(env, 5, 1, [(first5, colptr), (second, None)])
    await env.wait_for(lambda: len(env.faults) == 5, 3000, "chain faults")
    for ctx in (1, 2, 3, 4, 5):
        fault = [f for f in env.faults if f["ctx"] == ctx][0]
        assert fault["code"] == model.DESC_CHAIN, f"context {ctx}: code {fault['code']:#x}"
        assert fault["addr"] == env.bus_address(env.ring_base[ctx]), f"context {ctx}: address {fault['addr']:#x}"
        assert not units_of(env, ctx), f"context {ctx} dispatched work of a bad chain"
    dut._log.info("missing and inconsistent chains fault DESC_CHAIN at the first descriptor")

    # The second descriptor's own checks fault at its own address
    second6 = model.make_desc(nv=20, chained=1, flen_in=32, agg=7)
    await open_and_post(env, 6, 1, [(first2, colptr), (second6, None)])
    await env.wait_for(lambda: any(f["ctx"] == 6 for f in env.faults), 3000, "the second's own fault")
    fault = [f for f in env.faults if f["ctx"] == 6][0]
    want = env.bus_address(env.ring_base[6] + 64)
    assert fault["code"] == model.DESC_CODE and fault["addr"] == want, \
        f"second descriptor fault {fault['code']:#x} at {fault['addr']:#x}, expected DESC_CODE at {want:#x}"
    dut._log.info("an illegal second descriptor faults DESC_CODE at its own address")
    check_checker(dut)


def layer_set(rng, ctx, count):
    """Random layers of one context, with hubs, empty vertices and a sampled layer."""
    layers = []
    for layer in range(count):
        nv = rng.randint(30, 400)
        kind = layer % 3
        hubs = {rng.randrange(nv): rng.randint(100, 300) for _ in range(2)} if kind == 0 else {}
        flen_in = rng.choice([16, 128, 500, 602, 1024])
        if kind == 2:
            desc = model.make_desc(nv=nv, sampled=1, samples=rng.randint(1, 30), agg=model.AGG_MEAN,
                                   self_loop=1, flen_in=flen_in, colptr=colptr_offset(ctx, layer),
                                   fmt=rng.randrange(2))
            colptr = None
        else:
            colptr = random_colptr(rng, nv, rng.randint(1, 20), hubs, start=rng.randint(0, 1000))
            desc = model.make_desc(nv=nv, self_loop=rng.randrange(2), flen_in=flen_in,
                                   flen_out=rng.choice([16, 64, 200]), colptr=colptr_offset(ctx, layer)
                                   + 4 * rng.randrange(32), fmt=rng.randrange(2),
                                   agg=rng.choice([model.AGG_SUM, model.AGG_SUM_COEF, model.AGG_MAX]),
                                   rowidx=0x8000 + 4 * rng.randrange(64), coef=0x9000 + 4 * rng.randrange(64),
                                   selfcoef=0xA000 + 2 * rng.randrange(64))
        layers.append((desc, colptr))
    return layers


@cocotb.test()
async def test_work_units(dut):
    """Random layers on three contexts: work units, intervals and the layer barrier against the model."""
    env, rng = await start_env(dut, 14, latency=(5, 80), ready_rate=0.7, slots=3, wu_cap=64, quantum=128)
    plans = {}
    for ctx, weight in ((1, 1), (4, 2), (6, 3)):
        layers = layer_set(rng, ctx, 4)
        plans[ctx] = layers
        await open_and_post(env, ctx, weight, layers)
    expected_total = 0
    expected = {}
    for ctx, layers in plans.items():
        for seq, (desc, colptr) in enumerate(layers):
            units = plan_of(env, desc, colptr)
            expected[(ctx, seq)] = units
            expected_total += len(units)
    dut._log.info("waiting for %d work units on three contexts", expected_total)
    for _ in range(400):
        if len(env.units) == expected_total and len(env.dones) == 12:
            break
        await env.cycles(1000)
    dut._log.info("%d of %d work units and %d of 12 completions after %d cycles", len(env.units),
                  expected_total, len(env.dones), env.cycle)
    if len(env.units) != expected_total:
        plan, sched = dut.u_plan, dut.u_sched
        dut._log.error("planner engine %d on context %d, setup step %d; turn of context %d in state %d; "
                       "queues valid %#x; faults %s", int(plan.engine_reg.value), int(plan.act_reg.value),
                       int(plan.setup_reg.value), int(sched.turn_reg.value), int(sched.state_reg.value),
                       int(dut.u_sched.q_valid.value), env.faults)
    for ctx, layers in plans.items():
        for seq, (desc, colptr) in enumerate(layers):
            got = [u for u in units_of(env, ctx) if u["layer_seq"] == seq]
            compare_units(dut._log, got, expected[(ctx, seq)], desc, f"context {ctx} layer {seq}")
            assert {u["ring_idx"] for u in got} == {seq}
            if seq:
                done = [c for x, c in env.dones if x == ctx][seq - 1]
                assert got[0]["cycle"] > done, f"context {ctx} layer {seq} passed the barrier"

    def vmax(ctx, seq):
        desc = plans[ctx][seq][0]
        hidden = model.field(desc, "hidden") if model.field(desc, "mlp_next") else 0
        return model.vmax_of(model.field(desc, "flen_in"), hidden)

    check_intervals(env, vmax)
    assert not env.faults, f"unexpected faults {env.faults}"
    dut._log.info("work units, intervals and barriers match on %d units", len(env.units))
    check_checker(dut)


async def check_colptr_fault(dut, seed, ctx, offset):
    """A decreasing colptr entry faults COLPTR with its bus address and the context goes idle after the kill."""
    env, rng = await start_env(dut, seed)
    colptr = random_colptr(rng, 300, 4)
    bad = 217
    colptr[bad] = colptr[bad - 1] - 1
    desc = model.make_desc(nv=300, colptr=offset)
    await open_and_post(env, ctx, 1, [(desc, colptr)])
    await env.wait_for(lambda: env.faults, 5000, "the colptr fault")
    fault = env.faults[0]
    want = env.bus_address(offset + 4 * bad)
    assert fault["code"] == model.COLPTR and fault["addr"] == want, \
        f"fault {fault['code']:#x} at {fault['addr']:#x}, expected COLPTR at {want:#x}"
    dut._log.info("COLPTR fault at %#x", want)
    await env.kill_ctx(ctx)
    await env.wait_for(lambda: env.idle(ctx), 100, "idle after the kill")
    units = units_of(env, ctx)
    assert all(u["first_vertex"] + u["num_vertex"] <= bad for u in units), "a unit past the bad entry was dispatched"
    assert not any(u["layer_last"] for u in units)
    check_checker(dut)


@cocotb.test()
async def test_colptr_fault(dut):
    """A decreasing colptr entry faults COLPTR with its bus address and the context goes idle after the kill."""
    await check_colptr_fault(dut, 15, 3, colptr_offset(3, 0) + 8)


@cocotb.test()
async def test_fault_layer(dut):
    """A colptr fault of the second layer of a context carries layer 1, and so do its colptr reads."""
    env, rng = await start_env(dut, 19)
    good = random_colptr(rng, 200, 4)
    bad_colptr = random_colptr(rng, 200, 4)
    bad = 150
    bad_colptr[bad] = bad_colptr[bad - 1] - 1
    first = model.make_desc(nv=200, colptr=colptr_offset(2, 0))
    second = model.make_desc(nv=200, colptr=colptr_offset(2, 1))
    await open_and_post(env, 2, 1, [(first, good), (second, bad_colptr)])
    await env.wait_for(lambda: env.faults, 20000, "the colptr fault of the second layer")
    fault = env.faults[0]
    assert fault["code"] == model.COLPTR, f"fault {fault['code']:#x}"
    assert fault["layer"] == 1, f"COLPTR of the second layer tagged layer {fault['layer']}"
    plan_layer = (int(dut.plan_layer.value) >> (3 * 2)) & 7
    assert plan_layer == 1, f"colptr reads of the second layer show layer {plan_layer}"
    dut._log.info("COLPTR of the second layer carries layer 1")
    await env.kill_ctx(2)
    await env.wait_for(lambda: env.idle(2), 100, "idle after the kill")
    check_checker(dut)


@cocotb.test()
async def test_kill(dut):
    """A kill in mid-layer drops the context within a few cycles while another runs to the end."""
    env, rng = await start_env(dut, 16, wu_cap=64)
    layers = {}
    for ctx in (0, 5):
        colptr = random_colptr(rng, 1500, 6)
        desc = model.make_desc(nv=1500, self_loop=1, colptr=colptr_offset(ctx, 0))
        layers[ctx] = (desc, colptr)
        await open_and_post(env, ctx, 2, [layers[ctx]])
    await env.wait_for(lambda: len(units_of(env, 5)) > 40, 20000, "context 5 under way")
    await env.kill_ctx(5)
    kill_cycle = env.cycle
    await env.wait_for(lambda: env.idle(5), 50, "idle after the kill")
    dut._log.info("context 5 idle %d cycles after the kill", env.cycle - kill_cycle)
    assert all(u["cycle"] <= kill_cycle + 1 for u in units_of(env, 5)), "work dispatched after the kill"
    expected = await expect_layer(env, lambda: units_of(env, 0), layers[0][0], layers[0][1], 100000,
                                  "context 0 beside the kill")

    # Reopen the killed context and run a fresh layer on it
    await env.close_ctx(5)
    env.units.clear()
    colptr = random_colptr(rng, 200, 3)
    desc = model.make_desc(nv=200, colptr=colptr_offset(5, 1))
    await open_and_post(env, 5, 1, [(desc, colptr)])
    await expect_layer(env, lambda: units_of(env, 5), desc, colptr, 50000, "reopened context 5")
    assert {u["layer_seq"] for u in units_of(env, 5)} == {0}, "layer sequence did not restart"
    check_checker(dut)


WEIGHTS = [1, 1, 1, 1, 2, 2, 4, 4]
FAIR_QUANTUM = 64
FAIR_CYCLES = 40000
FAIR_WARMUP = 2000
FAIR_TARGET = 0.05


def turns_of(window):
    """Work units per turn of each context, taken as runs of consecutive dispatches."""
    runs = []
    for unit in window:
        if runs and runs[-1][0] == unit["ctx"]:
            runs[-1][1] += 1
        else:
            runs.append([unit["ctx"], 1])
    return {ctx: [n for c, n in runs if c == ctx] for ctx in range(8)}


@cocotb.test()
async def test_fairness(dut):
    """Eight backlogged contexts weighted 1,1,1,1,2,2,4,4: edge shares over 40,000 cycles and the wait bound."""
    env, rng = await start_env(dut, 17, latency=(20, 60), quantum=FAIR_QUANTUM, wu_cap=64)
    for ctx, weight in enumerate(WEIGHTS):
        # Size each layer to outlast the window at its weight's share of the engine
        nv = 2000 + 2500 * weight
        colptr = random_colptr(rng, nv, 7, empty_rate=0.0)
        desc = model.make_desc(nv=nv, self_loop=1, flen_in=16, flen_out=16, colptr=colptr_offset(ctx, 0))
        await open_and_post(env, ctx, weight, [(desc, colptr)])
    await env.cycles(FAIR_WARMUP)
    start = env.cycle
    await env.cycles(FAIR_CYCLES)
    stop = env.cycle
    window = [u for u in env.units if start <= u["cycle"] < stop]
    assert not any(u["layer_last"] for u in env.units), "a layer ended inside the window, so a context was not backlogged"
    edges = [sum(u["num_edge"] for u in window if u["ctx"] == c) for c in range(8)]
    total = sum(edges)
    worst = 0.0
    for ctx, weight in enumerate(WEIGHTS):
        share = edges[ctx] / total
        target = weight / sum(WEIGHTS)
        error = share / target - 1
        worst = max(worst, abs(error))
        dut._log.info("context %d weight %d: %d edges, share %.4f, target %.4f, error %+.2f%%",
                      ctx, weight, edges[ctx], share, target, 100 * error)

    # Wait bound of the specification, with C the largest charge dispatched
    charge = max(max(u["charge"] for u in env.units), 1)
    slots = 8
    worst_wait = {}
    for ctx in range(8):
        cycles = [u["cycle"] for u in env.units if u["ctx"] == ctx and u["cycle"] >= FAIR_WARMUP // 2]
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        worst_wait[ctx] = max(gaps)
        rounds = -(-charge // (WEIGHTS[ctx] * FAIR_QUANTUM))
        bound = rounds * sum(w * FAIR_QUANTUM + charge for j, w in enumerate(WEIGHTS) if j != ctx) + slots * charge
        dut._log.info("context %d: longest wait %d cycles, bound %d", ctx, worst_wait[ctx], bound)
        assert worst_wait[ctx] <= bound, f"context {ctx} waited {worst_wait[ctx]} cycles, bound {bound}"
    turns = turns_of(window)
    for ctx in range(8):
        lengths = turns[ctx]
        dut._log.info("context %d: %d turns, %.1f work units per turn", ctx, len(lengths),
                      sum(lengths) / max(1, len(lengths)))
    dut._log.info("%d edges dispatched in %d cycles, worst share error %.2f%% (target %.0f%%)",
                  total, FAIR_CYCLES, 100 * worst, 100 * FAIR_TARGET)
    check_checker(dut)
    assert worst <= FAIR_TARGET, f"share error {100 * worst:.2f}% above {100 * FAIR_TARGET:.0f}%"


@cocotb.test()
async def test_read_limited_shares(dut):
    """Eight read-limited contexts weighted 1,1,1,1,2,2,4,4: edge shares within 5% of the weights.

    Rate 8, depth 512 and INT8 16 to 16 with eight in-edges and a self loop give work units of
    63 terms and 71 to 74 beats of bound, so a weight-4 turn of four or five units fits a full
    bucket.
    """
    env, rng = await start_env(dut, 41, latency=(20, 60), quantum=FAIR_QUANTUM, wu_cap=64,
                               read_fraction=0.5)
    for ctx, weight in enumerate(WEIGHTS):
        # Size each layer to outlast the window at its weight's share of the engine
        nv = 2000 + 2500 * weight
        colptr = [8 * v for v in range(nv + 1)]
        env.set_read_bucket(ctx, 8, 512)
        desc = model.make_desc(nv=nv, self_loop=1, agg=model.AGG_SUM_COEF, flen_in=16, flen_out=16,
                               colptr=colptr_offset(ctx, 0))
        await open_and_post(env, ctx, weight, [(desc, colptr)])
    await env.cycles(FAIR_WARMUP)
    start = env.cycle
    dut._log.info("measuring dispatched edges from cycle %d for %d cycles", start, FAIR_CYCLES)
    await env.cycles(FAIR_CYCLES)
    window = [u for u in env.units if start <= u["cycle"] < env.cycle]
    assert not any(u["layer_last"] for u in env.units), "a layer ended, so a context was not backlogged"

    # Report shares and turns against the weights
    edges = [sum(u["num_edge"] for u in window if u["ctx"] == c) for c in range(8)]
    total = sum(edges)
    turns = turns_of(window)
    worst = 0.0
    for ctx, weight in enumerate(WEIGHTS):
        lengths = turns[ctx]
        target = weight / sum(WEIGHTS)
        error = edges[ctx] / total / target - 1
        worst = max(worst, abs(error))
        dut._log.info("context %d weight %d: %d edges, share %.4f, target %.4f (%+.1f%%), "
                      "%d turns of %.2f units", ctx, weight, edges[ctx], edges[ctx] / total, target,
                      100 * error, len(lengths), sum(lengths) / max(1, len(lengths)))
    largest = max(u["rd_beats"] for u in env.units)
    dut._log.info("%d edges dispatched in %d cycles, largest bound %d beats, worst share error "
                  "%.2f%% (target %.0f%%)", total, FAIR_CYCLES, largest, 100 * worst, 100 * FAIR_TARGET)
    for ctx in (0, 6):
        check_read_rate(env, ctx)
    check_checker(dut)
    assert worst <= FAIR_TARGET, f"share error {100 * worst:.2f}% above {100 * FAIR_TARGET:.0f}%"


async def slow_context_ratio(dut, seed, cost):
    """Run two equal contexts, context 2 taking cost times its estimate, and return the ratio
    of their dispatched edges over 20,000 cycles."""
    env, rng = await start_env(dut, seed, quantum=256, wu_cap=256, cost={2: cost})
    # Degrees near 60 make every work unit bound by its aggregation estimate
    for ctx in (2, 3):
        colptr = random_colptr(rng, 3000, 60, empty_rate=0.0)
        desc = model.make_desc(nv=3000, self_loop=1, flen_in=16, flen_out=16, colptr=colptr_offset(ctx, 0))
        await open_and_post(env, ctx, 1, [(desc, colptr)])
    await env.cycles(2000)
    start = env.cycle
    await env.cycles(20000)
    window = [u for u in env.units if u["cycle"] >= start]
    edges = {ctx: sum(u["num_edge"] for u in window if u["ctx"] == ctx) for ctx in (2, 3)}
    dut._log.info("edges: slow context %d, normal context %d", edges[2], edges[3])
    return edges[2] / edges[3]


class Measured:
    """Engine cycles of a work unit as a function of its aggregation estimate.

    The bench's engine multiplies each estimate by a context's cost, so this object stands in
    for the cost and returns exact cycle counts around twice the estimate.
    """

    def __init__(self, cycles_of):
        self.cycles_of = cycles_of

    def __rmul__(self, estimate):
        return self.cycles_of(estimate)


def retire_correction(unit, cycles):
    """Charge added at retire: the measured cycles beyond twice the aggregation estimate."""
    if not unit["agg_bound"]:
        return 0
    return max(0, cycles - 2 * unit["agg_est"])


CORRECTION_CASES = {
    # context: (case, measured cycles of a unit of estimate e)
    1: ("just below twice the estimate", lambda e: 2 * e - 1),
    2: ("at twice the estimate", lambda e: 2 * e),
    3: ("above twice the estimate", lambda e: 2 * e + e // 2),
}
CORRECTION_NORMAL = 0
CORRECTION_QUANTUM = 64
CORRECTION_CYCLES = 40000


@cocotb.test()
async def test_retire_correction(dut):
    """Units just below, at and above twice their estimate are charged the cycles beyond twice it.

    Four contexts of weight 1 are backlogged: one runs its units at their estimate, the others
    at 2e - 1, 2e and 2.5e cycles. Deficit round-robin gives every context the same charge, so
    each context's dispatched charge plus the corrections the rule gives its units (none below
    and at 2e, e / 2 at 2.5e) must match the normal context's charge, within one turn of credit
    and one unit at each end of the span.
    """
    cost = {ctx: Measured(cycles_of) for ctx, (_, cycles_of) in CORRECTION_CASES.items()}
    env, rng = await start_env(dut, 19, quantum=CORRECTION_QUANTUM, wu_cap=64, cost=cost)

    # Degrees of 0 to 40 keep every unit below the cap of 64 terms and bound by aggregation
    contexts = [CORRECTION_NORMAL] + list(CORRECTION_CASES)
    for ctx in contexts:
        colptr = random_colptr(rng, 4000, 20, empty_rate=0.0)
        desc = model.make_desc(nv=4000, self_loop=1, flen_in=16, flen_out=16, colptr=colptr_offset(ctx, 0))
        await open_and_post(env, ctx, 1, [(desc, colptr)])
    await env.cycles(2000)
    start = env.cycle
    await env.cycles(CORRECTION_CYCLES)
    window = [u for u in env.units if start <= u["cycle"] < env.cycle]
    assert not any(u["layer_last"] for u in env.units), "a layer ended, so a context was not backlogged"
    assert all(u["agg_bound"] for u in window), "a unit was bound by its combination estimate"

    # Sum each context's charge with the corrections the specification gives its units
    charged = {}
    for ctx in contexts:
        units = [u for u in window if u["ctx"] == ctx]
        assert units, f"context {ctx} dispatched nothing in the span"
        cycles_of = CORRECTION_CASES[ctx][1] if ctx in CORRECTION_CASES else (lambda e: e)
        corrections = sum(retire_correction(u, cycles_of(u["agg_est"])) for u in units)
        charged[ctx] = sum(u["charge"] for u in units) + corrections
        edges = sum(u["num_edge"] for u in units)
        case = CORRECTION_CASES[ctx][0] if ctx in CORRECTION_CASES else "at the estimate"
        dut._log.info("context %d (%s): %d units, %d edges, charge %d, corrections %d by the rule",
                      ctx, case, len(units), edges, charged[ctx] - corrections, corrections)

    # Allow one turn of credit and the largest charge with its correction at each end
    largest = max(u["charge"] for u in window)
    slack = 2 * (CORRECTION_QUANTUM + largest) + 2 * max(retire_correction(u, 3 * u["agg_est"]) for u in window)
    reference = charged[CORRECTION_NORMAL]
    problems = []
    normal_edges = sum(u["num_edge"] for u in window if u["ctx"] == CORRECTION_NORMAL)
    for ctx, (case, _) in CORRECTION_CASES.items():
        edges = sum(u["num_edge"] for u in window if u["ctx"] == ctx)
        dut._log.info("%s: charge with corrections %d against %d of the normal context (slack %d), "
                      "edge ratio %.3f", case, charged[ctx], reference, slack, edges / normal_edges)
        if abs(charged[ctx] - reference) > slack:
            problems.append(f"{case}: charge with the rule's corrections {charged[ctx]}, normal context "
                            f"{reference}, slack {slack}")

    # Between two dispatches of a context, the others dispatch at most k rounds of charge, where
    # k grows by the corrections of that context still pending at the first dispatch or arriving
    # before the second. A pending correction arrived after the turn of the first dispatch
    # started, so every correction after the last other context's dispatch before that turn counts.
    rounds_charge = {ctx: sum(CORRECTION_QUANTUM + largest for other in contexts if other != ctx)
                     for ctx in contexts}
    turn_start = {}
    previous_other = 0
    for index, unit in enumerate(env.units):
        if index and env.units[index - 1]["ctx"] != unit["ctx"]:
            previous_other = env.units[index - 1]["cycle"]
        turn_start[id(unit)] = previous_other if index else 0
    for ctx in contexts:
        cycles_of = CORRECTION_CASES[ctx][1] if ctx in CORRECTION_CASES else (lambda e: e)
        own = [u for u in env.units if u["ctx"] == ctx]
        worst = (0.0, None)
        for earlier, later in zip(own, own[1:]):
            if earlier["cycle"] < start or later["cycle"] >= env.cycle:
                continue
            others = sum(u["charge"] for u in env.units
                         if u["ctx"] != ctx and earlier["cycle"] < u["cycle"] < later["cycle"])
            arrived = sum(retire_correction(u, cycles_of(u["agg_est"])) for u in own
                          if turn_start[id(earlier)] < u.get("retired", 1 << 40) <= later["cycle"])
            rounds = -(-largest // CORRECTION_QUANTUM) + -(-arrived // CORRECTION_QUANTUM)
            bound = rounds * rounds_charge[ctx]
            if others / bound > worst[0]:
                worst = (others / bound, (earlier["cycle"], later["cycle"], others, bound, arrived))
        dut._log.info("context %d: worst gap %s (cycles, others' charge, bound, corrections "
                      "arrived), %.2f of the bound", ctx, worst[1], worst[0])
        if worst[0] > 1:
            problems.append(f"context {ctx}: others dispatched {worst[1][2]} charge between its "
                            f"dispatches at cycles {worst[1][0]} and {worst[1][1]}, bound {worst[1][3]}")
    check_checker(dut)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_retire_stretch(dut):
    """Work units that take one and a half times their estimate are charged their estimate only."""
    ratio = await slow_context_ratio(dut, 21, 1.5)
    dut._log.info("ratio %.3f (charge by estimate gives 1.0)", ratio)
    assert 0.9 <= ratio <= 1.1, f"ratio {ratio:.3f} is not near 1.0, so a stretch below twice the estimate was charged"
    check_checker(dut)


@cocotb.test()
async def test_write_debt_skip(dut):
    """A context in write debt gets no new turn, and resumes when the debt clears."""
    env, rng = await start_env(dut, 20, quantum=128, wu_cap=64)
    for ctx in (0, 1):
        colptr = random_colptr(rng, 2000, 7, empty_rate=0.0)
        desc = model.make_desc(nv=2000, self_loop=1, flen_in=16, flen_out=16, colptr=colptr_offset(ctx, 0))
        await open_and_post(env, ctx, 1, [(desc, colptr)])
    await env.cycles(1500)
    env.wr_debt = 1 << 1
    debt_cycle = env.cycle
    await env.cycles(3000)
    late = [u for u in units_of(env, 1) if u["cycle"] > debt_cycle + 2]
    earlier = [u for u in units_of(env, 1) if u["cycle"] <= debt_cycle + 2]
    # The dispatch in flight when the debt rose may still go, then the turn ends
    assert len(late) <= 1, f"context 1 dispatched {len(late)} work units in debt"
    assert units_of(env, 0)[-1]["cycle"] > debt_cycle + 2000, "context 0 stopped while context 1 was in debt"
    env.wr_debt = 0
    clear_cycle = env.cycle
    await env.wait_for(lambda: units_of(env, 1)[-1]["cycle"] > clear_cycle, 3000, "context 1 to resume")
    dut._log.info("context 1: %d units before the debt, %d during, resumed after the debt cleared",
                  len(earlier), len(late))
    check_checker(dut)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with work in flight: outputs quiet in reset, then a fresh layer from the first cycle after."""
    env, rng = await start_env(dut, 21, wu_cap=64)
    for ctx in (0, 1):
        colptr = random_colptr(rng, 2000, 6)
        desc = model.make_desc(nv=2000, self_loop=1, colptr=colptr_offset(ctx, 0))
        await open_and_post(env, ctx, 1, [(desc, colptr)])
    await env.cycles(3000)
    assert env.units, "no work before the reset"
    dut._log.info("reset after %d work units", len(env.units))

    # The memory and engines are reset with the unit, as the specification requires
    dut.rst_n.value = 0
    env.reset_models()
    # Outputs are low from the first clock edge in reset
    for _ in range(5):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("m_wu_valid", "m_ring_rd_valid", "m_plan_rd_valid", "fault_valid", "m_ivopen_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # Open context 2 and ring its doorbell in the first cycle after reset
    colptr = random_colptr(rng, 300, 5)
    desc = model.make_desc(nv=300, self_loop=1, colptr=colptr_offset(2, 0))
    env.write_desc(2, 0, desc)
    env.write_words(colptr_offset(2, 0), colptr)
    env.open = 1 << 2
    env.drive_config()
    dut.db_valid.value = 1
    dut.db_ctx.value = 2
    dut.db_tail.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.db_valid.value = 0
    await expect_layer(env, lambda: env.units, desc, colptr, 20000, "context 2 after reset")
    assert all(u["layer_seq"] == 0 for u in env.units)
    check_checker(dut)


@cocotb.test()
async def test_ring_wrap(dut):
    """A ring of three entries wraps, and each layer carries its ring index."""
    env, rng = await start_env(dut, 22, ring_size=[3] * 8, wu_cap=32)
    await env.open_ctx(1, 1)
    layers = []
    for layer in range(4):
        colptr = random_colptr(rng, 60, 4)
        layers.append((model.make_desc(nv=60, colptr=colptr_offset(1, layer)), colptr))
    tail = await post_layers(env, 1, layers[:2], start=0)
    await env.wait_for(lambda: len(env.dones) == 2, 20000, "the first two layers")
    tail = await post_layers(env, 1, layers[2:], start=tail)
    await env.wait_for(lambda: len(env.dones) == 4, 20000, "the wrapped layers")
    for seq, (desc, colptr) in enumerate(layers):
        got = [u for u in env.units if u["layer_seq"] == seq]
        check_layer(env, got, desc, colptr, f"layer {seq}")
        assert {u["ring_idx"] for u in got} == {seq % 3}, f"layer {seq} has ring index {got[0]['ring_idx']}"
    assert int(dut.ring_head.value) >> 16 & 0xFFFF == tail == 1
    check_checker(dut)


def ring_head(dut, ctx):
    return (int(dut.ring_head.value) >> (16 * ctx)) & 0xFFFF


async def expect_head(env, ctx, want, cycles, what):
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
        got = ring_head(env.dut, ctx)
        assert got == want, f"ring head {got} {what}, expected {want}"


@cocotb.test()
async def test_ring_head_after_kill(dut):
    """The ring head keeps its value through a kill and a close, and only the reopen clears it."""
    env, rng = await start_env(dut, 41)
    ctx = 4
    layers = []
    for layer in range(2):
        colptr = random_colptr(rng, 40, 3)
        layers.append((model.make_desc(nv=40, colptr=colptr_offset(ctx, layer)), colptr))
    await open_and_post(env, ctx, 1, layers)
    await env.wait_for(lambda: ring_head(dut, ctx) == 2, 20000, "both descriptors fetched")
    dut._log.info("ring head 2 after both descriptors, killing context %d", ctx)

    # Kill, then close
    await env.kill_ctx(ctx)
    await expect_head(env, ctx, 2, 40, "after the kill")
    await env.close_ctx(ctx)
    await expect_head(env, ctx, 2, 40, "after the close")

    # Reopen and run a layer from entry 0
    env.units.clear()
    await env.open_ctx(ctx, 1)
    await env.cycles(2)
    assert ring_head(dut, ctx) == 0, f"ring head {ring_head(dut, ctx)} after the reopen"
    colptr = random_colptr(rng, 40, 3)
    desc = model.make_desc(nv=40, colptr=colptr_offset(ctx, 2))
    await post_layers(env, ctx, [(desc, colptr)])
    await expect_layer(env, lambda: units_of(env, ctx), desc, colptr, 20000, "layer after the reopen")
    assert ring_head(dut, ctx) == 1, f"ring head {ring_head(dut, ctx)} after one layer"
    dut._log.info("reopen cleared the ring head and the next layer ran from entry 0")
    check_checker(dut)


@cocotb.test()
async def test_ring_head_after_descriptor_fault(dut):
    """A descriptor that faults its check counts as fetched, and the head then holds until the reopen."""
    env, _ = await start_env(dut, 43)
    colptr = list(range(21))
    good = model.make_desc(nv=8, colptr=colptr_offset(1, 0))
    bad = model.make_desc(rsv=[(0, 3, 1)])
    await open_and_post(env, 1, 1, [(good, list(range(9))), (bad, None)])
    first = model.make_desc(nv=20, mlp_next=1, hidden=32, flen_out=32, colptr=colptr_offset(2, 0))
    second = model.make_desc(nv=21, chained=1, flen_in=32)
    await open_and_post(env, 2, 1, [(first, colptr), (second, None)])
    lone = model.make_desc(nv=20, mlp_next=1, hidden=32, flen_out=32, colptr=colptr_offset(3, 0))
    await open_and_post(env, 3, 1, [(lone, colptr)])
    await env.wait_for(lambda: len(env.faults) == 3, 3000, "three descriptor faults")
    expected = {1: 2, 2: 2, 3: 1}
    for ctx, want in expected.items():
        assert ring_head(dut, ctx) == want, f"context {ctx}: ring head {ring_head(dut, ctx)}, expected {want}"
    dut._log.info("ring heads after a bad single, a bad chain and a lone first: %s", expected)

    # Kill and close, then reopen one of them
    for ctx in expected:
        await env.kill_ctx(ctx)
    await env.cycles(20)
    for ctx in expected:
        await env.close_ctx(ctx)
    await env.cycles(20)
    for ctx, want in expected.items():
        assert ring_head(dut, ctx) == want, f"context {ctx}: ring head {ring_head(dut, ctx)} after the close"
    await env.open_ctx(1, 1)
    await env.cycles(2)
    assert ring_head(dut, 1) == 0, f"ring head {ring_head(dut, 1)} after the reopen"
    check_checker(dut)


@cocotb.test()
async def test_offsets_past_4g(dut):
    """A ring at 0xFFFFFFC0 and colptr arrays that cross 4 GB are read past it, not at offset 0."""
    env, rng = await start_env(dut, 41, wu_cap=64)
    env.ring_base[2] = 0xFFFFFFC0
    env.ring_size[2] = 4
    env.drive_config()

    # Ring entries on both sides of 4 GB
    ring_layers = []
    for layer in range(2):
        colptr = random_colptr(rng, 40, 4)
        ring_layers.append((model.make_desc(nv=40, colptr=colptr_offset(2, layer)), colptr))
    dut._log.info("post two layers at ring offsets 0xFFFFFFC0 and 0x100000000")
    await open_and_post(env, 2, 1, ring_layers)
    await env.wait_for(lambda: len(env.dones) == 2 or env.faults, 20000, "the ring layers")
    assert not env.faults, f"unexpected faults {env.faults}"

    # Colptr arrays across 4 GB, on a ring below it
    colptr_layers = []
    for colptr_at, nv in ((0xFFFFFF80, 60), (0xFFFFFFC0, 100)):
        colptr = random_colptr(rng, nv, 4)
        colptr_layers.append((model.make_desc(nv=nv, colptr=colptr_at), colptr))
    dut._log.info("post two layers whose colptr arrays cross 4 GB")
    for layer, (desc, colptr) in enumerate(colptr_layers):
        await open_and_post(env, 3, 1, [(desc, colptr)]) if layer == 0 else \
            await post_layers(env, 3, [(desc, colptr)], start=1)
        await env.wait_for(lambda: len(env.dones) == 3 + layer or env.faults, 20000, f"colptr layer {layer}")
        assert not env.faults, f"unexpected faults {env.faults}"

    for ctx, layers in ((2, ring_layers), (3, colptr_layers)):
        for seq, (desc, colptr) in enumerate(layers):
            got = [u for u in units_of(env, ctx) if u["layer_seq"] == seq]
            check_layer(env, got, desc, colptr, f"context {ctx} layer {seq}")
            assert {u["ring_idx"] for u in got} == {seq}
    check_checker(dut)


@cocotb.test()
async def test_colptr_fault_past_4g(dut):
    """A decreasing colptr entry past 4 GB faults COLPTR with its bus address above 4 GB."""
    await check_colptr_fault(dut, 42, 5, 0xFFFFFF00)


@cocotb.test()
async def test_kill_random(dut):
    """Kills at random points of fetch, planning and dispatch: idle within 50 cycles every time."""
    env, rng = await start_env(dut, 23, latency=(2, 30), wu_cap=48)
    contexts = (1, 2, 3)
    layer = {ctx: 0 for ctx in contexts}

    async def start(ctx):
        colptr = random_colptr(rng, rng.randint(20, 600), rng.randint(1, 12), {5: 200})
        desc = model.make_desc(nv=len(colptr) - 1, self_loop=1, flen_in=rng.choice([16, 700]),
                               colptr=colptr_offset(ctx, layer[ctx] % 8))
        layer[ctx] += 1
        await open_and_post(env, ctx, rng.randint(1, 4), [(desc, colptr)])

    for ctx in contexts:
        await start(ctx)
    for round_number in range(40):
        await env.cycles(rng.randint(1, 400))
        ctx = rng.choice(contexts)
        await env.kill_ctx(ctx)
        kill_cycle = env.cycle
        await env.wait_for(lambda: env.idle(ctx), 50, f"idle of context {ctx} after kill {round_number}")
        late = [u for u in units_of(env, ctx) if u["cycle"] > kill_cycle + 1]
        assert not late, f"context {ctx} dispatched after kill {round_number}"
        await env.close_ctx(ctx)
        await start(ctx)
    dut._log.info("40 kills at random points, each context idle within 50 cycles")
    check_checker(dut)


@cocotb.test()
async def test_solo_intervals(dut):
    """A context running alone keeps its interval open across turns, so intervals fill V_MAX cells."""
    env, rng = await start_env(dut, 24)
    colptr = random_colptr(rng, 2048, 8, empty_rate=0.0)
    desc = model.make_desc(nv=2048, self_loop=1, flen_in=128, flen_out=64, colptr=colptr_offset(0, 0))
    await open_and_post(env, 0, 1, [(desc, colptr)])
    expected = await expect_layer(env, lambda: env.units, desc, colptr, 100000, "solo layer")
    closes = [n for n, u in enumerate(env.units) if u["iv_close"]]
    cells = [n for n, want in enumerate(expected) if want["grid_end"] or want["layer_last"]]
    dut._log.info("%d work units, intervals close after units %s (V_MAX cells end after %s)",
                  len(env.units), closes, cells)
    assert closes == cells, "an interval closed early although no other context was waiting"
    check_checker(dut)


FLIGHT_LOOKAHEAD = 4096


def estimate_in_flight(units, ctx, cycle):
    return sum(u["charge"] for u in units
               if u["ctx"] == ctx and u["cycle"] <= cycle < u.get("retired", 1 << 40))


@cocotb.test()
async def test_flight_limit(dut):
    """A context alone keeps at most its in-flight limit ahead of the engine, so a newcomer waits little."""
    env, rng = await start_env(dut, 25, quantum=256, wu_cap=1024)
    layers = {}
    for ctx in (0, 1):
        colptr = random_colptr(rng, 3000, 7, empty_rate=0.0)
        layers[ctx] = (model.make_desc(nv=3000, self_loop=1, flen_in=1024, flen_out=16,
                                       colptr=colptr_offset(ctx, 0)), colptr)
        await env.open_ctx(ctx, 1)

    # Run the first context alone, then post the second
    await post_layers(env, 0, [layers[0]])
    await env.cycles(6000)
    await post_layers(env, 1, [layers[1]])
    await env.wait_for(lambda: any(u["ctx"] == 1 for u in env.units), 20000,
                       "the second context's first work unit")
    await env.cycles(3000)

    charge = max(u["charge"] for u in env.units)
    limit = max(FLIGHT_LOOKAHEAD, env.quantum) + 2 * charge
    alone = [u for u in env.units if u["ctx"] == 0]
    worst = max(estimate_in_flight(env.units, 0, u["cycle"]) for u in alone)
    first = next(u for u in env.units if u["ctx"] == 1)
    ahead = estimate_in_flight(env.units, 0, first["cycle"])
    dut._log.info("largest estimate %d, in flight of the first context at most %d, %d ahead of "
                  "the second context's first work unit, limit %d (eight slots hold %d)",
                  charge, worst, ahead, limit, 8 * charge)
    assert worst <= limit, f"{worst} cycles of estimate in flight, limit {limit}"
    assert ahead <= limit, f"{ahead} cycles of estimate ahead of the newcomer, limit {limit}"
    check_checker(dut)


@cocotb.test()
async def test_comb_limit(dut):
    """A wide INT8 layer of 1,024 to 1,024 with one in-edge per vertex is cut to one 32-vertex group per unit."""
    env, _ = await start_env(dut, 26)
    colptr = list(range(301))
    desc = model.make_desc(nv=300, flen_in=1024, flen_out=1024, colptr=colptr_offset(0, 0))
    await open_and_post(env, 0, 1, [(desc, colptr)])
    await expect_layer(env, lambda: env.units, desc, colptr, 50000, "wide layer")
    group = model.estimates(desc, 0, 1)[1]
    for unit in env.units:
        assert unit["num_vertex"] <= 32, f"unit of {unit['num_vertex']} vertices in a wide layer"
        assert unit["charge"] == group, f"charge {unit['charge']}, one group costs {group}"
    dut._log.info("%d work units of at most 32 vertices, each charged one group of %d cycles",
                  len(env.units), group)
    check_checker(dut)


@cocotb.test()
async def test_sampled_cap(dut):
    """A sampled vertex is never cut into hub pieces, whatever WU_CAP is."""
    env, _ = await start_env(dut, 27, wu_cap=16)
    layers = [model.make_desc(nv=90, sampled=1, samples=40, agg=model.AGG_MEAN, self_loop=1,
                              flen_in=64, colptr=colptr_offset(3, 0), coef=0x9000),
              model.make_desc(nv=70, sampled=1, samples=64, agg=model.AGG_MAX, self_loop=0,
                              flen_in=500, colptr=colptr_offset(3, 1), coef=0x10000, fmt=1)]
    await open_and_post(env, 3, 1, [(desc, None) for desc in layers])
    await env.wait_for(lambda: len(env.dones) == 2, 50000, "both sampled layers")
    for seq, desc in enumerate(layers):
        got = [u for u in env.units if u["layer_seq"] == seq]
        check_layer(env, got, desc, None, f"sampled layer {seq}")
        assert not any(u["hub"] for u in got), "a sampled vertex was cut into hub pieces"
        samples = model.field(desc, "samples")
        assert all(u["num_edge"] % samples == 0 for u in got), "a unit holds part of a vertex's samples"
    dut._log.info("sampled layers of 40 and 64 samples under WU_CAP 16 hold whole vertices")
    check_checker(dut)


def check_read_rate(env, ctx, spans=(16, 64, 256, 1024, 4096), depth=None):
    """Modelled read beats of a read-limited context stay within depth plus rate times T / 16."""
    depth = env.rd_depth[ctx] if depth is None else depth
    for span in spans:
        most = env.max_reads(ctx, span)
        bound = depth + env.rd_rate[ctx] * span // 16
        env.dut._log.info("context %d: at most %d read beats in %d cycles, bound %d", ctx, most, span, bound)
        assert most <= bound, f"context {ctx}: {most} read beats in {span} cycles, bound {bound}"


def held_beats(env, ctx, cycle):
    """Beats held for the open interval of a context at a cycle, from its taken units and reservations.

    A load that leaves a read-limited interval open reserves its bound plus the held beats once,
    so the excess of the interval's reservations over their bounds is what is held.
    """
    taken = [u for u in env.units if u["ctx"] == ctx and u["cycle"] < cycle]
    opened = []
    for unit in taken:
        if unit["iv_close"]:
            opened = []
        else:
            opened.append(unit)
    held = 0
    for unit in opened:
        reserved = [beats for when, c, beats in env.reservations if c == ctx and when <= unit["cycle"]]
        if reserved:
            held = max(held, reserved[-1] - unit["rd_beats"])
    return held


def check_refunds(env, ctx):
    """Each refund leaves what the context's units in flight reserved, plus the beats held for its
    open interval, and each interval that held beats is cut back once it closes."""
    units = [u for u in env.units if u["ctx"] == ctx]
    largest = max([u["rd_beats"] for u in units] or [0])
    retires = {u["retired"] + 2 for u in units if "retired" in u}
    checked = 0
    cuts = 0
    for cycle, refund_ctx, left in env.refunds:
        if refund_ctx != ctx:
            continue
        live = [u for u in units if u["cycle"] < cycle and u.get("retired", 1 << 40) >= cycle]
        in_flight = sum(u["rd_beats"] for u in live)
        held = held_beats(env, ctx, cycle)
        last_take = max([u["cycle"] for u in units if u["cycle"] < cycle] or [-1])
        # A unit loaded into the dispatch register is in flight before the bench takes it, and the
        # load that closes an interval may cut the held beats before it is taken
        loading = any(c == ctx and last_take < when <= cycle for when, c, _ in env.reservations)
        low = in_flight if loading else in_flight + held
        assert low <= left <= in_flight + held + largest, \
            f"context {ctx}: refund at cycle {cycle} leaves {left} reserved, units in flight hold " \
            f"{in_flight}, held {held}"
        if cycle not in retires:
            cuts += 1
        checked += 1
    closed_with_hold = sum(1 for u in units if u["iv_close"] and held_beats(env, ctx, u["cycle"]) > 0)
    if not any(c == ctx for _, c in env.kills):
        assert cuts == closed_with_hold, \
            f"context {ctx}: {cuts} cuts of held beats for {closed_with_hold} intervals that held beats"
    env.dut._log.info("context %d: %d refunds checked, %d cuts of held beats", ctx, checked, cuts)
    return checked


@cocotb.test()
async def test_read_reservation(dut):
    """A read-limited context beside an unlimited one: units cut to the bucket, reservation, refunds, rate."""
    env, rng = await start_env(dut, 28, read_fraction=0.6)
    env.set_read_bucket(1, 8, 512)
    layers = {}
    for ctx in (1, 2):
        colptr = random_colptr(rng, 1500, 12, {40: 900}, empty_rate=0.05)
        desc = model.make_desc(nv=1500, self_loop=1, agg=model.AGG_SUM_COEF, flen_in=128, flen_out=64,
                               colptr=colptr_offset(ctx, 0))
        layers[ctx] = (desc, colptr)
        await open_and_post(env, ctx, 1, [layers[ctx]])
    await env.wait_for(lambda: len(env.dones) == 2, 400000, "both layers")
    for ctx in (1, 2):
        desc, colptr = layers[ctx]
        check_layer(env, units_of(env, ctx), desc, colptr, f"context {ctx}", ctx=ctx)
    limited = units_of(env, 1)
    assert max(u["rd_beats"] for u in limited) <= 512 - 8, "a unit of the limited context exceeds the depth"
    check_read_rate(env, 1)
    refunds = check_refunds(env, 1)
    done = {ctx: cycle for ctx, cycle in env.dones}
    gaps = [b["cycle"] - a["cycle"] for a, b in zip(units_of(env, 2), units_of(env, 2)[1:])]
    dut._log.info("limited context: %d units, %d refunds checked, done at %d; unlimited context: %d units, "
                  "done at %d, longest gap %d cycles", len(limited), refunds, done[1], len(units_of(env, 2)),
                  done[2], max(gaps))
    assert done[2] < done[1], "the unlimited context finished after the limited one"
    assert max(gaps) <= 2000, f"the unlimited context waited {max(gaps)} cycles between units"
    check_checker(dut)


@cocotb.test()
async def test_reservation_random(dut):
    """Random read buckets, formats and lengths on three contexts, with an oversized sampled unit."""
    env, rng = await start_env(dut, 29, latency=(5, 60), read_fraction=0.8, wu_cap=256)
    plans = {}
    for ctx, (rate, depth) in zip((2, 5, 7), [(8, 400), (16, 700), (12, 1024)]):
        env.set_read_bucket(ctx, rate, depth)
        layers = []
        for layer in range(3):
            fmt = rng.randrange(2)
            if layer == 2:
                # Sampled vertices of 500-element rows can exceed the smallest depth
                nv = rng.randint(20, 40)
                desc = model.make_desc(nv=nv, sampled=1, samples=rng.randint(20, 64), agg=model.AGG_MEAN,
                                       self_loop=1, flen_in=rng.choice([100, 500]), fmt=fmt,
                                       colptr=colptr_offset(ctx, layer), coef=0x8000 + 4 * rng.randrange(64))
                colptr = None
            else:
                nv = rng.randint(60, 200)
                colptr = random_colptr(rng, nv, rng.randint(2, 12), {rng.randrange(nv): 300})
                desc = model.make_desc(nv=nv, self_loop=rng.randrange(2), flen_in=rng.choice([16, 100, 128, 500]),
                                       fmt=fmt, agg=rng.choice([model.AGG_SUM, model.AGG_SUM_COEF]),
                                       flen_out=rng.choice([16, 256]), colptr=colptr_offset(ctx, layer))
            layers.append((desc, colptr))
        plans[ctx] = layers
        await open_and_post(env, ctx, rng.randint(1, 4), layers)
    await env.wait_for(lambda: len(env.dones) == 9, 2000000, "nine layers")
    for ctx, layers in plans.items():
        largest = 0
        for seq, (desc, colptr) in enumerate(layers):
            got = [u for u in units_of(env, ctx) if u["layer_seq"] == seq]
            check_layer(env, got, desc, colptr, f"context {ctx} layer {seq}", ctx=ctx)
            largest = max([largest] + [u["rd_beats"] for u in got])
        # A unit over the depth is dispatched with a full bucket, so it sets the bound's depth
        check_read_rate(env, ctx, depth=max(env.rd_depth[ctx], largest))
        check_refunds(env, ctx)
    check_checker(dut)


@cocotb.test()
async def test_read_limited_turn_yields(dut):
    """A read-limited context with a deep bucket holds beats for its open intervals, with its own colptr
    and descriptor reads charged to its bucket, and another context is never held for a refill."""
    env, rng = await start_env(dut, 32, latency=(20, 60), read_fraction=0.9, wu_cap=256, charge_own_reads=True)
    env.set_read_bucket(3, 1, 4096)
    layers = {}
    for ctx, nv in ((3, 1200), (6, 8000)):
        colptr = random_colptr(rng, nv, 6, empty_rate=0.05)
        desc = model.make_desc(nv=nv, self_loop=1, flen_in=16, flen_out=16, colptr=colptr_offset(ctx, 0))
        layers[ctx] = (desc, colptr)
        await open_and_post(env, ctx, 1, [layers[ctx]])
    await env.wait_for(lambda: len(env.dones) == 2, 1500000, "both layers")
    for ctx in (3, 6):
        desc, colptr = layers[ctx]
        check_layer(env, units_of(env, ctx), desc, colptr, f"context {ctx}", ctx=ctx)

    # A turn of the limited context that waited for its refill would hold every other context for
    # 16 cycles per beat of its need, here several thousand cycles
    done = {ctx: cycle for ctx, cycle in env.dones}
    other = [u["cycle"] for u in units_of(env, 6)]
    gaps = [b - a for a, b in zip(other, other[1:])]
    refill = 16 * min(u["rd_beats"] for u in units_of(env, 3))
    held = sum(1 for u in units_of(env, 3) if u["iv_close"] and held_beats(env, 3, u["cycle"]) > 0)
    dut._log.info("limited context: %d units, %d intervals held beats, done at %d; other context: %d units, "
                  "done at %d, longest gap %d cycles against a refill of %d", len(units_of(env, 3)), held,
                  done[3], len(other), done[6], max(gaps), refill)
    assert max(gaps) < refill, f"the other context waited {max(gaps)} cycles between units"
    assert held > 0, "no interval of the limited context held beats for its next unit"
    check_read_rate(env, 3)
    check_refunds(env, 3)
    check_checker(dut)


@cocotb.test()
async def test_kill_in_reservation(dut):
    """A read-limited context killed with reservations in flight starts from a clean bucket when reopened."""
    env, rng = await start_env(dut, 30, read_fraction=0.5)
    env.set_read_bucket(4, 4, 300)
    colptr = random_colptr(rng, 800, 10)
    desc = model.make_desc(nv=800, self_loop=1, flen_in=256, colptr=colptr_offset(4, 0))
    await open_and_post(env, 4, 2, [(desc, colptr)])
    await env.wait_for(lambda: len(units_of(env, 4)) >= 6, 50000, "units of the limited context")
    await env.cycles(rng.randint(1, 50))
    await env.kill_ctx(4)
    kill_cycle = env.cycle
    await env.wait_for(lambda: env.idle(4), 50, "idle after the kill")
    await env.cycles(20)
    late = [c for c, ctx, _ in env.reservations + env.refunds if ctx == 4 and c > kill_cycle + 2]
    assert not late, "reservations or refunds of the killed context"
    await env.close_ctx(4)
    env.units = []
    env.refunds = []
    colptr2 = random_colptr(rng, 300, 10)
    desc2 = model.make_desc(nv=300, self_loop=1, flen_in=256, colptr=colptr_offset(4, 1))
    await open_and_post(env, 4, 2, [(desc2, colptr2)])
    await env.wait_for(lambda: len(env.dones) == 1, 200000, "the layer after reopening")
    check_layer(env, units_of(env, 4), desc2, colptr2, "after reopening", ctx=4)
    checked = check_refunds(env, 4)
    dut._log.info("killed with reservations in flight; after reopening %d refunds match the new units only",
                  checked)
    check_checker(dut)


@cocotb.test()
async def test_write_limited_one_half(dut):
    """A write-limited context never holds both halves, while an unlimited one does."""
    env, rng = await start_env(dut, 41)

    # Keep every half busy long after its interval retires, as slow output writes would
    for ctx in (1, 2):
        env.half_hold[ctx] = 600
    env.wr_rate[1] = 1
    env.drive_config()

    # Run each context alone on a layer of three V_MAX cells of 128 rows. Each cell is one work
    # unit whose aggregation outlasts its combination, so the rule for long combination leaves
    # the unlimited context both halves.
    for ctx in (2, 1):
        colptr = random_colptr(rng, 300, 8, empty_rate=0.0)
        desc = model.make_desc(nv=300, self_loop=1, flen_in=1024, flen_out=16, colptr=colptr_offset(ctx, 0))
        await open_and_post(env, ctx, 1, [(desc, colptr)])
        await env.wait_for(lambda: len(env.dones) == (1 if ctx == 2 else 2), 200000, f"context {ctx}")
        check_layer(env, units_of(env, ctx), desc, colptr, f"context {ctx}")

    # Count intervals opened while the context's earlier interval still held the other half
    for ctx in (1, 2):
        opens = [item for item in env.opens if item["ctx"] == ctx]
        both = [item["cycle"] for item in opens if item["other_own"]]
        dut._log.info("context %d (write rate %d): %d intervals, %d opened while it held the other half",
                      ctx, env.wr_rate[ctx], len(opens), len(both))
    limited_both = [item["cycle"] for item in env.opens if item["ctx"] == 1 and item["other_own"]]
    assert not limited_both, f"write-limited context took the second half at cycles {limited_both}"
    unlimited_both = [item for item in env.opens if item["ctx"] == 2 and item["other_own"]]
    assert unlimited_both, "the unlimited context never held both halves, so the case was not exercised"
    check_checker(dut)


LONG_LEAD = 3000
LONG_HOLD = 30000
LONG_FIRST_UNIT = 3000
LONG_ABORT = 1500


async def long_combination_victim(dut, seed, arrival):
    """Post a wide aggressor, then a victim opened as arrival says, and time the victim's first unit.

    The aggressor runs INT8 1,024 to 1,024 with two in-edges per vertex, so every work unit is
    one group of 32 vertices charged 16,384 cycles of combination, and each half stays busy
    for a long time after its interval retires, as that combination would keep it. The victim
    is open from the start ("open"), opened only when it is posted ("late"), or posted, aborted
    and closed while the aggressor runs and opened again when it is posted ("reopened").
    """
    env, _ = await start_env(dut, seed)
    env.half_hold[2] = LONG_HOLD
    victim = [8 * v for v in range(513)]
    small = model.make_desc(nv=512, self_loop=1, flen_in=64, flen_out=64, colptr=colptr_offset(1, 0))
    if arrival in ("open", "reopened"):
        await env.open_ctx(1, 4)
    aggressor = [2 * v for v in range(257)]
    wide = model.make_desc(nv=256, self_loop=1, flen_in=1024, flen_out=1024, colptr=colptr_offset(2, 0))
    await open_and_post(env, 2, 4, [(wide, aggressor)])
    lead_start = env.cycle

    # Abort a first victim layer and close the context
    if arrival == "reopened":
        await env.cycles(LONG_ABORT // 3)
        await post_layers(env, 1, [(small, victim)])
        await env.cycles(LONG_ABORT - LONG_ABORT // 3)
        dut._log.info("aborting the victim after %d of its work units", len(units_of(env, 1)))
        await env.kill_ctx(1)
        await env.wait_for(lambda: env.idle(1), 50, "idle after the abort")
        await env.wait_for(lambda: all(unit["ctx"] != 1 for unit in env.inflight), LONG_LEAD,
                           "the aborted units to leave the engine")
        await env.close_ctx(1)
        env.units = [unit for unit in env.units if unit["ctx"] != 1]
    await env.cycles(max(1, LONG_LEAD - (env.cycle - lead_start)))
    if arrival in ("late", "reopened"):
        await env.open_ctx(1, 4)

    # Post the victim and time its first work unit
    posted = env.cycle
    await post_layers(env, 1, [(small, victim)])
    dut._log.info("victim (%s) posted at cycle %d, %d aggressor units dispatched", arrival, posted,
                  len(units_of(env, 2)))
    try:
        await env.wait_for(lambda: units_of(env, 1), LONG_HOLD, "the victim's first work unit")
    except AssertionError:
        pass
    first = units_of(env, 1)[0]["cycle"] - posted if units_of(env, 1) else None
    both = [item["cycle"] for item in env.opens if item["ctx"] == 2 and item["other_own"]]
    dut._log.info("victim's first work unit %s cycles after its post (limit %d), aggressor opened "
                  "%d intervals, %d while it held the other half", first, LONG_FIRST_UNIT,
                  sum(1 for item in env.opens if item["ctx"] == 2), len(both))
    check_checker(dut)
    assert not both, f"the aggressor took the second half at cycles {both}"
    assert first is not None and first <= LONG_FIRST_UNIT, \
        f"the victim's first work unit came {first} cycles after its post"


@cocotb.test()
async def test_long_combination_one_half(dut):
    """A context whose intervals take long to combine keeps one half free for an open victim."""
    await long_combination_victim(dut, 43, "open")


@cocotb.test()
async def test_long_combination_late_victim(dut):
    """The same with the victim opened only when it is posted, the aggressor alone until then."""
    await long_combination_victim(dut, 44, "late")


@cocotb.test()
async def test_long_combination_reopened_victim(dut):
    """The same with the victim aborted and closed while the aggressor runs, then reopened."""
    await long_combination_victim(dut, 45, "reopened")


@cocotb.test()
async def test_capped_intervals_both_halves(dut):
    """A context alone on INT8 500 to 128 closes intervals at 128 vertices and holds both halves."""
    env, rng = await start_env(dut, 46)
    group = model.estimates(model.make_desc(flen_in=500, flen_out=128), 0, 1)[1]
    env.half_hold[0] = 4 * group
    colptr = random_colptr(rng, 512, 8, empty_rate=0.0)
    desc = model.make_desc(nv=512, self_loop=1, flen_in=500, flen_out=128, colptr=colptr_offset(0, 0))
    await open_and_post(env, 0, 1, [(desc, colptr)])
    expected = await expect_layer(env, lambda: env.units, desc, colptr, 100000, "INT8 500 to 128")
    await env.wait_for(lambda: env.dones, 60000, "the layer's completion")

    # Work out the combination estimate of every interval
    closes = [n for n, u in enumerate(env.units) if u["iv_close"]]
    cells = [n for n, want in enumerate(expected) if want["grid_end"] or want["layer_last"]]
    intervals = [-(-(u["end_vertex"] - u["iv_base"]) // 32) * group for u in env.units if u["iv_close"]]
    both = [item["cycle"] for item in env.opens if item["other_own"]]
    dut._log.info("%d work units, intervals close after units %s, combination estimates %s, "
                  "%d of %d intervals opened beside the other half", len(env.units), closes, intervals,
                  len(both), len(env.opens))
    assert set(cells) <= set(closes), "an interval went past the end of its cell"
    assert max(intervals) <= model.LOOKAHEAD, f"interval of {max(intervals)} cycles of combination"
    assert min(intervals[:-1]) > model.LOOKAHEAD // 2, f"an interval closed early: {intervals}"
    assert len(both) >= len(env.opens) - 1, \
        f"only {len(both)} of {len(env.opens)} intervals opened while the other half was held"
    check_checker(dut)


async def wide_row_victim(dut, seed, flen, degree, self_loop):
    """Post two wide-row layers, then a victim 3,000 cycles later, and time the victim's first unit.

    Returns the engine cycles between the victim's first dispatch and the engine's start of it.
    """
    env, rng = await start_env(dut, seed)
    aggressor = []
    for layer in range(2):
        if degree is None:
            colptr = random_colptr(rng, 128, 64, empty_rate=0.0)
            nv = 128
        else:
            colptr = [degree * v for v in range(129)]
            nv = 128
        base = colptr_offset(0, layer)
        aggressor.append((model.make_desc(nv=nv, self_loop=self_loop, flen_in=flen, flen_out=flen,
                                          colptr=base), colptr))
    await open_and_post(env, 0, 4, aggressor)
    await env.open_ctx(2, 4)
    await env.cycles(3000)

    # Post the victim and time its first work unit in the engine
    victim = [8 * v for v in range(513)]
    small = model.make_desc(nv=512, self_loop=1, flen_in=64, flen_out=64, colptr=colptr_offset(2, 0))
    posted = env.cycle
    await post_layers(env, 2, [(small, victim)])
    await env.wait_for(lambda: any(u.get("retired") for u in units_of(env, 2)), 60000,
                       "the victim's first work unit to retire")
    first = units_of(env, 2)[0]
    wait = first["retired"] - first["measured"] - first["cycle"]
    agg = max(u["agg_est"] for u in units_of(env, 0))
    dut._log.info("victim posted at %d, first unit dispatched %d cycles later and started in the "
                  "engine %d cycles after its dispatch, aggressor units of at most %d cycles of "
                  "aggregation estimate", posted, first["cycle"] - posted, wait, agg)
    expected = plan_of(env, *aggressor[0])
    await env.wait_for(lambda: len([u for u in units_of(env, 0) if u["layer_seq"] == 0]) == len(expected),
                       150000, "the aggressor's first layer")
    got = [u for u in units_of(env, 0) if u["layer_seq"] == 0]
    check_layer(env, got, *aggressor[0], "aggressor layer 0")
    agg = max(u["agg_est"] for u in units_of(env, 0))
    assert agg <= model.LOOKAHEAD, f"aggressor unit of {agg} cycles of aggregation estimate"
    assert wait <= 3 * model.LOOKAHEAD, f"victim's first unit waited {wait} engine cycles"
    check_checker(dut)


@cocotb.test()
async def test_wide_row_units_victim(dut):
    """Units of INT8 512-byte rows of 64 in-edges keep their aggregation estimate within 4,096 cycles."""
    await wide_row_victim(dut, 47, 512, None, 1)


@cocotb.test()
async def test_wide_row_units_exact_degree(dut):
    """The same on INT8 1,024 to 1,024 layers of exactly 128 in-edges without self loops."""
    await wide_row_victim(dut, 48, 1024, 128, 0)


@cocotb.test()
async def test_charge_new_head(dut):
    """Every load subtracts the charge of the unit it loads, also in the first cycle it can."""
    env, rng = await start_env(dut, 42, quantum=64, wu_cap=64)
    sched = dut.u_sched
    colptr = random_colptr(rng, 600, 20, hubs={100: 300, 101: 2, 400: 150}, empty_rate=0.2)
    desc = model.make_desc(nv=600, self_loop=1, flen_in=16, flen_out=16, colptr=colptr_offset(0, 0))
    expected = plan_of(env, desc, colptr)
    credit = env.quantum * 2

    # Retire every unit in a cycle or two, so loads follow each other as fast as the queue allows
    env.cost[0] = 0.01

    # Sample the deficit around each load, where the queue head changed shortly before
    loads = []
    async def watch():
        pops = []
        valid_history = [1, 1]
        load_before = None
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            work = sched.work_reg.value.to_signed()
            if load_before is not None:
                load_before["after"] = work
                loads.append(load_before)
                load_before = None
            valid_now = int(sched.q_valid.value) & 1
            if int(sched.out_load.value) and int(sched.turn_ctx.value) == 0:
                load_before = dict(before=work, cycle=env.cycle,
                                   after_pop=bool(pops) and pops[-1] == env.cycle - 2,
                                   after_empty=not valid_history[0])
            if int(sched.q_pop.value) & 1:
                pops.append(env.cycle)
            valid_history = [valid_history[1], valid_now]
    watcher = cocotb.start_soon(watch())

    await open_and_post(env, 0, 2, [(desc, colptr)])
    await env.wait_for(lambda: len(env.dones) == 1, 100000, "the layer")
    watcher.cancel()
    compare_units(dut._log, env.units, expected, desc, "layer")
    assert len(loads) == len(expected), f"{len(loads)} loads seen, {len(expected)} work units"

    # Work the deficit after each load out from the specification
    for number, (load, unit) in enumerate(zip(loads, expected)):
        after = load["before"] - unit["charge"]
        if unit["layer_last"]:
            want = 0 if after > 0 else after
        elif after <= 0:
            want = after + credit
        else:
            want = after
        assert load["after"] == want, \
            f"load {number} at cycle {load['cycle']}: deficit {load['before']} became {load['after']}, " \
            f"charge {unit['charge']} gives {want}"
    charges = {unit["charge"] for unit in expected}
    quick = sum(load["after_pop"] for load in loads)
    fresh = sum(load["after_empty"] for load in loads)
    dut._log.info("%d loads with %d distinct charges, %d two cycles after the previous pop, %d in the "
                  "first cycle after the queue was empty, each charged its own unit",
                  len(loads), len(charges), quick, fresh)
    assert len(charges) > 4 and quick > 4, "the loads did not meet new heads with new charges"
    check_checker(dut)


ROW_PASS_LIMIT = 4096
ROW_PASS_DELAY = 40
ROW_PASS_SLACK = 24


class OwedModel:
    """Owed engine time of one context from the unit's ports, as the specification counts it.

    F is the charge in flight, U the halves of the aggregation estimates of the units whose
    row pass has finished, and p the engine's progress on the context's unit, counted at half
    while U is above zero.
    """

    def __init__(self):
        self.flight = []
        self.halves = 0
        self.progress = 0

    def owed(self):
        charge = sum(unit["charge"] for unit in self.flight)
        done = -(-self.progress // 2) if self.halves > 0 else self.progress
        return max(0, charge - self.halves - done)

    def whole(self):
        return max(0, sum(unit["charge"] for unit in self.flight) - self.progress)


class RowPasses:
    """Row-pass reports a fixed delay after each dispatch of one context, and its owed time.

    Reports go out in dispatch order, one per cycle, and none for a killed context. While
    reporting is off, dispatched units get no report. Each cycle records (cycle, units in
    flight, owed time, owed time with whole charges), and each load the units in flight before it.
    """

    def __init__(self, env, ctx, delay=ROW_PASS_DELAY):
        self.env = env
        self.ctx = ctx
        self.delay = delay
        self.reporting = True
        self.state = OwedModel()
        self.samples = []
        self.loads = []
        self.reports = []
        self.tasks = []

    def start(self):
        self.tasks = [cocotb.start_soon(self._report()), cocotb.start_soon(self._watch())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def _report(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            dut.s_rows_valid.value = 0
            due = [item for item in self.reports
                   if not item["sent"] and item["cycle"] + self.delay <= self.env.cycle]
            if due:
                dut.s_rows_valid.value = 1
                dut.s_rows_info.value = due[0]["info"]
                due[0]["sent"] = True

    async def _watch(self):
        dut = self.env.dut
        state = self.state
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()

            # Drop everything of a killed or closed context, and its unsent reports
            in_reset = not int(dut.rst_n.value)
            if in_reset or (self.env.kill >> self.ctx) & 1 or not (self.env.open >> self.ctx) & 1:
                state.flight.clear()
                state.halves = 0
                for item in self.reports:
                    item["sent"] = True
            if in_reset:
                continue
            if int(dut.s_rows_valid.value):
                unit = decode_info(int(dut.s_rows_info.value))
                if unit["ctx"] == self.ctx and state.flight:
                    state.halves += unit["agg_est"] // 2
            if int(dut.s_retire_valid.value) and int(dut.s_retire_ctx.value) == self.ctx and state.flight:
                state.flight.pop(0)
                state.halves = max(0, state.halves - int(dut.s_retire_est.value) // 2)
                if not state.flight:
                    state.halves = 0
            on_ctx = int(dut.s_progress_ctx.value) == self.ctx
            state.progress = int(dut.s_progress_done.value) if on_ctx else 0
            if int(dut.m_wu_valid.value) and int(dut.m_wu_ready.value):
                info = int(dut.m_wu_info.value)
                unit = decode_info(info)
                if unit["ctx"] == self.ctx:
                    self.loads.append(dict(cycle=self.env.cycle, before=len(state.flight),
                                           whole=state.whole()))
                    state.flight.append(unit)
                    self.reports.append(dict(cycle=self.env.cycle, info=info, sent=not self.reporting))
            self.samples.append((self.env.cycle, len(state.flight), state.owed(), state.whole()))

    def owed_before(self, cycle, whole=False):
        """Lowest owed time over the cycles just before a load."""
        column = 3 if whole else 2
        values = [sample[column] for sample in self.samples if cycle - ROW_PASS_SLACK // 4 <= sample[0] < cycle]
        return min(values) if values else None


@cocotb.test()
async def test_flight_limit_row_pass(dut):
    """A context alone counts a unit's aggregation at half once its row pass has finished.

    One context of weight 1 runs INT8 rows of 128 elements over 1,500 vertices (one window of
    sources) in units of about 4,096 terms, whose engine time is half their estimate. The
    test reports each unit's row pass 40 cycles after its dispatch and keeps its own owed time
    from the ports. Every load with two or more units in flight must follow a cycle with the
    owed time below the limit, from the first retire on a load must follow within a few cycles
    once it falls below, and some loads must be ones that whole charges would have held.
    """
    assert hasattr(dut, "s_rows_valid"), "the design has no row-pass report port s_rows_valid"
    env, rng = await start_env(dut, 43, quantum=256, wu_cap=4096)
    env.cost[0] = 0.5
    colptr = random_colptr(rng, 1500, 20, empty_rate=0.0)
    desc = model.make_desc(nv=1500, self_loop=1, flen_in=128, flen_out=16, colptr=colptr_offset(0, 0))
    expected = plan_of(env, desc, colptr)
    passes = RowPasses(env, 0)
    passes.start()
    await open_and_post(env, 0, 1, [(desc, colptr)])
    await env.wait_for(lambda: len(env.dones) == 1, 200000, "the layer")
    passes.stop()
    compare_units(dut._log, env.units, expected, desc, "layer")

    # Check every load made with two or more units in flight against the owed time before it
    problems = []
    early = 0
    for load in passes.loads:
        if load["before"] < 2:
            continue
        owed = passes.owed_before(load["cycle"])
        if owed is None or owed >= ROW_PASS_LIMIT:
            problems.append(f"load at cycle {load['cycle']} with {load['before']} units in flight owing "
                            f"{owed}, limit {ROW_PASS_LIMIT}")
        if load["whole"] >= ROW_PASS_LIMIT:
            early += 1

    # Once the owed time falls below the limit, the next unit follows within a few cycles. The
    # planner makes a unit in about 220 cycles and the engine takes about 2,000, so the queue
    # holds a unit from the first retire on, and only then does a wait show a held context.
    loaded = {load["cycle"] for load in passes.loads}
    last_load = max(loaded)
    first_retire = min(unit["retired"] for unit in env.units if "retired" in unit)
    held_since = None
    for cycle, count, owed, _ in passes.samples:
        if cycle < first_retire:
            continue
        if cycle >= last_load:
            break
        if cycle in loaded or count < 2 or owed >= ROW_PASS_LIMIT:
            held_since = None
            continue
        held_since = cycle if held_since is None else held_since
        if cycle - held_since > ROW_PASS_SLACK:
            problems.append(f"owed {owed} below the limit since cycle {held_since} with {count} units "
                            f"in flight, no load by cycle {cycle}")
            break
    most = max(sample[1] for sample in passes.samples)
    dut._log.info("%d loads, %d of them with two or more in flight, %d that whole charges would have "
                  "held; at most %d units in flight", len(passes.loads),
                  sum(load["before"] >= 2 for load in passes.loads), early, most)
    check_checker(dut)
    assert not problems, "; ".join(problems[:4])
    assert early > 0, "no load was made that only the half count allows"


async def reported_units_in_flight(dut, seed):
    """Start one context on a layer of reported units and wait for two in flight with halves counted.

    Returns the bench, the row-pass reports and two layers of the same shape, the first posted.
    """
    assert hasattr(dut, "s_rows_valid"), "the design has no row-pass report port s_rows_valid"
    env, rng = await start_env(dut, seed, quantum=256, wu_cap=4096)
    env.cost[0] = 0.5
    layers = []
    for layer in range(2):
        colptr = random_colptr(rng, 1500, 20, empty_rate=0.0)
        layers.append((model.make_desc(nv=1500, self_loop=1, flen_in=128, flen_out=16,
                                       colptr=colptr_offset(0, layer)), colptr))
    passes = RowPasses(env, 0)
    passes.start()
    await open_and_post(env, 0, 1, [layers[0]])

    def counted():
        return len(passes.state.flight) >= 2 and passes.state.halves > 0 and passes.state.progress > 0
    await env.wait_for(counted, 50000, "two units in flight with halves counted")
    dut._log.info("%d units in flight, halves %d, progress %d", len(passes.state.flight),
                  passes.state.halves, passes.state.progress)
    return env, passes, layers


def check_whole_charges(dut, passes, since, what):
    """Every load after a cycle with two or more units in flight follows whole charges below the limit."""
    problems = []
    held = 0
    for load in passes.loads:
        if load["cycle"] < since or load["before"] < 2:
            continue
        held += 1
        owed = passes.owed_before(load["cycle"], whole=True)
        if owed is None or owed >= ROW_PASS_LIMIT:
            problems.append(f"load at cycle {load['cycle']} with {load['before']} units in flight and "
                            f"{owed} owed in whole charges, limit {ROW_PASS_LIMIT}")
    dut._log.info("%d loads after %s with two or more units in flight", held, what)
    check_checker(dut)
    assert not problems, "; ".join(problems[:4])
    assert held > 0, f"no load after {what} was made with two units in flight"


@cocotb.test()
async def test_kill_after_row_pass(dut):
    """A context killed with reported units in flight starts again with no halves counted.

    The context runs units of about 4,096 terms whose row passes are reported, and is killed
    while two or more of them are in flight with their halves counted. After it is reopened,
    its new layer gets no row-pass report, so with two units in flight every load must follow
    an owed time of whole charges below the limit.
    """
    env, passes, layers = await reported_units_in_flight(dut, 44)
    await env.kill_ctx(0)
    await env.wait_for(lambda: env.idle(0), 50, "idle after the kill")

    # Reopen and run a layer whose row passes are never reported
    await env.close_ctx(0)
    passes.reporting = False
    reopened = env.cycle
    env.units.clear()
    await open_and_post(env, 0, 1, [layers[1]])
    await env.wait_for(lambda: len(env.dones) == 1, 200000, "the layer after the reopen")
    passes.stop()
    compare_units(dut._log, env.units, plan_of(env, *layers[1]), layers[1][0], "layer after the reopen")

    check_whole_charges(dut, passes, reopened, "the reopen")


@cocotb.test()
async def test_reset_after_row_pass(dut):
    """A reset with reported units in flight leaves no halves counted.

    As in the kill test, the context is reset while two or more reported units are in flight,
    together with the bench's memory and engine, and then runs a layer whose row passes are
    never reported, so every load with two units in flight must follow an owed time of whole
    charges below the limit.
    """
    env, passes, layers = await reported_units_in_flight(dut, 45)
    passes.reporting = False
    dut.rst_n.value = 0
    env.reset_models()
    await env.cycles(5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    released = env.cycle

    # Run a layer whose row passes are never reported
    await open_and_post(env, 0, 1, [layers[1]])
    await env.wait_for(lambda: len(env.dones) == 1, 200000, "the layer after the reset")
    passes.stop()
    compare_units(dut._log, env.units, plan_of(env, *layers[1]), layers[1][0], "layer after the reset")

    check_whole_charges(dut, passes, released, "the reset")
