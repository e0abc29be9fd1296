# Seeded multi-tenant release probe

import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from model import regs

from axi_port import Timing
from env import FEAT_OUT_FILL, Env, cycles_ns
from port_trace import RequestTrace
from graphs import power_law, to_csc, uniform_degree
from layers import bf16_layer, gcn_int8, gin_chain, readout_bf16, readout_int8, sampled_layer

PROBE_CYCLES = 120_000
POLL_CYCLES = 16
KINDS = ("gcn", "sum", "mean", "max", "min", "sampled", "gin", "readout", "hub")
FLEN_IN = (1, 3, 16, 37, 63, 64, 100, 127, 128, 200, 257, 500, 602)
FLEN_OUT = (1, 5, 16, 33, 64, 100, 130)
HITS = ("abort", "disable", "ring_tail", "desc", "window", "graph", "rd_err", "wr_err", "cq_err")

# Completions that may be finished and not yet counted behind a kill: the record in flight,
# four waiting behind it and the layer running
COMPLETIONS_BEHIND = 6

# Multiply-accumulates of one layer, BF16 counted four times
COMBINATION_BUDGET = 2_000_000

# Graph, feat_in, weights and feat_out windows, room for five layers and their outputs
WINDOW_SIZES = (1 << 20, 4 << 20, 1 << 20, 4 << 20)


@dataclass
class Tenant:
    """One context of the probe, its layers and what is done to it."""

    context: object
    aliased: bool = False
    layers: list = field(default_factory=list)
    posts: list = field(default_factory=list)
    hit: str = None
    hit_layer: int = 0
    hit_detail: str = ""
    kill_at: int = None
    kill_cycle: int = None
    done_low: int = 0
    fault_seen: int = None
    finished: bool = False
    reopened: bool = False
    lives: int = 1
    fault_range: tuple = None

    @property
    def ctx(self):
        return self.context.ctx


def _final(layer):
    return layer[-1]


def _spans(tenant, layer):
    """Feat_out spans (offset, length) of one layer's output rows and readout row."""
    first = layer[0]
    final = _final(layer)
    spans = [(final.x_out, final.nv * final.flen_out * final.esize)]
    if first.readout:
        spans.append((first.ro_ptr, 4 * first.flen_out))
    return spans


def _describe(layer):
    first = layer[0]
    final = _final(layer)
    kind = "gin" if first.mlp_next else "sampled" if first.sampled else f"agg {first.agg}"
    return (f"{kind} {'BF16' if first.fmt else 'INT8'} nv {first.nv} flen {first.flen_in}"
            f"->{final.flen_out} self {first.self_loop} readout {first.readout}")


# Layer plans

def _random_layer(env, tenant, rng, seed, previous=None):
    """Place one random layer (a list of one descriptor, or two for a chain)."""
    context = tenant.context
    fmt = rng.choice((regs.FMT_INT8, regs.FMT_BF16))
    nv = rng.choice((rng.randint(8, 60), rng.randint(60, 250)))
    flen_in = rng.choice(FLEN_IN[:9]) if rng.random() < 0.7 else rng.choice(FLEN_IN)
    flen_out = rng.choice(FLEN_OUT)

    # Keep the combination work of a layer within the probe's budget
    scale = 4 if fmt == regs.FMT_BF16 else 1
    while nv > 8 and nv * flen_in * flen_out * scale > COMBINATION_BUDGET:
        nv //= 2
    while flen_out > 16 and nv * flen_in * flen_out * scale > COMBINATION_BUDGET:
        flen_out //= 2
    loop = rng.randint(0, 1)
    act = rng.randint(0, 1)

    # Read the previous layer's output rows on a context whose feat_in is its feat_out
    if previous is not None:
        prev = _final(previous)
        agg = rng.choice((regs.AGG_SUM_COEF, regs.AGG_SUM, regs.AGG_MEAN, regs.AGG_MAX))
        build = bf16_layer if prev.fmt else gcn_int8
        scale = 4 if prev.fmt == regs.FMT_BF16 else 1
        while flen_out > 1 and prev.nv * prev.flen_out * flen_out * scale > COMBINATION_BUDGET:
            flen_out //= 2
        desc = build(env, context, prev.nv, prev.flen_out, flen_out, seed, agg=agg,
                     self_loop=loop, act=act)
        return [desc.copy(x_in=prev.x_out)]

    kind = rng.choice(KINDS)
    if kind == "gin":
        hidden = rng.choice((16, 33, 64, 128))
        while nv > 8 and nv * (flen_in + flen_out) * hidden * scale > COMBINATION_BUDGET:
            nv //= 2
        return gin_chain(env, context, nv, flen_in, hidden, flen_out, seed, fmt=fmt,
                         eps=rng.choice((0.0, 0.1, 0.5)))
    if kind == "sampled":
        agg = rng.choice((regs.AGG_MEAN, regs.AGG_SUM, regs.AGG_MAX, regs.AGG_MIN))
        return [sampled_layer(env, context, nv, rng.randint(1, 12), flen_in, flen_out, seed,
                              fmt=fmt, agg=agg)]
    if kind == "readout":
        build = readout_bf16 if fmt else readout_int8
        return [build(env, context, seed, rng.choice((regs.RO_SUM, regs.RO_MEAN, regs.RO_MAX)))]
    build = bf16_layer if fmt else gcn_int8
    if kind == "hub":
        colptr, rowidx, _ = power_law(nv, 4.0, hubs=rng.randint(1, 2),
                                      hub_degree=rng.randint(200, 1500), seed=seed)
        agg = rng.choice((regs.AGG_SUM_COEF, regs.AGG_SUM, regs.AGG_MEAN, regs.AGG_MAX,
                          regs.AGG_MIN))
        return [build(env, context, nv, flen_in, flen_out, seed, graph=(colptr, rowidx), agg=agg,
                      self_loop=loop, act=act)]
    agg = {"gcn": regs.AGG_SUM_COEF, "sum": regs.AGG_SUM, "mean": regs.AGG_MEAN,
           "max": regs.AGG_MAX, "min": regs.AGG_MIN}[kind]
    return [build(env, context, nv, flen_in, flen_out, seed, agg=agg, self_loop=loop, act=act)]


def _plan_layers(env, tenant, rng, seed, count):
    layers = []
    for index in range(count):
        previous = layers[-1] if tenant.aliased and layers and rng.random() < 0.7 else None
        layers.append(_random_layer(env, tenant, rng, seed + 31 * index, previous))
    return layers


