"""Aggregation engine and hand-off buffer tests"""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from aggmodel import (AGG_NAMES, LANES, MAX, MEAN, MIN, PIPE_ELEMS, SUM, SUM_COEF, edge_items, get, info_vector,
                      pack_beats, plan, random_bf16_layer, random_layer, reference_row)

# Cycles without progress before a test gives up
WATCHDOG = 20000

FEAT_SIGNALS = ("marker", "data", "terms", "chunk", "chunk_last", "src", "dst", "coef", "self",
                "run_first", "run_last", "dst_first", "dst_last", "info", "pair", "pair_dst", "pair_terms",
                "pair_dst_first", "pair_dst_last", "pair_run_last")


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.retires = []
        self.answers = []
        self.pw_count = 0
        self.pr_count = 0
        self.hold_rate = 0.0
        self.hold_rng = random.Random(99)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            hold = self.hold_rate > 0 and self.hold_rng.random() < self.hold_rate
            dut.pw_hold.value = int(hold)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst_n.value) == 0:
                continue
            if int(dut.m_retire_valid.value):
                self.retires.append((int(dut.m_retire_ctx.value), int(dut.m_retire_est.value),
                                     int(dut.m_retire_bound.value), int(dut.m_retire_cycles.value)))
            if int(dut.m_cr_valid.value):
                self.answers.append((int(dut.m_cr_data.value), int(dut.m_cr_count.value)))
            if int(dut.u_agg.m_pw_valid.value) and int(dut.u_agg.m_pw_ready.value):
                self.pw_count += 1
            if int(dut.u_agg.m_pr_valid.value) and int(dut.u_agg.m_pr_ready.value):
                self.pr_count += 1

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def idle_inputs(self):
        dut = self.dut
        dut.s_feat_valid.value = 0
        for name in FEAT_SIGNALS:
            getattr(dut, "s_feat_" + name).value = 0
        dut.s_ivopen_valid.value = 0
        dut.s_ivopen_half.value = 0
        dut.s_ivopen_info.value = 0
        dut.m_iv_ready.value = 0
        dut.s_cr_valid.value = 0
        dut.s_cr_half.value = 0
        dut.s_cr_vertex.value = 0
        dut.s_cr_group.value = 0
        dut.s_release_valid.value = 0
        dut.s_release_half.value = 0

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ctx_kill.value = 0
        dut.pw_hold.value = 0
        self.idle_inputs()
        await self.wait_cycles(cycles)
        dut.rst_n.value = 1

    async def open_interval(self, layer, half):
        dut = self.dut
        await ReadOnly()
        assert (int(dut.half_free.value) >> half) & 1, f"half {half} is not free"
        await RisingEdge(dut.clk)
        dut.s_ivopen_valid.value = 1
        dut.s_ivopen_half.value = half
        dut.s_ivopen_info.value = info_vector(layer, plan(layer, 1 << 12)[0], half, True, False)
        await RisingEdge(dut.clk)
        dut.s_ivopen_valid.value = 0

    async def send(self, items, rng, gap_rate=0.0, stop_at=None):
        """Drive items on the feature stream, holding each until it is taken."""
        dut = self.dut
        for position, item in enumerate(items):
            if stop_at is not None and position == stop_at:
                return position
            while gap_rate and rng.random() < gap_rate:
                dut.s_feat_valid.value = 0
                await RisingEdge(dut.clk)
            for name in FEAT_SIGNALS:
                getattr(dut, "s_feat_" + name).value = item[name]
            dut.s_feat_valid.value = 1
            waited = 0
            while True:
                await ReadOnly()
                taken = int(dut.s_feat_ready.value)
                await RisingEdge(dut.clk)
                if taken:
                    break
                waited += 1
                assert waited < WATCHDOG, f"item {position} not taken in {WATCHDOG} cycles"
        dut.s_feat_valid.value = 0
        return len(items)

    async def take_interval(self, layer, half):
        """Play bw_comb: take the ready half, read every row, release it."""
        dut = self.dut
        waited = 0
        while True:
            await ReadOnly()
            if int(dut.m_iv_valid.value):
                break
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < WATCHDOG, "interval never became ready"
        assert int(dut.m_iv_half.value) == half, f"half {int(dut.m_iv_half.value)} handed over, expected {half}"
        info = int(dut.m_iv_info.value)
        assert get(info, "BW_WUI_CTX") == layer.ctx
        assert get(info, "BW_WUI_IV_CLOSE") == 1
        await RisingEdge(dut.clk)
        dut.m_iv_ready.value = 1
        await RisingEdge(dut.clk)
        dut.m_iv_ready.value = 0

        groups = (layer.flen + PIPE_ELEMS - 1) // PIPE_ELEMS
        self.answers.clear()
        for offset in range(layer.num_vertex):
            for group in range(groups):
                dut.s_cr_valid.value = 1
                dut.s_cr_half.value = half
                dut.s_cr_vertex.value = offset
                dut.s_cr_group.value = group
                await RisingEdge(dut.clk)
        dut.s_cr_valid.value = 0
        await self.wait_cycles(8)
        assert len(self.answers) == layer.num_vertex * groups, \
            f"{len(self.answers)} row answers, expected {layer.num_vertex * groups}"

        rows = {}
        for offset in range(layer.num_vertex):
            values = []
            counts = set()
            for group in range(groups):
                data, count = self.answers[offset * groups + group]
                counts.add(count)
                for lane in range(PIPE_ELEMS):
                    word = (data >> (32 * lane)) & 0xFFFFFFFF
                    values.append(word - (1 << 32) if word >> 31 else word)
            assert len(counts) == 1, f"row {offset} count differs between groups"
            rows[offset] = (np.array(values[:layer.flen], dtype=np.int64), counts.pop())

        dut.s_release_valid.value = 1
        dut.s_release_half.value = half
        await RisingEdge(dut.clk)
        dut.s_release_valid.value = 0
        return rows

    def check_rows(self, layer, rows):
        mismatches = 0
        for offset, (values, count) in rows.items():
            expected, expected_count = reference_row(layer, layer.iv_base + offset)
            if layer.fmt:
                values = values & 0xFFFFFFFF
            if count != expected_count:
                mismatches += 1
                self.dut._log.error("vertex %d: count %d, expected %d", layer.iv_base + offset,
                                    count, expected_count)
            bad = np.nonzero(values != expected)[0]
            if len(bad):
                mismatches += 1
                k = int(bad[0])
                self.dut._log.error("vertex %d: %d elements differ, first k=%d got %d expected %d",
                                    layer.iv_base + offset, len(bad), k, values[k], expected[k])
        assert mismatches == 0, f"{mismatches} rows differ from the reference"

    def checker_failures(self):
        return (int(self.dut.u_agg.u_agg_checker.failures.value) +
                int(self.dut.u_agg.u_intake.u_queue.u_queue_checker.failures.value) +
                int(self.dut.u_agg.u_intake.u_reorder.u_reorder_checker.failures.value) +
                int(self.dut.u_pipe.u_pipe_checker.failures.value))


def layer_items(layer, half, cap, window_height, split=True):
    """Beats of a layer; with split, beats take a random share of the terms they could hold."""
    units = plan(layer, cap)
    items = []
    rng = random.Random(layer.layer_seq * 31 + layer.ctx + layer.flen) if split else None
    for index, unit in enumerate(units):
        info = info_vector(layer, unit, half, index == 0, index == len(units) - 1,
                           layer_last=index == len(units) - 1, est=len(items) % 1000, bound=index & 1)
        items += pack_beats(layer, edge_items(layer, unit, info, window_height), rng)
    return units, items


def split_units(items):
    """Items of each work unit, marker included."""
    units, current = [], []
    for item in items:
        current.append(item)
        if item["marker"]:
            units.append(current)
            current = []
    return units


async def start(dut):
    bench = Bench(dut)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await bench.reset()
    cocotb.start_soon(bench.monitor())
    return bench


async def run_layer(bench, layer, half, cap, window_height, rng, gap_rate=0.0):
    dut = bench.dut
    units, items = layer_items(layer, half, cap, window_height)
    dut._log.info("%s %s flen %d ctx %d half %d: %d vertices, %d work units, %d items",
                  "BF16" if layer.fmt else "INT8", AGG_NAMES[layer.agg], layer.flen, layer.ctx, half, layer.num_vertex,
                  len(units), len(items))
    retired = len(bench.retires)
    await bench.open_interval(layer, half)
    start_cycle = bench.cycle
    await bench.send(items, rng, gap_rate)
    rows = await bench.take_interval(layer, half)
    dut._log.info("%d cycles, %d row writes, %d partial reads", bench.cycle - start_cycle,
                  bench.pw_count, bench.pr_count)
    bench.check_rows(layer, rows)
    new = bench.retires[retired:]
    assert len(new) == len(units), f"{len(new)} retire reports for {len(units)} work units"
    unit_items = [sum(1 for item in unit_stream) for unit_stream in split_units(items)]
    for report, count in zip(new, unit_items):
        assert report[0] == layer.ctx, f"retire for context {report[0]}"
        assert count <= report[3] <= count + WATCHDOG, f"{report[3]} cycles for {count} items"
    dut._log.info("retired %d work units, %d to %d cycles each", len(new),
                  min(r[3] for r in new), max(r[3] for r in new))
    return rows