# Faults built into a layer

def _graph_arrays(context, desc):
    graph = context.mirror[regs.WIN_GRAPH]
    colptr = np.frombuffer(bytes(graph[desc.colptr:desc.colptr + 4 * (desc.nv + 1)]), dtype="<u4")
    edges = int(colptr[-1])
    rowidx = np.frombuffer(bytes(graph[desc.rowidx:desc.rowidx + 4 * edges]), dtype="<u4")
    return colptr, rowidx


def _overwrite_word(env, context, offset, value):
    env.put(context, regs.WIN_GRAPH, offset, int(value).to_bytes(4, "little"))


def _spoil_descriptor(tenant, rng):
    """Make the first descriptor of the hit layer fail one static check."""
    layer = tenant.layers[tenant.hit_layer]
    desc = layer[0]
    choice = rng.choice(("rsv", "code", "align", "range", "chain"))
    if choice == "rsv":
        word, mask = rng.choice(((0, 1 << 3), (0, 1 << 13), (1, 1 << 30), (2, 1 << 28),
                                 (3, 1 << 12), (5, 1 << 24), (6, 1 << 31)))
        layer[0] = desc.copy(extra_bits={word: mask})
    elif choice == "code":
        layer[0] = desc.copy(agg=rng.choice((5, 6, 7)))
    elif choice == "align":
        name = rng.choice(("x_in", "x_out", "w", "bias"))
        layer[0] = desc.copy(**{name: getattr(desc, name) + 64})
    elif choice == "range":
        change = rng.choice((dict(flen_in=1025), dict(flen_out=0), dict(nv=0),
                             dict(agg_shift=48)))
        layer[0] = desc.copy(**change)
    elif desc.mlp_next:
        layer[1] = layer[1].copy(chained=0)
    else:
        layer[0] = desc.copy(mlp_next=1, hidden=_final(layer).flen_out)
    tenant.hit_detail = f"descriptor {choice}"


def _spoil_window(env, tenant, rng):
    """Point one array of the hit layer wholly past its window."""
    context = tenant.context
    layer = tenant.layers[tenant.hit_layer]
    desc = layer[0]
    choices = ["x_in", "w"] + ([] if desc.sampled else ["colptr"])
    choice = rng.choice(choices)
    window = {"x_in": regs.WIN_FEAT_IN, "w": regs.WIN_WEIGHTS, "colptr": regs.WIN_GRAPH}[choice]
    offset = context.windows[window].length + 128 * rng.randint(0, 64)
    layer[0] = desc.copy(**{choice: offset})
    tenant.hit_detail = f"{choice} past its window"

    # Any request of the array may be the first that fails
    start = context.bus(window, offset)
    if choice == "x_in":
        size = desc.nv * desc.flen_in * desc.esize
    elif choice == "w":
        size = desc.flen_in * desc.flen_out * desc.esize
    else:
        size = 4 * (desc.nv + 1)
    return start - start % 128, start + size + 128


def _spoil_graph(env, tenant, rng):
    """Break one colptr, rowidx or sidx entry of the hit layer."""
    context = tenant.context
    desc = tenant.layers[tenant.hit_layer][0]
    if desc.sampled:
        sidx = np.frombuffer(bytes(context.mirror[regs.WIN_GRAPH][
            desc.coef:desc.coef + 4 * desc.nv * desc.samples]), dtype="<u4")
        slots = np.nonzero(sidx != regs.SIDX_EMPTY)[0]
        slot = int(rng.choice(list(slots)))
        _overwrite_word(env, context, desc.coef + 4 * slot, desc.nv + rng.randint(0, 9))
        tenant.hit_detail = f"sidx slot {slot} out of range"
        return
    colptr, rowidx = _graph_arrays(context, desc)
    choices = []
    raised = [v for v in range(1, desc.nv + 1) if colptr[v - 1] > 0]
    if raised:
        choices.append("colptr")
    lasts = [int(colptr[v + 1]) - 1 for v in range(desc.nv) if colptr[v + 1] > colptr[v]]
    if lasts:
        choices.append("row_range")
    ordered = [int(colptr[v + 1]) - 1 for v in range(desc.nv)
               if colptr[v + 1] - colptr[v] >= 2 and rowidx[int(colptr[v + 1]) - 2] > 0]
    if ordered:
        choices.append("row_order")
    choice = rng.choice(choices)
    if choice == "colptr":
        vertex = rng.choice(raised)
        _overwrite_word(env, context, desc.colptr + 4 * vertex, 0)
        tenant.hit_detail = f"colptr entry {vertex} set to 0"
    elif choice == "row_range":
        edge = rng.choice(lasts)
        _overwrite_word(env, context, desc.rowidx + 4 * edge, desc.nv + rng.randint(0, 9))
        tenant.hit_detail = f"rowidx entry {edge} out of range"
    else:
        edge = rng.choice(ordered)
        _overwrite_word(env, context, desc.rowidx + 4 * edge, 0)
        tenant.hit_detail = f"rowidx entry {edge} below its predecessor"


def _inject_read_error(env, tenant, rng):
    """Answer SLVERR on a colptr beat, or on the first beat of a feature row that is read."""
    context = tenant.context
    layer = tenant.layers[tenant.hit_layer]
    desc = layer[0]
    targets = []
    if not desc.sampled and desc.nv >= 48:
        targets.append("colptr")
    colptr, rowidx = (None, None) if desc.sampled else _graph_arrays(context, desc)
    if not tenant.aliased and (desc.sampled or len(rowidx) or desc.self_loop):
        targets.append("row")
    if not targets:
        return None
    choice = rng.choice(targets)
    if choice == "colptr":
        start = context.bus(regs.WIN_GRAPH, desc.colptr)
        end = start + 4 * (desc.nv + 1)
        beat = (start + 63) // 64 * 64 + 64 * rng.randrange(0, (end - start) // 64 - 1)
        assert start <= beat and beat + 64 <= end
        tenant.hit_detail = f"SLVERR on colptr beat {beat:#x}"
    else:
        if desc.sampled:
            sidx = np.frombuffer(bytes(context.mirror[regs.WIN_GRAPH][
                desc.coef:desc.coef + 4 * desc.nv * desc.samples]), dtype="<u4")
            rows = sorted({int(row) for row in sidx if row != regs.SIDX_EMPTY})
            if desc.self_loop:
                rows = list(range(desc.nv))
        elif len(rowidx):
            rows = sorted({int(row) for row in rowidx})
        else:
            rows = list(range(desc.nv))
        row = rng.choice(rows)
        first = context.bus(regs.WIN_FEAT_IN, desc.x_in + row * desc.flen_in * desc.esize)
        beat = first - first % 64
        tenant.hit_detail = f"SLVERR on the first beat of feature row {row} at {beat:#x}"
    env.error_ranges.append((beat, beat + 64))
    return beat - beat % 128, beat + 64