@cocotb.test()
async def test_sum_coef_128(dut):
    """GCN layer, SUM_COEF with self loop, flen 128, several windows per destination."""
    bench = await start(dut)
    rng = np.random.default_rng(11)
    layer = random_layer(rng, SUM_COEF, 128, 48, 4, 64)
    await run_layer(bench, layer, 0, 24, 8, random.Random(1))
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_sum_coef_500(dut):
    """SUM_COEF at flen 500: two chunks per row, a partial last chunk."""
    bench = await start(dut)
    rng = np.random.default_rng(12)
    layer = random_layer(rng, SUM_COEF, 500, 24, 3, 40, ctx=2, layer_seq=5, iv_base=8)
    bench.hold_rate = 0.3
    await run_layer(bench, layer, 1, 16, 8, random.Random(2), gap_rate=0.2)
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_sum_self_weight(dut):
    """SUM with a Q2.14 self weight, flen 1024."""
    bench = await start(dut)
    rng = np.random.default_rng(13)
    layer = random_layer(rng, SUM, 1024, 12, 3, 24, ctx=1)
    await run_layer(bench, layer, 0, 12, 4, random.Random(3))
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_mean_counts(dut):
    """MEAN sums integers and keeps term counts; vertices without terms read zero."""
    bench = await start(dut)
    rng = np.random.default_rng(14)
    layer = random_layer(rng, MEAN, 96, 40, 2, 48, ctx=3, self_loop=False)
    for v in range(0, 40, 7):
        layer.columns[v] = []
    bench.hold_rate = 0.5
    await run_layer(bench, layer, 1, 20, 8, random.Random(4), gap_rate=0.3)
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_max_negative(dut):
    """MAX of all-negative terms across several windows, then MIN."""
    bench = await start(dut)
    rng = np.random.default_rng(15)
    layer = random_layer(rng, MAX, 200, 24, 4, 48, ctx=4, feature_range=(-128, -1))
    await run_layer(bench, layer, 0, 30, 4, random.Random(5))
    layer = random_layer(rng, MIN, 64, 24, 4, 48, ctx=4, layer_seq=1, feature_range=(1, 127))
    await run_layer(bench, layer, 1, 30, 4, random.Random(6))
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_saturation(dut):
    """SUM saturates after every term, so a late negative run does not undo the clamp."""
    bench = await start(dut)
    rng = np.random.default_rng(16)
    layer = random_layer(rng, SUM, 32, 4, 1, 700, ctx=5, self_loop=False)
    layer.features[:600] = 127
    layer.features[600:] = -128
    layer.columns[1] = [(s, 0) for s in range(700)]
    layer.columns[2] = [(s, 0) for s in range(0, 700, 2)]
    await run_layer(bench, layer, 0, 800, 64, random.Random(7))
    reference, _ = reference_row(layer, 1)
    assert reference[0] != sum(int(layer.features[s, 0]) << 15 for s in range(700)), \
        "the case does not reach saturation"
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_fold_saturation(dut):
    """Beats of four and two terms that cross both saturation bounds inside one beat."""
    bench = await start(dut)
    rng = np.random.default_rng(33)
    for number, (flen, agg) in enumerate(((128, SUM_COEF), (200, SUM_COEF), (100, SUM), (77, MEAN))):
        layer = random_layer(rng, agg, flen, 6, 1, 400, ctx=number, layer_seq=number, self_loop=bool(number & 1))
        layer.features = rng.choice(np.array([-128, -127, 127, 126, 0, 1], dtype=np.int8), size=(400, flen))
        for v in range(6):
            sources = sorted(int(x) for x in rng.choice(400, size=int(rng.integers(100, 400)), replace=False))
            layer.columns[v] = [(src, int(rng.choice([0x7FFF, 0x8000, 0x8001, 0x4000, 0xC000]))) for src in sources]
        bench.hold_rate = 0.2
        await run_layer(bench, layer, number % 2, 1000, int(rng.choice([64, 4096])), random.Random(40 + number))
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_hub_pieces(dut):
    """A hub cut into pieces keeps its row in the carry slot across work units."""
    bench = await start(dut)
    rng = np.random.default_rng(17)
    layer = random_layer(rng, SUM_COEF, 300, 10, 2, 80, ctx=6, hubs=(3, 7), hub_degree=70)
    bench.hold_rate = 0.2
    units, _ = layer_items(layer, 0, 16, 8)
    assert sum(unit.hub for unit in units) >= 8, "hubs did not split"
    await run_layer(bench, layer, 0, 16, 8, random.Random(8), gap_rate=0.1)
    idle = int(dut.agg_idle.value)
    assert (idle >> 6) & 1, "carry slot still held after the last piece"
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_kill_mid_unit(dut):
    """A kill in mid work unit frees the half and carry slot; another context then runs."""
    bench = await start(dut)
    rng = np.random.default_rng(18)
    victim = random_layer(rng, SUM_COEF, 128, 16, 6, 64, ctx=2, hubs=(5,), hub_degree=60)
    _, items = layer_items(victim, 1, 20, 8)
    await bench.open_interval(victim, 1)
    sent = await bench.send(items, random.Random(9), stop_at=len(items) * 2 // 3)
    dut._log.info("killing context 2 after %d of %d items", sent, len(items))
    dut.ctx_kill.value = 1 << 2
    await bench.send(items[sent:], random.Random(9))
    waited = 0
    while True:
        await ReadOnly()
        if ((int(dut.agg_idle.value) >> 2) & 1 and (int(dut.pipe_idle.value) >> 2) & 1 and
                (int(dut.half_free.value) >> 1) & 1):
            break
        await RisingEdge(dut.clk)
        waited += 1
        assert waited < 100, "context 2 not idle 100 cycles after its kill"
    dut._log.info("context 2 idle %d cycles after its last item", waited)
    assert int(dut.m_iv_valid.value) == 0
    await RisingEdge(dut.clk)

    # Reuse the same half: rows the new owner never wrote read as zero
    other = random_layer(rng, SUM_COEF, 128, 16, 3, 64, ctx=3)
    for v in range(0, 16, 2):
        other.columns[v] = []
    other.self_loop = False
    await run_layer(bench, other, 1, 20, 8, random.Random(10))
    dut.ctx_kill.value = 0
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset during a work unit empties both units; the first cycles after work again."""
    bench = await start(dut)
    rng = np.random.default_rng(19)
    layer = random_layer(rng, SUM_COEF, 256, 20, 4, 48, ctx=1)
    _, items = layer_items(layer, 0, 24, 8)
    await bench.open_interval(layer, 0)
    await bench.send(items, random.Random(11), stop_at=len(items) // 2)
    layer = random_layer(rng, SUM_COEF, 256, 20, 4, 48, ctx=1, layer_seq=1)
    units, items = layer_items(layer, 0, 24, 8)
    await bench.reset(cycles=2)

    # Open an interval and offer the first item in the first cycle after reset
    dut.s_ivopen_valid.value = 1
    dut.s_ivopen_half.value = 0
    dut.s_ivopen_info.value = info_vector(layer, units[0], 0, True, False)
    for name in FEAT_SIGNALS:
        getattr(dut, "s_feat_" + name).value = items[0][name]
    dut.s_feat_valid.value = 1
    await ReadOnly()
    assert int(dut.half_free.value) == 3, "halves not free after reset"
    assert int(dut.agg_idle.value) == 0xFF and int(dut.pipe_idle.value) == 0xFF
    assert int(dut.s_feat_ready.value) == 1, "first item refused in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_ivopen_valid.value = 0
    dut.s_feat_valid.value = 0
    await ReadOnly()
    assert int(dut.half_free.value) == 2, "interval not opened in the first cycle after reset"
    await RisingEdge(dut.clk)
    start_cycle = bench.cycle
    await bench.send(items[1:], random.Random(12))
    rows = await bench.take_interval(layer, 0)
    dut._log.info("%d cycles after reset", bench.cycle - start_cycle)
    bench.check_rows(layer, rows)
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_two_halves_in_order(dut):
    """Two intervals of different contexts fill both halves and leave in open order."""
    bench = await start(dut)
    rng = np.random.default_rng(20)
    first = random_layer(rng, SUM_COEF, 64, 16, 3, 32, ctx=0)
    second = random_layer(rng, MEAN, 64, 16, 3, 32, ctx=7, layer_seq=3, iv_base=16)
    rng_items = random.Random(13)
    _, first_items = layer_items(first, 1, 20, 8)
    _, second_items = layer_items(second, 0, 20, 8)
    await bench.open_interval(first, 1)
    await bench.send(first_items, rng_items)
    await bench.open_interval(second, 0)
    await bench.send(second_items, rng_items)
    rows = await bench.take_interval(first, 1)
    bench.check_rows(first, rows)
    rows = await bench.take_interval(second, 0)
    bench.check_rows(second, rows)
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_bf16_sum_coef(dut):
    """BF16 SUM_COEF with self loop, flen 300, in edge order with binary32 rounding."""
    bench = await start(dut)
    rng = np.random.default_rng(21)
    layer = random_bf16_layer(rng, SUM_COEF, 300, 24, 4, 48, ctx=1, specials=0.01)
    bench.hold_rate = 0.2
    await run_layer(bench, layer, 0, 24, 8, random.Random(21))
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_bf16_short_rows(dut):
    """BF16 rows of one and two chunks, where each term waits for the previous sum."""
    bench = await start(dut)
    rng = np.random.default_rng(22)
    layer = random_bf16_layer(rng, SUM, 64, 20, 4, 40, ctx=2)
    await run_layer(bench, layer, 1, 20, 8, random.Random(22))
    layer = random_bf16_layer(rng, SUM, 200, 20, 4, 40, ctx=2, layer_seq=1)
    await run_layer(bench, layer, 0, 20, 8, random.Random(23), gap_rate=0.2)
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_bf16_max_special(dut):
    """BF16 MAX and MIN with NaN, infinities, signed zeros and all-negative terms."""
    bench = await start(dut)
    rng = np.random.default_rng(23)
    layer = random_bf16_layer(rng, MAX, 160, 20, 5, 40, ctx=3, specials=0.05)
    layer.features[:, :32] = (layer.features[:, :32] | 0x8000)
    await run_layer(bench, layer, 0, 24, 8, random.Random(24))
    layer = random_bf16_layer(rng, MIN, 130, 20, 5, 40, ctx=3, layer_seq=1, specials=0.05)
    await run_layer(bench, layer, 1, 24, 8, random.Random(25))
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_bf16_mean_hub(dut):
    """BF16 MEAN at flen 1,000 with a hub carried across pieces in both carry halves."""
    bench = await start(dut)
    rng = np.random.default_rng(24)
    layer = random_bf16_layer(rng, MEAN, 1000, 6, 2, 40, ctx=4, hubs=(2,), hub_degree=30)
    units, _ = layer_items(layer, 0, 12, 8)
    assert sum(unit.hub for unit in units) >= 3, "hub did not split"
    bench.hold_rate = 0.1
    await run_layer(bench, layer, 0, 12, 8, random.Random(26))
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_kill_with_next_queued(dut):
    """A kill of the running context while the next context's partial run waits at the input."""
    bench = await start(dut)
    rng = np.random.default_rng(25)
    victim = random_layer(rng, SUM_COEF, 128, 12, 4, 32, ctx=5, self_loop=False)
    victim.columns[0] = []
    victim.columns[1] = []
    _, victim_items = layer_items(victim, 1, 40, 8)
    after = random_layer(rng, SUM, 64, 2, 1, 16, ctx=6, self_loop=False)
    after.columns = {0: [(1, 0), (9, 0)], 1: [(2, 0), (10, 0)]}
    _, after_items = layer_items(after, 0, 40, 8)
    await bench.open_interval(victim, 1)
    await bench.open_interval(after, 0)

    async def kill_when_waiting():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            engine = dut.u_agg
            # The queue input lies behind the port's register slice and the reorder window
            intake = engine.u_intake
            waiting = (int(intake.feed_valid.value) and not int(intake.feed_marker.value) and
                       get(int(intake.feed_info.value), "BW_WUI_CTX") == 6 and
                       int(intake.feed_run_first.value) and not int(intake.feed_dst_first.value))
            if waiting and int(engine.busy_reg.value) and int(engine.current_ctx_reg.value) == 5:
                await RisingEdge(dut.clk)
                dut.ctx_kill.value = 1 << 5
                dut._log.info("context 5 killed with a partial run of context 6 at the input")
                return

    killer = cocotb.start_soon(kill_when_waiting())
    await bench.send(victim_items + after_items, random.Random(27))
    assert killer.done(), "the case did not occur"
    rows = await bench.take_interval(after, 0)
    bench.check_rows(after, rows)
    dut.ctx_kill.value = 0
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_flen_602(dut):
    """Rows of 602 elements in both formats: three INT8 chunks and five BF16 chunks."""
    bench = await start(dut)
    rng = np.random.default_rng(26)
    layer = random_layer(rng, SUM_COEF, 602, 12, 3, 30, ctx=0)
    await run_layer(bench, layer, 0, 16, 8, random.Random(28))
    layer = random_bf16_layer(rng, SUM_COEF, 602, 12, 3, 30, ctx=0, layer_seq=1, specials=0.01)
    await run_layer(bench, layer, 1, 16, 8, random.Random(29))
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_small_layers(dut):
    """Layers that fit a half of the reduced build: pair beats, several chunks, hubs, both formats."""
    bench = await start(dut)
    rng = np.random.default_rng(27)
    bench.hold_rate = 0.1
    cases = ((0, SUM_COEF, 20, 48, {}), (0, MEAN, 60, 40, {}), (0, MAX, 150, 24, dict(hubs=(3,), hub_degree=40)),
             (0, SUM, 330, 12, {}), (1, SUM_COEF, 40, 32, {}), (1, MIN, 100, 16, dict(hubs=(1,), hub_degree=30)))
    for number, (fmt, agg, flen, num_vertex, options) in enumerate(cases):
        make = random_bf16_layer if fmt else random_layer
        layer = make(rng, agg, flen, num_vertex, 4, 48, ctx=number, layer_seq=number, **options)
        granules = num_vertex * ((flen + 15) // 16)
        assert granules <= 512, f"layer of {granules} granules does not fit a reduced half"
        dut._log.info("%d lanes: %s flen %d takes %d chunks a row", LANES, "BF16" if fmt else "INT8", flen,
                      -(-flen * (2 if fmt else 1) // LANES))
        await run_layer(bench, layer, number & 1, 12, 8, random.Random(40 + number), gap_rate=0.1)
    assert bench.checker_failures() == 0


# Terms per cycle that each case must reach, as stated on the unit page
RATE_FLOORS = {"dense": 3.0, "two windows": 1.8, "sparse": 0.9}


@cocotb.test()
async def test_gcn_rate(dut):
    """GCN work units of degree 8 at flen 128, dense and sparse, with row-write backpressure: terms per cycle."""
    bench = await start(dut)
    rng = np.random.default_rng(27)
    failures = []
    cases = (("dense", 2048, 2048), ("two windows", 2048, 1024), ("sparse", 16384, 2048))
    for number, (name, sources, height) in enumerate(cases):
        layer = random_layer(rng, SUM_COEF, 128, 400, 8, sources, ctx=2, layer_seq=number)
        units, items = layer_items(layer, number % 2, 4096, height, split=False)
        terms = sum(item["terms"] + item["pair_terms"] for item in items)
        partial = sum(int(item["run_first"] and not item["dst_first"] and not item["marker"]) +
                      int(item["pair"] and not item["pair_dst_first"]) for item in items)
        bench.hold_rate = 0.1
        retired = len(bench.retires)
        await bench.open_interval(layer, number % 2)
        start_cycle = bench.cycle
        await bench.send(items, random.Random(30))
        cycles = bench.cycle - start_cycle
        rate = terms / cycles
        dut._log.info("%s: %d terms in %d beats, %d runs from a partial row, %d cycles: %.2f terms per cycle"
                      " (floor %.2f)", name, terms, len(items), partial, cycles, rate, RATE_FLOORS[name])
        if rate < RATE_FLOORS[name]:
            failures.append(name)
        bench.hold_rate = 0.0
        rows = await bench.take_interval(layer, number % 2)
        bench.check_rows(layer, rows)
        assert len(bench.retires) - retired == len(units)
    assert not failures, f"below the stated rate: {failures}"
    assert bench.checker_failures() == 0


SHORT_RUN_FLOORS = {1: 1.6, 2: 3.2}


def short_run_layer(rng, flen, run_terms, windows, height, layer_seq):
    """400 destinations whose columns hold exactly run_terms sources in each of the windows."""
    layer = random_layer(rng, SUM_COEF, flen, 400, 1, windows * height, ctx=5, layer_seq=layer_seq,
                         self_loop=False)
    for v in layer.columns:
        srcs = []
        for window in range(windows):
            picks = rng.choice(height, size=run_terms, replace=False)
            srcs += sorted(window * height + int(pick) for pick in picks)
        layer.columns[v] = [(src, int(rng.integers(0, 1 << 16))) for src in srcs]
    return layer


@cocotb.test()
async def test_short_runs_rate(dut):
    """Runs of one and two terms at flen 64 and 128, most of them from partial rows: terms per cycle."""
    bench = await start(dut)
    rng = np.random.default_rng(41)
    failures = []
    cases = ((64, 1), (64, 2), (128, 1), (128, 2))
    for number, (flen, run_terms) in enumerate(cases):
        layer = short_run_layer(rng, flen, run_terms, 4, 2048, number)
        units, items = layer_items(layer, number % 2, 4096, 2048, split=False)
        terms = sum(item["terms"] + item["pair_terms"] for item in items)
        partial = sum(int(item["run_first"] and not item["dst_first"] and not item["marker"]) +
                      int(item["pair"] and not item["pair_dst_first"]) for item in items)
        retired = len(bench.retires)
        await bench.open_interval(layer, number % 2)
        start_cycle = bench.cycle
        await bench.send(items, random.Random(43))
        cycles = bench.cycle - start_cycle
        rate = terms / cycles
        floor = SHORT_RUN_FLOORS[run_terms]
        dut._log.info("flen %d, runs of %d: %d terms in %d beats, %d runs from a partial row, %d cycles: "
                      "%.2f terms per cycle (floor %.2f)", flen, run_terms, terms, len(items), partial, cycles,
                      rate, floor)
        if rate < floor:
            failures.append((flen, run_terms))
        rows = await bench.take_interval(layer, number % 2)
        bench.check_rows(layer, rows)
        assert len(bench.retires) - retired == len(units)
    assert not failures, f"below the stated rate: {failures}"
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_random_layers(dut):
    """Random formats, reductions, row lengths, windows, hubs and stalls, on alternating halves."""
    bench = await start(dut)
    seed = int(cocotb.plusargs.get("agg_seed", "31"))
    rng = np.random.default_rng(seed)
    stream_rng = random.Random(seed)
    dut._log.info("seed %d", seed)
    for round_index in range(8):
        float_layer = bool(rng.integers(0, 2))
        agg = int(rng.integers(0, 5))
        if float_layer and agg == SUM_COEF and rng.random() < 0.3:
            agg = SUM
        flen = int(rng.choice([1, 15, 16, 17, 100, 128, 129, 255, 256, 300, 511, 602, 1024]))
        vertices = int(rng.integers(1, 24))
        sources = vertices + int(rng.integers(1, 40))
        hubs = (int(rng.integers(0, vertices)),) if rng.random() < 0.4 else ()
        options = dict(ctx=int(rng.integers(0, 8)), layer_seq=round_index, self_loop=bool(rng.integers(0, 2)),
                       hubs=hubs, hub_degree=int(rng.integers(20, 60)))
        if float_layer:
            layer = random_bf16_layer(rng, agg, flen, vertices, 3, sources, specials=0.02, **options)
        else:
            layer = random_layer(rng, agg, flen, vertices, 3, sources, **options)
        cap = int(rng.integers(4, 40))
        height = int(rng.choice([1, 2, 4, 8, 16, 64]))
        bench.hold_rate = float(rng.choice([0.0, 0.1, 0.4]))
        await run_layer(bench, layer, round_index % 2, cap, height, stream_rng,
                        gap_rate=float(rng.choice([0.0, 0.1, 0.5])))
    assert bench.checker_failures() == 0


# Chunks per cycle that BF16 rows of one and two chunks must reach
BF16_RATE_FLOOR = 0.9


def degree_layer(rng, flen, num_vertex, degree, sources, layer_seq):
    """A BF16 SUM_COEF layer whose destinations have exactly degree sources and a self loop."""
    layer = random_bf16_layer(rng, SUM_COEF, flen, num_vertex, 1, sources, ctx=4, layer_seq=layer_seq)
    for v in layer.columns:
        picks = sorted(int(s) for s in rng.choice(sources, size=degree, replace=False))
        layer.columns[v] = [(src, int(rng.integers(0, 2)) << 15 | int(rng.integers(0x78, 0x82)) << 7 |
                             int(rng.integers(0, 128))) for src in picks]
    return layer


@cocotb.test()
async def test_bf16_rate(dut):
    """BF16 rows of 128 and 256 elements at degree 8 in one window: chunks per cycle to the retire report."""
    bench = await start(dut)
    rng = np.random.default_rng(45)
    failures = []
    for number, flen in enumerate((128, 256)):
        layer = degree_layer(rng, flen, 400, 8, 2048, number)
        units, items = layer_items(layer, number % 2, 4096, 2048, split=False)
        chunks = sum(1 for item in items if not item["marker"])
        retired = len(bench.retires)
        await bench.open_interval(layer, number % 2)
        start_cycle = bench.cycle
        await bench.send(items, random.Random(47))
        waited = 0
        while len(bench.retires) < retired + len(units):
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < WATCHDOG, "work unit never retired"
        cycles = bench.cycle - start_cycle
        rate = chunks / cycles
        dut._log.info("flen %d: %d chunks of %d destinations in %d work units, %d cycles to the last retire: "
                      "%.3f chunks per cycle (floor %.2f)", flen, chunks, layer.num_vertex, len(units), cycles,
                      rate, BF16_RATE_FLOOR)
        if rate < BF16_RATE_FLOOR:
            failures.append(flen)
        rows = await bench.take_interval(layer, number % 2)
        bench.check_rows(layer, rows)
    assert not failures, f"below {BF16_RATE_FLOOR} chunks per cycle at flen {failures}"
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_bf16_interleave(dut):
    """BF16 rows of one and two chunks over many windows, so interleaved runs continue and read partial rows."""
    bench = await start(dut)
    rng = np.random.default_rng(46)
    stream_rng = random.Random(46)
    window = dut.u_agg.u_intake.u_reorder
    seen = {"continued": 0, "three open": 0}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(window.open_run.value) and int(window.head_continues.value):
                seen["continued"] += 1
            if int(window.track_open_reg.value) == 0b111:
                seen["three open"] += 1

    watcher = cocotb.start_soon(watch())
    cases = ((SUM_COEF, 128, 8), (SUM, 256, 4), (MAX, 64, 2), (MEAN, 200, 16), (MIN, 129, 1), (SUM_COEF, 17, 64))
    for number, (agg, flen, height) in enumerate(cases):
        layer = random_bf16_layer(rng, agg, flen, 40, 6, 64, ctx=number, layer_seq=number, specials=0.01,
                                  self_loop=bool(number % 3))
        for v in range(layer.iv_base, layer.iv_base + layer.num_vertex, 9):
            layer.columns[v] = []
        bench.hold_rate = float(rng.choice([0.0, 0.2]))
        await run_layer(bench, layer, number % 2, int(rng.choice([16, 64, 400])), height, stream_rng,
                        gap_rate=float(rng.choice([0.0, 0.3])))
    watcher.cancel()
    dut._log.info("runs continued on their track: %d, cycles with three runs open: %d", seen["continued"],
                  seen["three open"])
    assert seen["continued"] > 0 and seen["three open"] > 0, "the window never continued a run or held three"
    assert bench.checker_failures() == 0


@cocotb.test()
async def test_bf16_reset_in_window(dut):
    """A reset while the reorder window holds BF16 runs; the first item after reset enters the window."""
    bench = await start(dut)
    rng = np.random.default_rng(48)
    layer = degree_layer(rng, 128, 40, 8, 256, 0)
    _, items = layer_items(layer, 0, 4096, 256, split=False)
    await bench.open_interval(layer, 0)
    await bench.send(items, random.Random(49), stop_at=len(items) // 2)
    await ReadOnly()
    held = int(dut.u_agg.u_intake.u_reorder.write_ptr_reg.value) != int(dut.u_agg.u_intake.u_reorder.free_ptr_reg.value)
    assert held, "the window was empty at the reset"
    layer = degree_layer(rng, 256, 40, 8, 256, 1)
    units, items = layer_items(layer, 0, 4096, 256, split=False)
    await RisingEdge(dut.clk)
    await bench.reset(cycles=2)

    # Open an interval and offer the first item in the first cycle after reset
    dut.s_ivopen_valid.value = 1
    dut.s_ivopen_half.value = 0
    dut.s_ivopen_info.value = info_vector(layer, units[0], 0, True, False)
    for name in FEAT_SIGNALS:
        getattr(dut, "s_feat_" + name).value = items[0][name]
    dut.s_feat_valid.value = 1
    await ReadOnly()
    assert int(dut.agg_idle.value) == 0xFF, "the engine is not idle after reset"
    assert int(dut.s_feat_ready.value) == 1, "first item refused in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_ivopen_valid.value = 0
    dut.s_feat_valid.value = 0
    await RisingEdge(dut.clk)
    await bench.send(items[1:], random.Random(50))
    rows = await bench.take_interval(layer, 0)
    bench.check_rows(layer, rows)
    assert bench.checker_failures() == 0