def _inject_write_error(env, tenant, rng):
    context = tenant.context
    final = _final(tenant.layers[tenant.hit_layer])
    size = final.nv * final.flen_out * final.esize
    offset = rng.randrange(0, size)
    beat = context.bus(regs.WIN_FEAT_OUT, final.x_out + offset)
    beat -= beat % 64
    env.error_ranges.append((beat, beat + 64))
    tenant.hit_detail = f"SLVERR on the output beat at {beat:#x}"
    return max(beat - 1024 + 64, context.bus(regs.WIN_FEAT_OUT, final.x_out) - 64), beat + 64


def _inject_record_error(env, tenant):
    context = tenant.context
    record = context.bus(regs.WIN_FEAT_OUT, context.cq_base + 64 * tenant.hit_layer)
    env.error_ranges.append((record, record + 64))
    tenant.hit_detail = f"SLVERR on completion record {tenant.hit_layer}"
    return record, record + 1


# The probe

class Probe:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.env = Env(dut, seed=seed)
        self.tenants = []
        self.problems = []
        self.start_cycle = 0
        self.begin = 0

    @property
    def log(self):
        return self.env.log

    def problem(self, message):
        self.log.error("seed %d: %s", self.seed, message)
        self.problems.append(message)

    async def setup(self):
        env = self.env
        rng = self.rng
        await env.start()
        env.recording = True
        self.start_cycle = env.cycle
        for port in env.ports:
            slow = rng.random() < 0.3
            timing = Timing(
                read_latency=(rng.randint(2, 30), rng.randint(40, 400 if slow else 150)),
                write_latency=(rng.randint(2, 20), rng.randint(30, 300 if slow else 100)),
                ar_stall=rng.choice((0.0, 0.05, 0.2, 0.4)), aw_stall=rng.choice((0.0, 0.1, 0.3)),
                w_stall=rng.choice((0.0, 0.1, 0.3)), r_gap=rng.choice((0.0, 0.1, 0.3)),
                b_gap=rng.choice((0.0, 0.1, 0.4)))
            port.set_timing(timing)
            self.log.info("port %d: %s", port.index, timing)
        cap = rng.choice((16, 40, 64, 256, 1024, 4096))
        quantum = rng.choice((64, 256, 1024, 4096))
        await env.write_ok(regs.WU_CAP, cap)
        await env.write_ok(regs.QUANTUM, quantum)
        if rng.random() < 0.3:
            env.port_mask = rng.choice((0x3, 0x6, 0x21))
            await env.write_ok(regs.PORT_MASK, env.port_mask)
        self.log.info("seed %d: WU_CAP %d QUANTUM %d PORT_MASK %#x", self.seed, cap, quantum,
                      env.port_mask)

    def plan(self):
        env = self.env
        rng = self.rng
        chosen = rng.sample(range(regs.NUM_CONTEXTS), rng.randint(4, regs.NUM_CONTEXTS))
        hits = rng.randint(2, min(4, len(chosen) - 2))
        streams = rng.sample(range(1 << 8), len(chosen))
        for order, ctx in enumerate(chosen):
            context = env.context(ctx, stream=streams[order] << 8 | 0x40 | ctx,
                                  qos=rng.randrange(16), weight=rng.choice((1, 1, 2, 4, 8, 255)),
                                  sizes=WINDOW_SIZES)
            if rng.random() < 0.2:
                context.rd_tb = rng.choice((256, 512, 2048)) << 16 | rng.choice((8, 16, 32))
            if rng.random() < 0.2:
                context.wr_tb = rng.choice((64, 256, 1024)) << 16 | rng.choice((4, 8, 16))
            tenant = Tenant(context, aliased=rng.random() < 0.25)
            if tenant.aliased:
                env.alias(context, regs.WIN_FEAT_IN, regs.WIN_FEAT_OUT)
            if order < hits:
                tenant.hit = rng.choice(HITS)
            count = rng.randint(1, 4)
            tenant.layers = _plan_layers(env, tenant, rng, self.seed * 1000 + 100 * ctx, count)
            self.tenants.append(tenant)
        rng.shuffle(self.tenants)
        for tenant in self.tenants:
            self._arm(tenant)
            self._schedule_posts(tenant)
            self.log.info("context %d (weight %d, RD_TB %#x, WR_TB %#x%s): %s%s", tenant.ctx,
                          tenant.context.weight, tenant.context.rd_tb, tenant.context.wr_tb,
                          ", feat_in on feat_out" if tenant.aliased else "",
                          "; ".join(_describe(layer) for layer in tenant.layers),
                          f"; hit {tenant.hit} at layer {tenant.hit_layer} {tenant.hit_detail}"
                          if tenant.hit else "")

    def _arm(self, tenant):
        """Build the fault of a hit context into its layers and memory."""
        rng = self.rng
        env = self.env
        tenant.hit_layer = rng.randrange(len(tenant.layers))
        tenant.fault_range = None
        hit = tenant.hit
        if hit in ("abort", "disable", "ring_tail"):
            tenant.kill_at = rng.randint(300, 6000)
        elif hit == "desc":
            _spoil_descriptor(tenant, rng)
        elif hit == "window":
            tenant.fault_range = _spoil_window(env, tenant, rng)
        elif hit == "graph":
            _spoil_graph(env, tenant, rng)
        elif hit == "rd_err":
            tenant.fault_range = _inject_read_error(env, tenant, rng)
            if tenant.fault_range is None:
                tenant.hit = "abort"
                tenant.kill_at = rng.randint(300, 6000)
        elif hit == "wr_err":
            tenant.fault_range = _inject_write_error(env, tenant, rng)
        elif hit == "cq_err":
            tenant.fault_range = _inject_record_error(env, tenant)

    def _schedule_posts(self, tenant):
        """Post a clean context's layers in one or two doorbells, a hit one's in one."""
        rng = self.rng
        start = rng.choice((0, 0, rng.randint(100, 4000)))
        layers = list(range(len(tenant.layers)))
        if tenant.hit is None and len(layers) > 1 and rng.random() < 0.5:
            cut = rng.randint(1, len(layers) - 1)
            tenant.posts = [(start, layers[:cut]), (start + rng.randint(500, 8000), layers[cut:])]
        else:
            tenant.posts = [(start, layers)]
        if tenant.kill_at is not None:
            tenant.kill_at += start

    async def post(self, tenant, indexes):
        env = self.env
        context = tenant.context
        await env.post(context, [desc for index in indexes for desc in tenant.layers[index]])
        self.log.info("context %d: doorbell %d for layers %s at cycle %d", tenant.ctx,
                      context.tail, indexes, env.cycle)

    async def kill(self, tenant):
        env = self.env
        base = regs.ctx_reg(tenant.ctx, 0)
        tenant.done_low = await env.read_ok(base + regs.DONE_COUNT)
        if tenant.hit == "abort":
            await env.write_ok(base + regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_ABORT)
        elif tenant.hit == "disable":
            await env.write_ok(base + regs.CTRL, 0)
        else:
            value = self.rng.choice((tenant.context.ring_size, tenant.context.ring_size + 7,
                                     0xFFFF, 0x12345678))
            tenant.fault_range = (value, value + 1)
            await env.write_ok(base + regs.RING_TAIL, value)
        tenant.kill_cycle = env.cycle
        self.log.info("context %d: %s at cycle %d with DONE_COUNT %d, %d transactions out",
                      tenant.ctx, tenant.hit, env.cycle, tenant.done_low,
                      sum(port.outstanding(tenant.context.stream) for port in env.ports))

    async def run(self, cycles):
        env = self.env
        begin = self.begin = env.cycle
        for tenant in self.tenants:
            await env.open(tenant.context)
        posts = sorted(((begin + at, tenant, indexes) for tenant in self.tenants
                        for at, indexes in tenant.posts), key=lambda item: item[0])
        deadline = begin + cycles
        while True:
            now = env.cycle
            while posts and posts[0][0] <= now:
                _, tenant, indexes = posts.pop(0)
                if tenant.kill_cycle is None:
                    await self.post(tenant, indexes)
            for tenant in self.tenants:
                if tenant.finished:
                    continue
                if tenant.kill_at is not None and tenant.kill_cycle is None \
                        and env.cycle >= begin + tenant.kill_at and not tenant.reopened:
                    await self.kill(tenant)
                await self.poll(tenant, posts)
            if all(tenant.finished for tenant in self.tenants) and not posts:
                break
            if env.cycle > deadline:
                waiting = [await self.describe_hang(tenant)
                           for tenant in self.tenants if not tenant.finished]
                raise AssertionError(
                    f"watchdog: {'; '.join(waiting)} not finished after {cycles} cycles; reads "
                    f"{env.port_counts('read')}, writes {env.port_counts('write')}, "
                    f"outstanding {[port.outstanding() for port in env.ports]}")
            await ClockCycles(self.dut.clk, POLL_CYCLES)

    async def describe_hang(self, tenant):
        """Registers of a context that did not finish, and its transactions still at the ports."""
        env = self.env
        base = regs.ctx_reg(tenant.ctx, 0)
        values = {name: await env.read_ok(base + offset) for name, offset in (
            ("DONE_COUNT", regs.DONE_COUNT), ("FAULT", regs.FAULT), ("STATUS", regs.STATUS),
            ("RING_HEAD", regs.RING_HEAD), ("RING_TAIL", regs.RING_TAIL))}
        stream = tenant.context.stream
        reads = [(cycle, address) for cycle, _, user, address, _ in env.requests if user == stream]
        recent = sorted({address for cycle, address in reads if cycle > env.cycle - 10_000})
        self.log.error("context %d: %d reads at the ports, last at cycle %s, %d reads in the last "
                       "10,000 cycles over %d addresses, first %s", tenant.ctx, len(reads),
                       reads[-1][0] if reads else None,
                       sum(1 for cycle, _ in reads if cycle > env.cycle - 10_000), len(recent),
                       [hex(address) for address in recent[:8]])
        pending = [f"port {port.index} read {burst.address:#x} since cycle {burst.accepted}"
                   for port in env.ports for burst in port.reads if burst.user == stream]
        pending += [f"port {port.index} write {burst.address:#x} since cycle {burst.accepted}"
                    for port in env.ports for burst in port.writes if burst.user == stream]
        others = [f"port {port.index} {kind} {burst.address:#x} of StreamID {burst.user:#x} "
                  f"since cycle {burst.accepted}"
                  for port in env.ports for kind, bursts in (("read", port.reads),
                                                              ("write", port.writes))
                  for burst in bursts if burst.user != stream]
        message = (f"context {tenant.ctx} ({tenant.hit or 'clean'}{', reopened' if tenant.reopened else ''}, "
                   f"{tenant.context.expected_done} completions expected, "
                   + ", ".join(f"{name} {value:#x}" for name, value in values.items())
                   + f", at the ports: {pending[:4] or 'nothing'}, others {others[:4]})")
        self.log.error("%s", message)
        return message

    async def poll(self, tenant, posts):
        env = self.env
        context = tenant.context
        base = regs.ctx_reg(tenant.ctx, 0)
        fault = await env.read_ok(base + regs.FAULT)
        status = await env.read_ok(base + regs.STATUS)
        if tenant.hit and not tenant.reopened:
            if fault and tenant.fault_seen is None:
                tenant.fault_seen = env.cycle
                self.log.info("context %d: FAULT %#x seen at cycle %d", tenant.ctx, fault,
                              env.cycle)
            killed_at = tenant.kill_cycle if tenant.kill_cycle is not None else tenant.fault_seen
            if killed_at is None:
                done = await env.read_ok(base + regs.DONE_COUNT)
                pending = any(item[1] is tenant for item in posts)
                if done >= len(tenant.layers) and not pending and tenant.kill_at is None:
                    self.problem(f"context {tenant.ctx}: all {done} layers completed although "
                                 f"{tenant.hit} ({tenant.hit_detail}) was injected")
                    tenant.finished = True
                return
            if status & regs.STATUS_QUIESCED:
                taken = env.cycle - killed_at
                self.log.info("context %d quiesced %d cycles after the kill was %s", tenant.ctx,
                              taken, "written" if tenant.kill_cycle is not None else "seen")
                if taken > regs.QUIESCE_CYCLES:
                    self.problem(f"context {tenant.ctx} quiesced {taken} cycles after its kill")
                outstanding = sum(port.outstanding(context.stream) for port in env.ports)
                if outstanding:
                    self.problem(f"context {tenant.ctx} shows quiesced with {outstanding} "
                                 f"transactions outstanding")
                await self.check_killed(tenant)
                if self.rng.random() < 0.7:
                    await self.reopen(tenant)
                else:
                    tenant.finished = True
            elif env.cycle - killed_at > regs.QUIESCE_CYCLES + 4 * POLL_CYCLES:
                self.problem(f"context {tenant.ctx} ({tenant.hit}, {tenant.hit_detail}) not "
                             f"quiesced {env.cycle - killed_at} cycles after its kill, STATUS "
                             f"{status:#x}, FAULT {fault:#x}")
                tenant.finished = True
            return
        if fault:
            self.problem(f"context {tenant.ctx} faulted with {regs.FAULT_NAMES.get(fault, fault)} "
                         f"without an injected fault")
            tenant.finished = True
            return
        done = await env.read_ok(base + regs.DONE_COUNT)
        pending = any(item[1] is tenant for item in posts)
        if done >= context.expected_done and not pending and not status & regs.STATUS_BUSY:
            self.log.info("context %d: %d layers done at cycle %d", tenant.ctx, done, env.cycle)
            tenant.finished = True

    def _expected_done_range(self, tenant):
        """Lowest and highest DONE_COUNT the specification allows after the kill."""
        count = len(tenant.layers)
        if tenant.hit in ("abort", "disable", "ring_tail"):
            return tenant.done_low, count
        if tenant.hit == "cq_err":
            return tenant.hit_layer, tenant.hit_layer
        return 0, tenant.hit_layer

    def _settle_image(self, tenant, done):
        """Fix the expected feat_out image of a killed context that counted done layers.

        Records from done on are never written. Layers the kill may have cut keep their spans
        out of the compare, and layers that could not have started keep the fill.
        """
        context = tenant.context
        window = context.mirror[regs.WIN_FEAT_OUT]
        fill = bytes([FEAT_OUT_FILL])
        hit = tenant.hit
        k = tenant.hit_layer
        for index, layer in enumerate(tenant.layers):
            slot = context.cq_base + 64 * index
            if index >= done:
                window[slot:slot + 64] = fill * 64
            if hit in ("abort", "disable", "ring_tail"):
                cut = done <= index < done + COMPLETIONS_BEHIND
                untouched = index >= done + COMPLETIONS_BEHIND
            elif hit == "cq_err":
                cut = k < index < k + COMPLETIONS_BEHIND
                untouched = index >= k + COMPLETIONS_BEHIND
            else:
                # The next descriptor is fetched and planned while the layer before it runs,
                # so a fault found there may cut that layer
                early = hit == "desc" or "colptr" in tenant.hit_detail \
                    or "sidx" in tenant.hit_detail
                cut = (index == k and hit != "desc") or (early and index == k - 1 >= done)
                untouched = index > k or (index == k and hit == "desc")
            for offset, length in _spans(tenant, layer):
                if untouched:
                    window[offset:offset + length] = fill * length
                elif cut:
                    context.dirty_ranges.append((offset, length))

    async def check_killed(self, tenant):
        env = self.env
        context = tenant.context
        base = regs.ctx_reg(tenant.ctx, 0)
        done = await env.read_ok(base + regs.DONE_COUNT)
        fault = await env.read_ok(base + regs.FAULT)
        status = await env.read_ok(base + regs.STATUS)
        address = (await env.read_ok(base + regs.FAULT_ADDR_LO)
                   | (await env.read_ok(base + regs.FAULT_ADDR_HI) & 0xFFFF) << 32)
        pending = await env.read_ok(base + regs.IRQ)
        self.log.info("context %d after %s: DONE_COUNT %d FAULT %#x FAULT_ADDR %#x STATUS %#x "
                      "IRQ %d", tenant.ctx, tenant.hit, done, fault, address, status, pending)
        problems = []
        expected_code = {"abort": regs.FAULT_ABORT, "disable": regs.FAULT_NONE,
                         "ring_tail": regs.FAULT_RING_TAIL, "rd_err": regs.FAULT_RD_ERR,
                         "wr_err": regs.FAULT_WR_ERR, "cq_err": regs.FAULT_CQ_ERR}.get(
                             tenant.hit, context.expected_fault)
        if tenant.hit == "disable":
            # Clearing ENABLE records no fault and leaves DONE_COUNT to the reopen, so the
            # count is taken from the records in memory
            done = self._records_in_memory(tenant)
        low, high = self._expected_done_range(tenant)
        if not low <= done <= high:
            problems.append(f"DONE_COUNT {done}, expected {low}..{high}")
        if fault != expected_code:
            problems.append(f"FAULT {fault:#x}, expected {expected_code:#x}")
        if expected_code != regs.FAULT_NONE:
            if tenant.hit == "abort":
                low_address, high_address = 0, 1
            elif tenant.fault_range is not None:
                low_address, high_address = tenant.fault_range
            else:
                low_address, high_address = context.fault_addresses
            if not low_address <= address < high_address:
                problems.append(f"FAULT_ADDR {address:#x}, expected {low_address:#x}.."
                                f"{high_address - 1:#x}")
            if not status & regs.STATUS_KILLED or (status >> 8) & 0xFF != expected_code:
                problems.append(f"STATUS {status:#x} does not show killed with the fault")
        should_pend = done > 0 or expected_code != regs.FAULT_NONE
        if pending != int(should_pend):
            problems.append(f"IRQ.PENDING {pending}, expected {int(should_pend)}")
        self._settle_image(tenant, done)
        problems += env.compare_outputs(context)
        for message in problems:
            self.problem(f"context {tenant.ctx} ({tenant.hit}, {tenant.hit_detail}): {message}")

    def _records_in_memory(self, tenant):
        context = tenant.context
        count = 0
        for index in range(len(tenant.layers)):
            address = context.bus(regs.WIN_FEAT_OUT, context.cq_base + 64 * index)
            seen = self.env.memory.read(address, 64)
            if seen == bytes([FEAT_OUT_FILL]) * 64:
                break
            count += 1
        return count

    async def reopen(self, tenant):
        """Reopen a quiesced context and give it fresh layers, one over the cut layer's rows."""
        env = self.env
        rng = self.rng
        context = tenant.context
        await env.write_ok(regs.ctx_reg(tenant.ctx, regs.CTRL), 0)
        env.error_ranges = [item for item in env.error_ranges
                            if not context.windows[0].base <= item[0] < context.windows[3].end()]
        await env.open(context)
        old = tenant.layers[tenant.hit_layer][0]
        tenant.lives += 1
        tenant.layers = _plan_layers(env, tenant, rng,
                                     self.seed * 1000 + 500 + 10 * tenant.ctx + tenant.lives,
                                     rng.randint(1, 2))
        first = tenant.layers[0][0]
        size = first.nv * first.flen_in * first.esize
        if not tenant.aliased and old.x_in % 128 == 0 \
                and old.x_in + size <= context.windows[regs.WIN_FEAT_IN].length:
            raw = bytes(context.mirror[regs.WIN_FEAT_IN][first.x_in:first.x_in + size])
            env.put(context, regs.WIN_FEAT_IN, old.x_in, raw)
            tenant.layers[0][0] = first.copy(x_in=old.x_in)
        tenant.reopened = True

        # Clear the completion queue and the interrupt, as a driver does when it reopens a
        # context, because a reopen clears neither
        env.put(context, regs.WIN_FEAT_OUT, context.cq_base,
                bytes([FEAT_OUT_FILL]) * 64 * context.cq_size)
        await env.write_ok(regs.ctx_reg(tenant.ctx, regs.IRQ), 1)

        # Kill some reopened contexts once more, so kills meet leftovers of the last one
        if tenant.lives <= 2 and rng.random() < 0.35:
            tenant.hit = rng.choice(("abort", "disable"))
            tenant.hit_detail = f"in life {tenant.lives}"
            tenant.hit_layer = 0
            tenant.kill_at = env.cycle - self.begin + rng.randint(100, 4000)
            tenant.kill_cycle = tenant.fault_seen = tenant.fault_range = None
            tenant.reopened = False
        self.log.info("context %d reopened at cycle %d: %s%s", tenant.ctx, env.cycle,
                      "; ".join(_describe(layer) for layer in tenant.layers),
                      f"; {tenant.hit} at cycle {self.begin + tenant.kill_at}"
                      if not tenant.reopened else "")
        await self.post(tenant, list(range(len(tenant.layers))))

    async def finish(self):
        env = self.env
        for tenant in self.tenants:
            if tenant.hit and not tenant.reopened:
                for message in env.compare_outputs(tenant.context):
                    self.problem(f"context {tenant.ctx} at the end: {message}")
                continue
            try:
                await env.check_context(tenant.context)
            except AssertionError as failure:
                self.problem(str(failure).splitlines()[0])

        # Quiesce the whole block: every context must end idle with nothing outstanding
        qstatus, taken = await env.quiesce_all()
        outstanding = sum(port.outstanding() for port in env.ports)
        self.log.info("QUIESCE: QSTATUS %#x after %d cycles, %d transactions outstanding",
                      qstatus, taken, outstanding)
        if not qstatus & regs.QSTATUS_ALL_IDLE or taken > regs.QUIESCE_CYCLES:
            self.problem(f"QSTATUS {qstatus:#x} {taken} cycles after QUIESCE at the end")
        if outstanding:
            self.problem(f"{outstanding} transactions outstanding under ALL_IDLE at the end")
        await env.write_ok(regs.QUIESCE, 0)
        self.log.info("seed %d: %d cycles simulated, %d reads and %d writes at the ports",
                      self.seed, env.cycle - self.start_cycle, sum(env.port_counts("read")),
                      sum(env.port_counts("write")))
        problems = self.problems + env.errors[:5]
        assert not problems, f"seed {self.seed}: {len(problems)} problems, first: {problems[0]}"


async def release_probe(dut, seed, cycles=PROBE_CYCLES):
    cycles = int(cocotb.plusargs.get("release_cycles", cycles))
    probe = Probe(dut, seed)
    await probe.setup()
    probe.plan()
    await probe.run(cycles)
    await probe.finish()


@cocotb.test(timeout_time=cycles_ns(PROBE_CYCLES + 30_000), timeout_unit="ns")
@cocotb.parametrize(seed=[1, 2, 3])
async def test_release_probe(dut, seed):
    """Random tenants with every layer kind, random port timing, and kills, faults and
    reopens injected into some contexts while the others run."""
    await release_probe(dut, seed)


# A read-limited context reopened among running contexts, on hub pieces

HUB_CAP = 16
HUB_RATE = 8
HUB_DEPTH = 256


def _span(start, count):
    return 0 if count == 0 else (start + count - 1) // 64 - start // 64 + 1


def _pad16(value):
    return (value + 15) // 16 * 16


def layer_need(desc, colptr, wu_cap, depth):
    """Work units of a read-limited layer that is not sampled, and the sum of their needs
    min(B + 8, depth), cut as the interface specification gives (Work units and scheduling,
    Read reservation, Intervals)."""
    row = desc.flen_in * desc.esize
    rest = row % 64
    slot = -(-row // 64) + (0 if rest & (rest - 1) == 0 else 1)
    fits = max(0, 64 * depth - 1349) // (64 * slot + 6)
    agg_factor = -(-row // 256)
    if row > 256:
        wu_cap = min(wu_cap, 2048 // agg_factor)
    cap = max(2, min(wu_cap, fits))
    group_cost = -(-desc.flen_out // 64) * desc.flen_in * (4 if desc.fmt else 1)
    limit = cap * agg_factor
    vmax = min(1024, 131072 // _pad16(desc.flen_in), 32 * max(1, 4096 // group_cost))
    coef_on = desc.agg == regs.AGG_SUM_COEF
    units = []

    def add(first, vertices, first_edge, edges, terms):
        bound = (_span(desc.colptr + 4 * first, 4 * vertices + 4)
                 + _span(desc.rowidx + 4 * first_edge, 4 * edges) + terms * slot)
        if coef_on:
            bound += _span(desc.coef + 2 * first_edge, 2 * edges)
        if coef_on and desc.self_loop:
            bound += _span(desc.selfcoef + 2 * first, 2 * vertices)
        units.append(min(bound + 8, depth))

    first = None
    terms = 0
    for vertex in range(desc.nv):
        count = int(colptr[vertex + 1] - colptr[vertex]) + desc.self_loop
        held = 0 if first is None else vertex - first
        over_comb = held % 32 == 0 and (held // 32 + 1) * group_cost > limit
        if first is not None and (count > cap or terms + count > cap or vertex % vmax == 0
                                  or over_comb or held == 64):
            add(first, held, int(colptr[first]), int(colptr[vertex] - colptr[first]), terms)
            first, terms = None, 0
        if count > cap:
            edge = int(colptr[vertex])
            left = count - desc.self_loop
            while left > cap - 1:
                add(vertex, 1, edge, cap - 1, cap - 1 + desc.self_loop)
                edge += cap - 1
                left -= cap - 1
            add(vertex, 1, edge, left, left + desc.self_loop)
            continue
        if first is None:
            first = vertex
        terms += count
    if first is not None:
        add(first, desc.nv - first, int(colptr[first]), int(colptr[desc.nv] - colptr[first]),
            terms)
    return len(units), sum(units)


def other_read_beats(desc):
    """Descriptor, weight and bias beats of a layer, which take their beats from the bucket."""
    weights = desc.flen_in * desc.flen_out * desc.esize
    return 1 + -(-weights // 64) + -(-4 * desc.flen_out // 64)


def rate_bound(solo_cycles, descs_and_graphs, wu_cap, rate, depth):
    """The solo time on an unlimited context plus the refill, at the rate, of every work
    unit's need and of the reads that are not reserved, less one full bucket."""
    beats = 0
    for desc, colptr in descs_and_graphs:
        beats += layer_need(desc, colptr, wu_cap, depth)[1] + other_read_beats(desc)
    return solo_cycles + max(0, beats - depth) * 16 // rate, beats


@cocotb.test(timeout_time=cycles_ns(200_000), timeout_unit="ns")
async def test_reopened_limited_hub_pieces(dut):
    """A context limited to 8 read and 8 write beats per 16 cycles, aborted and reopened while
    two unlimited contexts run, then takes a BF16 MAX layer of two hubs at WU_CAP 16 alone
    within its solo time on an unlimited context plus the refill, at its rate, of every work
    unit's need and of its unreserved reads (bw_cmd page, Completion bound of a read-limited
    layer). Port timing is that of release probe seed 127, where the same shape took twenty
    times its solo time.
    """
    env = Env(dut, seed=1270)
    await env.start()
    for port, latency in zip(env.ports, ((21, 337), (23, 381))):
        port.set_timing(Timing(read_latency=latency, write_latency=(11, 225), w_stall=0.1,
                               aw_stall=0.1, r_gap=0.3, b_gap=0.4))
    await env.write_ok(regs.WU_CAP, HUB_CAP)
    await env.write_ok(regs.QUANTUM, 4096)
    limited = env.context(0, stream=0x3E40, qos=2, weight=1, sizes=WINDOW_SIZES)
    limited.rd_tb = HUB_RATE | HUB_DEPTH << 16
    limited.wr_tb = HUB_RATE | 1024 << 16
    solo = env.context(1, stream=0x3E41, qos=2, weight=1, sizes=WINDOW_SIZES)
    others = [env.context(ctx, stream=0x3E40 + ctx, qos=0, weight=weight, sizes=WINDOW_SIZES)
              for ctx, weight in ((2, 4), (7, 8))]
    graph = power_law(46, 4.0, hubs=2, hub_degree=1100, seed=127)[:2]
    for context in [limited, solo] + others:
        await env.open(context)

    # Time the hub layer alone on an unlimited context
    layer = bf16_layer(env, solo, 46, 100, 16, 1271, graph=graph, agg=regs.AGG_MAX, self_loop=0)
    start = env.cycle
    await env.post(solo, [layer])
    await env.wait_done(solo, 100_000)
    solo_cycles = env.cycle - start
    env.log.info("hub layer on an unlimited context alone: %d cycles", solo_cycles)
    await env.check_context(solo)

    # Abort a layer of the limited context while the other two run
    for index, context in enumerate(others):
        await env.post(context, [gcn_int8(env, context, 600, 64, 64, 1280 + index)])
    cut = gcn_int8(env, limited, 400, 100, 16, 1272)
    await env.post(limited, [cut])
    await ClockCycles(dut.clk, 1_500)
    await env.write_ok(regs.ctx_reg(limited.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    taken, status = await env.wait_quiesced(limited, regs.QUIESCE_CYCLES + 200)
    assert taken is not None and taken <= regs.QUIESCE_CYCLES, (
        f"limited context not quiesced within {regs.QUIESCE_CYCLES} cycles (STATUS {status:#x})")
    limited.expect_kill(regs.FAULT_ABORT, (0, 1), [(cut.x_out, cut.nv * cut.flen_out)])
    await env.check_context(limited)
    env.log.info("limited context aborted and quiesced in %d cycles", taken)

    # Reopen it while the others run, then time the hub layer once they are done, which
    # must finish within the bound
    await env.write_ok(regs.ctx_reg(limited.ctx, regs.CTRL), 0)
    await env.open(limited)
    await env.write_ok(regs.ctx_reg(limited.ctx, regs.IRQ), 1)
    for context in others:
        await env.wait_done(context, 100_000)
        await env.check_context(context)
    layer = bf16_layer(env, limited, 46, 100, 16, 1273, graph=graph, agg=regs.AGG_MAX,
                       self_loop=0)
    units = layer_need(layer, graph[0], HUB_CAP, HUB_DEPTH)[0]
    bound, beats = rate_bound(solo_cycles, [(layer, graph[0])], HUB_CAP, HUB_RATE, HUB_DEPTH)
    env.log.info("limited hub layer: %d work units, %d beats of need and other reads, bound %d "
                 "cycles", units, beats, bound)
    start = env.cycle
    await env.post(limited, [layer])
    done, fault = await env.wait_done(limited, 3 * bound)
    taken = env.cycle - start
    env.log.info("limited hub layer done in %d cycles, %.2f of the bound, %.2f times solo",
                 taken, taken / bound, taken / solo_cycles)
    await env.check_context(limited)
    env.finish()
    assert fault == 0 and done >= 1, f"limited context ended with FAULT {fault:#x}"
    assert taken <= bound, f"limited hub layer took {taken} cycles, bound {bound}"


# The requirements' context settings on rows that all miss

EXAMPLE_RATE = 8
EXAMPLE_DEPTH = 512
MISS_DESTINATIONS = 32
MISS_DEGREE = 10


def missing_rows_graph(destinations, degree):
    """Each of the first vertices takes degree in-edges from its own rows, used once in the
    layer, so no row is read twice by edges or self loops."""
    nv = destinations * (degree + 1)
    sources = np.arange(destinations, nv)
    targets = np.repeat(np.arange(destinations), degree)
    return nv, to_csc(sources, targets, nv)


def example_context(env, ctx):
    """ctx_open of the requirements: weight 4, qos 2, StreamID 0x103, 8 read beats per 16
    cycles with depth 512."""
    context = env.context(ctx, stream=0x103, qos=2, weight=4, sizes=WINDOW_SIZES)
    context.rd_tb = EXAMPLE_RATE | EXAMPLE_DEPTH << 16
    return context


@cocotb.test(timeout_time=cycles_ns(150_000), timeout_unit="ns")
async def test_example_context_rows_miss(dut):
    """The requirements' context settings take an INT8 SUM_COEF layer of flen_in 500 with
    self loops, whose rows all miss, within its solo time on an unlimited context plus the
    refill of every read it may reserve or issue at its rate (design review R3P-3)."""
    env = Env(dut, seed=1300)
    await env.start()
    for port in env.ports:
        port.set_timing(Timing(read_latency=(170, 170), write_latency=(40, 40)))
    await env.write_ok(regs.WU_CAP, 4096)
    limited = example_context(env, 3)
    solo = env.context(1, stream=0x101, qos=2, weight=4, sizes=WINDOW_SIZES)
    nv, graph = missing_rows_graph(MISS_DESTINATIONS, MISS_DEGREE)
    await env.open(limited)
    await env.open(solo)

    # Time the layer on an unlimited context alone
    desc = gcn_int8(env, solo, nv, 500, 128, 1301, graph=graph)
    start = env.cycle
    await env.post(solo, [desc])
    await env.wait_done(solo, 100_000)
    solo_cycles = env.cycle - start
    await env.check_context(solo)
    env.log.info("layer of %d vertices with every row read once, unlimited context: %d cycles",
                 nv, solo_cycles)

    # Time it on the limited context against the bound its rates give
    desc = gcn_int8(env, limited, nv, 500, 128, 1302, graph=graph)
    units = layer_need(desc, graph[0], 4096, EXAMPLE_DEPTH)[0]
    bound, beats = rate_bound(solo_cycles, [(desc, graph[0])], 4096, EXAMPLE_RATE, EXAMPLE_DEPTH)
    env.log.info("limited layer: %d work units, %d beats to refill, bound %d cycles", units,
                 beats, bound)
    start = env.cycle
    await env.post(limited, [desc])
    done, fault = await env.wait_done(limited, 3 * bound)
    taken = env.cycle - start
    env.log.info("limited layer done in %d cycles, %.2f of the bound, %.2f times solo", taken,
                 taken / bound, taken / solo_cycles)
    await env.check_context(limited)
    env.finish()
    assert fault == 0 and done >= 1, f"limited context ended with FAULT {fault:#x}"
    assert taken <= bound, f"limited layer took {taken} cycles, bound {bound}"


# A read-limited context waiting for its weights beside an unlimited one

VICTIM_SLOWDOWN = 2.2


@cocotb.test(timeout_time=cycles_ns(200_000), timeout_unit="ns")
async def test_limited_weights_wait_beside_unlimited(dut):
    """While an interval of a read-limited context waits for its 500 by 128 weights, the
    context opens no second interval with rows, so an unlimited context's layer posted then
    finishes within 2.2 times its solo time (design review P4). The bound checker of bw_cmd
    flags a rate-limited context that opens a half while it holds the other with rows."""
    env = Env(dut, seed=1310)
    await env.start()
    trace = RequestTrace(env)
    await env.write_ok(regs.WU_CAP, 4096)
    limited = example_context(env, 3)
    victim = env.context(5, stream=0x105, qos=2, weight=4, sizes=WINDOW_SIZES)
    await env.open(limited)
    await env.open(victim)
    graph = uniform_degree(256, 8, 1311)
    solo = gcn_int8(env, victim, 256, 128, 128, 1312, graph=graph)
    start = env.cycle
    await env.post(victim, [solo])
    await env.wait_done(victim, 60_000)
    solo_cycles = env.cycle - start
    await env.check_context(victim)
    env.log.info("unlimited context alone: %d cycles", solo_cycles)

    # Start the limited layer and wait until it reads its weights
    large = gcn_int8(env, limited, 1200, 500, 128, 1313, graph=uniform_degree(1200, 8, 1313))
    weights = limited.windows[regs.WIN_WEIGHTS]
    first = env.cycle
    await env.post(limited, [large])
    seen = None
    while env.cycle - first < 30_000 and seen is None:
        await ClockCycles(dut.clk, 64)
        seen = next((request.cycle for request in trace.requests
                     if request.user == limited.stream and request.cycle >= first
                     and weights.base <= request.address < weights.end()), None)
    assert seen is not None, "the limited context read no weights within 30,000 cycles"
    env.log.info("limited context reads its weights from cycle %d after its doorbell",
                 seen - first)

    # Time the unlimited context beside it
    again = gcn_int8(env, victim, 256, 128, 128, 1314, graph=graph)
    start = env.cycle
    await env.post(victim, [again])
    done, fault = await env.wait_done(victim, int(3 * solo_cycles))
    shared = env.cycle - start
    env.log.info("unlimited context beside the limited one: %d cycles, %.2f times solo",
                 shared, shared / solo_cycles)
    await env.check_context(victim)

    # Abort the limited layer, which would take far longer at its rate
    await env.write_ok(regs.ctx_reg(limited.ctx, regs.CTRL), regs.CTRL_ENABLE | regs.CTRL_ABORT)
    taken, status = await env.wait_quiesced(limited, regs.QUIESCE_CYCLES + 200)
    assert taken is not None and taken <= regs.QUIESCE_CYCLES, (
        f"limited context not quiesced within {regs.QUIESCE_CYCLES} cycles (STATUS {status:#x})")
    limited.expect_kill(regs.FAULT_ABORT, (0, 1), [(large.x_out, large.nv * large.flen_out)])
    await env.check_context(limited)
    env.finish()
    assert fault == 0 and done >= 1, f"unlimited context ended with FAULT {fault:#x}"
    ratio = shared / solo_cycles
    assert ratio <= VICTIM_SLOWDOWN, f"unlimited context slowed {ratio:.2f} times"


@cocotb.test(timeout_time=cycles_ns(PROBE_CYCLES + 30_000), timeout_unit="ns")
async def test_release_probe_seed_127(dut):
    """Release probe seed 127, whose context limited to 8 read and 8 write beats per 16 cycles
    is reopened among running contexts on hub pieces at WU_CAP 16."""
    await release_probe(dut, 127)
