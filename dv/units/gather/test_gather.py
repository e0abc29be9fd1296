"""Gather unit tests: hits, pins, geometry change and isolation"""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "edge"))
from edgeorder import column_terms, expected_stream, put  # noqa: E402

WIN_FEAT_IN = 1
LANES = 4
ROW_LANES = 4
FIELD_CTX_LOW = 512
WATCHDOG = 400_000
CREDITS = 384

# Sizes of the build under test, read from its port and register widths at the start of each test
SIZES = {"slots": 4096, "beat": 512, "chunk": 256}


def read_sizes(dut):
    """Take the input-buffer slots, the beat and the chunk of this build, full or reduced"""
    SIZES["slots"] = 1 << len(dut.geometry_mask_reg)
    SIZES["beat"] = len(dut.m_feat_data) // 8
    SIZES["chunk"] = 2048 >> len(dut.m_feat_chunk)


class PatternBytes:
    """Bytes of a whole feat_in window, each a function of its offset and its bits above 4 GB"""

    @staticmethod
    def byte(offset):
        return ((offset * 0x9E3779B1) >> 24 ^ offset >> 32 ^ offset >> 8) & 0xFF

    def __getitem__(self, key):
        return bytes(self.byte(offset) for offset in range(key.start, key.stop))


class Layer:
    """Input rows of one layer in a context's feat_in window"""

    def __init__(self, rng, ctx, nv, flen_in, bf16=0, x_in=None):
        self.ctx = ctx
        self.nv = nv
        self.flen_in = flen_in
        self.bf16 = bf16
        self.row_bytes = flen_in * (2 if bf16 else 1)
        if x_in is None:
            self.x_in = 128 * rng.randrange(0, 64)
            self.data = bytes(rng.getrandbits(8) for _ in range(self.x_in + nv * self.row_bytes + 256))
        else:
            self.x_in = x_in
            self.data = PatternBytes()

    def row(self, v):
        assert v < self.nv, "test row outside the layer"
        start = self.x_in + v * self.row_bytes
        return self.data[start:start + self.row_bytes]


def make_info(layer, half, iv_close, serial):
    info = 0
    info = put(info, "D_FMT", layer.bf16)
    info = put(info, "D_FLEN_IN", layer.flen_in)
    info = put(info, "D_NV", layer.nv)
    info = put(info, "D_X_IN", layer.x_in)
    info = put(info, "WUI_CTX", layer.ctx)
    info = put(info, "WUI_HALF", half)
    info = put(info, "WUI_IV_CLOSE", iv_close)
    info = put(info, "WUI_RING_IDX", serial & 0xFFFF)
    return info


def slot_geometry(row_bytes):
    """Slot stride in beats and slot count of the input buffer for rows of this many bytes"""
    beats = -(-row_bytes // 64)
    stride = beats if row_bytes % 64 == 0 else beats + 1
    slots = SIZES["slots"]
    while slots * stride > 2 * SIZES["slots"]:
        slots //= 2
    return stride, slots


def window_height(flen_in, bf16):
    """Half the input-buffer slots for rows of this length"""
    return slot_geometry(flen_in * (2 if bf16 else 1))[1] // 2


def terms_per_beat(row_bytes, bf16):
    """Rows that share a beat: four INT8 rows of up to a quarter beat, two of up to a chunk, else one chunk"""
    if bf16 or row_bytes > SIZES["chunk"]:
        return 1
    return 4 if row_bytes <= SIZES["beat"] // 4 else 2


def run_records(beat, positions, dst, flags):
    """Records of one destination run of a beat, at the given term positions"""
    first, run_last, dst_first, dst_last = flags
    records = []
    for number, term in enumerate(positions):
        last = number == len(positions) - 1
        records.append(dict(
            beat, term=term, dst=dst, src=(beat["src"] >> (24 * term)) & 0xFFFFFF,
            coef=(beat["coef"] >> (16 * term)) & 0xFFFF, self=(beat["self"] >> term) & 1,
            flags=(first if number == 0 else 0, run_last if last else 0,
                   dst_first if number == 0 else 0, dst_last if last else 0)))
    return records


def split_beat(beat):
    """One record per term of an output beat, with the term's own data and run flags.

    A pair beat holds the first one or two terms of a second destination's run in terms 2 and 3, so
    its records follow those of the first run, and a second run that goes on continues at term 0 of
    the next beat. Every record lists the term positions the beat holds.
    """
    if beat["marker"]:
        return [dict(beat, term=0, terms=0, held=())]
    assert 1 <= beat["terms"] <= LANES, f"beat of {beat['terms']} terms"
    positions = tuple(range(beat["terms"]))
    if not beat["pair"]:
        return [dict(record, held=positions)
                for record in run_records(beat, positions, beat["dst"], beat["flags"])]
    assert beat["terms"] <= 2 and 1 <= beat["pair_terms"] <= 2, \
        f"pair beat of {beat['terms']} and {beat['pair_terms']} terms"
    assert beat["flags"][1], "pair beat whose first run does not end"
    assert (beat["dst"] ^ beat["pair_dst"]) & 1, "pair beat of destinations with the same parity"
    second = tuple(range(2, 2 + beat["pair_terms"]))
    records = run_records(beat, positions, beat["dst"], beat["flags"])
    records += run_records(beat, second, beat["pair_dst"],
                           (1, beat["pair_run_last"], beat["pair_first"], beat["pair_last"]))
    return [dict(record, held=positions + second) for record in records]


def monitor_beat(dut):
    """The feature beat on the output, as a dictionary"""
    return dict(
        marker=int(dut.m_feat_marker.value), data=int(dut.m_feat_data.value),
        terms=int(dut.m_feat_terms.value),
        chunk=int(dut.m_feat_chunk.value), last=int(dut.m_feat_chunk_last.value),
        src=int(dut.m_feat_src.value), dst=int(dut.m_feat_dst.value),
        coef=int(dut.m_feat_coef.value), self=int(dut.m_feat_self.value),
        flags=(int(dut.m_feat_run_first.value), int(dut.m_feat_run_last.value),
               int(dut.m_feat_dst_first.value), int(dut.m_feat_dst_last.value)),
        info=int(dut.m_feat_info.value), pair=int(dut.m_feat_pair.value),
        pair_dst=int(dut.m_feat_pair_dst.value), pair_terms=int(dut.m_feat_pair_terms.value),
        pair_first=int(dut.m_feat_pair_dst_first.value), pair_last=int(dut.m_feat_pair_dst_last.value),
        pair_run_last=int(dut.m_feat_pair_run_last.value))


def unused_terms_zero(got, stride):
    """Term positions a beat does not hold carry no data"""
    for term in range(4):
        if term not in got["held"]:
            assert (got["data"] >> (8 * stride * term)) & ((1 << (8 * stride)) - 1) == 0, \
                f"data in term {term}, which the beat does not hold"


class Slots:
    """Buffer contents as the specification defines hits, to count the fetches"""

    def __init__(self):
        self.geometry = None
        self.slots = {}
        self.fetches = 0

    def row(self, layer, half, v):
        geometry = slot_geometry(layer.row_bytes)
        if geometry != self.geometry:
            self.geometry = geometry
            self.slots = {}
        count = geometry[1]
        key = (v + half * count // 2) % count
        if self.slots.get(key) != (layer.ctx, half, v):
            self.slots[key] = (layer.ctx, half, v)
            self.fetches += 1

    def retire(self, ctx, half):
        self.slots = {k: s for k, s in self.slots.items() if s[:2] != (ctx, half)}


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.layers = {}
        self.rows_in = []
        self.edges_in = []
        self.window_events = []
        self.out = []
        self.cycle = 0
        self.fetches = 0
        self.ready_rate = 0.9
        self.latency = (20, 80)
        self.kill = 0
        self.eager = False
        self.group = None
        self.row_group = None
        self.row_order = False
        self.beats = 0
        self.row_log = []
        self.pair_beats = 0
        self.read_ready = 0.9
        self.port_turn = None
        self.read_log = []
        self.inflight_log = None
        self.hold_edges = False
        self.hold_rows_from = None
        self.window_rows = {}

    async def start(self):
        global CREDITS
        dut = self.dut
        read_sizes(dut)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.ctx_kill.value = 0
        dut.s_row_valid.value = 0
        dut.s_edge_valid.value = 0
        dut.s_edge_drop.value = 0
        dut.s_edge_windows.value = 0
        dut.m_rd_ready.value = 0
        dut.m_feat_ready.value = 0
        for port in (0, 1):
            getattr(dut, f"s_rsp{port}_valid").value = 0
            getattr(dut, f"s_rsp{port}_err").value = 0
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await ReadOnly()
        CREDITS = int(dut.credit_reg.value)
        cocotb.log.info(f"sizes: {SIZES['slots']} slots, {SIZES['beat']}-byte beat, "
                        f"{SIZES['chunk']}-byte chunk, {CREDITS} credits")
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.run())
        cocotb.start_soon(self.drive_rows())
        cocotb.start_soon(self.drive_edges())

    async def run(self):
        dut = self.dut
        self.ports = [[], []]
        while True:
            ports = self.ports
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG, "cycle watchdog expired"
            for port in (0, 1):
                queue = ports[port]
                pick = None
                for index, entry in enumerate(queue):
                    if entry[0] <= self.cycle:
                        if entry[3] == 1 and any(e[2] == entry[2] and e[3] == 0 for e in queue[:index]):
                            continue
                        pick = index
                        break
                prefix = f"s_rsp{port}_"
                if pick is None:
                    getattr(dut, prefix + "valid").value = 0
                    continue
                _, ctx, tag, beat, offset = queue.pop(pick)
                if (self.kill >> ctx) & 1:
                    # The read tracker discards beats of a killed context
                    getattr(dut, prefix + "valid").value = 0
                    continue
                layer = self.layers[ctx]
                data = layer.data[offset:offset + 64]
                data = data + bytes(64 - len(data))
                getattr(dut, prefix + "valid").value = 1
                getattr(dut, prefix + "ctx").value = ctx
                getattr(dut, prefix + "tag").value = tag
                getattr(dut, prefix + "beat").value = beat
                getattr(dut, prefix + "data").value = int.from_bytes(data, "little")
            dut.m_rd_ready.value = int(self.rng.random() < self.read_ready)
            dut.m_feat_ready.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if self.inflight_log is not None:
                self.inflight_log.append(CREDITS - int(dut.credit_reg.value))
            if dut.m_rd_valid.value and dut.m_rd_ready.value:
                self.read_log.append(self.cycle)
                ctx = int(dut.m_rd_ctx.value)
                offset = int(dut.m_rd_offset.value)
                two = int(dut.m_rd_two.value)
                tag = int(dut.m_rd_tag.value)
                assert int(dut.m_rd_win.value) == WIN_FEAT_IN
                assert offset % 64 == 0 and (not two or offset % 128 == 0), "misaligned read"
                if tag & 0x3F == 0:
                    self.fetches += 1
                if not (self.kill >> ctx) & 1:
                    due = self.cycle + self.rng.randint(*self.latency)
                    if self.port_turn is None:
                        port = self.rng.randrange(2)
                    else:
                        # Reads alternate between the ports, as a balanced port map gives them
                        port = self.port_turn
                        self.port_turn ^= 1
                    for beat in range(2 if two else 1):
                        ports[port].append((due + beat, ctx, tag, beat, offset + 64 * beat))
            if dut.m_feat_valid.value and dut.m_feat_ready.value:
                beat = monitor_beat(dut)
                self.out += split_beat(beat)
                self.beats += 1
                self.pair_beats += beat["pair"]

    async def drive_rows(self):
        dut = self.dut
        self.row_index = 0
        while True:
            await RisingEdge(dut.clk)
            index = self.row_index
            held = self.hold_rows_from is not None and index >= self.hold_rows_from
            if index < len(self.rows_in) and not held and (self.eager or self.rng.random() < 0.8):
                rows, last, info, event = self.rows_in[index]
                dut.s_row_valid.value = 1
                dut.s_row_count.value = len(rows)
                dut.s_row_index.value = sum(row << (24 * lane) for lane, row in enumerate(rows))
                dut.s_row_win_last.value = last
                dut.s_row_info.value = info
                await ReadOnly()
                if dut.s_row_ready.value:
                    self.row_index += 1
                    self.row_log.append((self.cycle, len(rows)))
                    if event is not None:
                        event.set()
                continue
            dut.s_row_valid.value = 0

    def transfer(self, index):
        """Edges from index on that may share one transfer: up to four, within one window"""
        size = self.rng.randint(1, LANES) if self.group is None else self.group
        items = []
        for item, _, event in self.edges_in[index:index + size]:
            if item["marker"] or (items and event is not None):
                break
            items.append(item)
            if item["win_last"]:
                break
        return items

    async def drive_edges(self):
        dut = self.dut
        self.edge_index = 0
        self.held = None
        while True:
            await RisingEdge(dut.clk)
            index = self.edge_index
            if self.hold_edges and self.held is None:
                dut.s_edge_valid.value = 0
                continue
            if index < len(self.edges_in) and (self.eager or self.held is not None or self.rng.random() < 0.8):
                item, info, event = self.edges_in[index]
                if event is not None and not event.is_set():
                    dut.s_edge_valid.value = 0
                    continue
                lanes = [item] if item["marker"] else (self.held or self.transfer(index))
                self.held = lanes
                dut.s_edge_valid.value = 1
                dut.s_edge_marker.value = item["marker"]
                dut.s_edge_drop.value = item.get("drop", 0)
                dut.s_edge_windows.value = item.get("windows", 0)
                dut.s_edge_count.value = 0 if item["marker"] else len(lanes)
                for name, width in (("src", 24), ("dst", 10), ("coef", 16), ("self", 1), ("run_first", 1),
                                    ("run_last", 1), ("dst_first", 1), ("dst_last", 1)):
                    packed = 0
                    if not item["marker"]:
                        for lane, edge in enumerate(lanes):
                            packed |= edge[name] << (lane * width)
                    getattr(dut, "s_edge_" + name).value = packed
                dut.s_edge_win_last.value = int(lanes[-1]["win_last"])
                dut.s_edge_info.value = info
                await ReadOnly()
                if dut.s_edge_ready.value:
                    self.edge_index += len(lanes)
                    self.held = None
                continue
            dut.s_edge_valid.value = 0

    def work_unit(self, layer, columns, half, iv_close, serial, model):
        """Queue the rows and edges of one work unit as the edge unit sends them"""
        info = make_info(layer, half, iv_close, serial)
        items, windows = expected_stream(columns, window_height(layer.flen_in, layer.bf16), 0)
        expected = []
        position = 0
        self.window_rows[serial] = []
        for rows in windows:
            event = Event()
            ordered = sorted(rows)
            if not self.row_order:
                self.rng.shuffle(ordered)
            # Transfers of one to four rows, ascending within each
            position_in_window = 0
            while position_in_window < len(ordered):
                size = self.row_group or self.rng.randint(1, ROW_LANES)
                group = sorted(ordered[position_in_window:position_in_window + size])
                position_in_window += len(group)
                last = position_in_window == len(ordered)
                self.rows_in.append((group, int(last), info, event if last else None))
                if last:
                    self.window_rows[serial].append(len(self.rows_in) - 1)
            for row in ordered:
                if model is not None:
                    model.row(layer, half, row)
            first = True
            while True:
                item = items[position]
                position += 1
                item = dict(item, marker=0, coef=(item["src"] * 7 + serial) & 0xFFFF, dst=item["dst"] & 0x3FF)
                self.edges_in.append((item, info, event if first else None))
                first = False
                expected.append((item, info))
                if item["win_last"]:
                    break
        marker = dict(marker=1, src=0, dst=0, coef=0, self=0, run_first=0, run_last=0, dst_first=0,
                      dst_last=0, win_last=0)
        self.edges_in.append((marker, info, None))
        expected.append((marker, info))
        if model is not None and iv_close:
            model.retire(layer.ctx, half)
        return expected

    async def wait_output(self, count, limit=100_000):
        start = self.cycle
        while len([o for o in self.out if o["last"] or o["marker"]]) < count:
            await RisingEdge(self.dut.clk)
            if self.cycle - start >= limit:
                dut = self.dut
                cocotb.log.error(f"stuck at {len(self.out)} beats: row seq {int(dut.row_windows_reg.value)},"
                                 f" ret seq {int(dut.retired_windows_reg.value)}, r1 {int(dut.r1_valid_reg.value)},"
                                 f" r2 {int(dut.r2_valid.value)}, entries {int(dut.u_read.count_reg.value)},"
                                 f" credit {int(dut.credit_reg.value)}")
            assert self.cycle - start < limit, "output stopped"


def check_output(bench, expected, layers_by_info, first_beat):
    beats = bench.out[first_beat:]
    position = 0
    for number, (item, info) in enumerate(expected):
        if item["marker"]:
            got = beats[position]
            position += 1
            assert got["marker"] == 1, f"item {number}: expected a marker"
            assert got["info"] == info and got["data"] == 0
            continue
        layer = layers_by_info[info]
        row = layer.row(item["src"])
        chunk_bytes = SIZES["chunk"]
        chunks = -(-len(row) // chunk_bytes)
        limit = terms_per_beat(len(row), layer.bf16)
        stride = SIZES["beat"] // 4 if limit == 4 else chunk_bytes
        for chunk in range(chunks):
            got = beats[position]
            position += 1
            assert not got["marker"], f"item {number}: marker where an edge was expected"
            if got["src"] != item["src"] or got["info"] != info:
                want_srcs = [i["src"] for i, _ in expected[max(0, number - 5):number + 5]]
                got_srcs = [b["src"] for b in beats[max(0, position - 6):position + 5]]
                cocotb.log.error(f"expected {want_srcs}, got {got_srcs}")
            assert got["src"] == item["src"] and got["info"] == info, f"item {number}: edge order differs"
            assert got["dst"] == item["dst"] and got["coef"] == item["coef"] and got["self"] == item["self"]
            assert got["flags"] == (item["run_first"], item["run_last"], item["dst_first"], item["dst_last"])
            assert got["chunk"] == chunk and got["last"] == int(chunk == chunks - 1), f"item {number}: chunk count"
            assert got["terms"] <= limit, f"item {number}: {got['terms']} terms in a beat"
            if limit == 1:
                want = int.from_bytes(row[chunk_bytes * chunk:chunk_bytes * (chunk + 1)], "little")
                data = got["data"]
            else:
                want = int.from_bytes(row, "little")
                data = (got["data"] >> (8 * stride * got["term"])) & ((1 << (8 * stride)) - 1)
            assert data == want, (f"item {number} row {item['src']} chunk {chunk}: data differs"
                                  f" (ctx {layer.ctx}, flen {layer.flen_in})")
            if limit == 1:
                assert got["data"] >> (8 * chunk_bytes) == 0, f"item {number}: data in the upper half of a one-term beat"
        if limit > 1 and got["term"] == max(got["held"]):
            unused_terms_zero(got, stride)
    assert position == len(beats), f"{len(beats) - position} extra output beats"


def random_columns(rng, count, degree, rows):
    columns = []
    for v in range(count):
        edges = sorted(rng.randrange(0, rows) for _ in range(rng.randint(0, 2 * degree)))
        columns.append(column_terms(list(enumerate(edges)), v, False))
    return columns


async def run_intervals(bench, plan, model):
    """Send intervals in order on alternating halves; at most two are in flight, as with the edge unit"""
    first_beat = len(bench.out)
    done_before = len([o for o in bench.out if o["last"] or o["marker"]])
    expected = []
    layers_by_info = {}
    queued = []
    half = bench.half
    for layer, units in plan:
        bench.layers[layer.ctx] = layer
        interval = []
        for number, columns in enumerate(units):
            close = int(number == len(units) - 1)
            info = make_info(layer, half, close, bench.serial)
            layers_by_info[info] = layer
            interval += bench.work_unit(layer, columns, half, close, bench.serial, model)
            bench.serial += 1
        expected += interval
        queued.append(len(expected))
        if len(queued) >= 2:
            await bench.wait_output(done_before + queued[-2])
        half ^= 1
    bench.half = half
    await bench.wait_output(done_before + len(expected))
    check_output(bench, expected, layers_by_info, first_beat)
    return expected


def checker_clean(dut):
    failures = int(dut.u_gather_checker.failures.value)
    cocotb.log.info(f"checker failures: {failures}")
    assert failures == 0, f"{failures} checker failures"


async def fresh(dut, seed):
    bench = Bench(dut, seed)
    bench.half = 0
    bench.serial = 0
    await bench.start()
    return bench


@cocotb.test()
async def test_hits_within_interval(dut):
    """Work units of one interval reuse rows, so later units fetch nothing new"""
    bench = await fresh(dut, 11)
    rng = random.Random(11)
    layer = Layer(rng, 2, 400, 128)
    shared = random_columns(rng, 30, 6, 400)
    model = Slots()
    await run_intervals(bench, [(layer, [shared, shared, shared])], model)
    rows = len({row for column in shared for row, _, _ in column})
    cocotb.log.info(f"{bench.fetches} row fetches, {model.fetches} by the hit rules, {rows} distinct rows")
    assert bench.fetches == model.fetches, "row fetches differ from the hit rules"
    assert bench.fetches == rows, "a repeated row was fetched again within the interval"
    checker_clean(dut)

@cocotb.test()
async def test_rows_past_4g(dut):
    """Rows from x_in 0xFFFFFC00 cross 4 GB, and BF16 rows of 2,048 bytes reach past 32 GB"""
    bench = await fresh(dut, 19)
    rng = random.Random(19)
    model = Slots()
    near = Layer(rng, 3, 400, 500, x_in=0xFFFFFC00)
    far = Layer(rng, 3, (1 << 24) - 1, 1024, bf16=1, x_in=0xFFFFFF80)
    near_columns = random_columns(rng, 20, 4, 400)
    near_columns[0] = column_terms([(0, 0), (1, 1), (2, 2), (3, 3)], 0, False)
    far_columns = random_columns(rng, 20, 4, far.nv)
    highest = max(row for column in far_columns for row, _, _ in column)
    cocotb.log.info(f"x_in {near.x_in:#x} rows 0 to 3 cross 4 GB, BF16 row {highest} at "
                    f"{far.x_in + highest * far.row_bytes:#x}")
    await run_intervals(bench, [(near, [near_columns]), (far, [far_columns])], model)
    assert bench.fetches == model.fetches, f"{bench.fetches} row fetches, {model.fetches} by the hit rules"
    checker_clean(dut)

@cocotb.test()
async def test_pins_and_lengths(dut):
    """Small windows over rows that share slots, slow output, row lengths across beats"""
    bench = await fresh(dut, 12)
    bench.ready_rate = 0.3
    rng = random.Random(12)
    model = Slots()
    for flen in (500, 602, 1000, 64, 1, 1024):
        layer = Layer(rng, 1, 3000, flen)
        plan = [(layer, [random_columns(rng, 40, 5, 3000) for _ in range(2)]),
                (layer, [random_columns(rng, 40, 5, 3000)])]
        before = bench.fetches
        await run_intervals(bench, plan, model)
        cocotb.log.info(f"flen {flen}: {bench.fetches - before} row fetches")
    assert bench.fetches == model.fetches, f"{bench.fetches} row fetches, {model.fetches} by the hit rules"
    checker_clean(dut)

@cocotb.test()
async def test_release_under_stall(dut):
    """Rows that share slots across windows, output ready in 5% of cycles and a fast memory, so that the
    next window's fills are ready to overwrite a slot while the last beat of its window waits to read it"""
    bench = await fresh(dut, 19)
    bench.ready_rate = 0.05
    bench.latency = (2, 6)
    rng = random.Random(19)
    model = Slots()
    for flen in (1000, 500):
        layer = Layer(rng, 3, 3000, flen)
        plan = [(layer, [random_columns(rng, 24, 5, 3000) for _ in range(2)])]
        before = bench.fetches
        await run_intervals(bench, plan, model)
        cocotb.log.info(f"flen {flen}: {bench.fetches - before} row fetches")
    assert bench.fetches == model.fetches, f"{bench.fetches} row fetches, {model.fetches} by the hit rules"
    checker_clean(dut)

@cocotb.test()
async def test_geometry_and_isolation(dut):
    """Contexts with the same rows, different data and lengths, interleaved by interval"""
    bench = await fresh(dut, 13)
    rng = random.Random(13)
    first = Layer(rng, 3, 1000, 128)
    second = Layer(rng, 6, 1000, 128)
    third = Layer(rng, 4, 1000, 500, bf16=1)
    plan = []
    for _ in range(3):
        plan.append((first, [random_columns(rng, 20, 4, 200) for _ in range(2)]))
        plan.append((second, [random_columns(rng, 20, 4, 200) for _ in range(2)]))
        plan.append((third, [random_columns(rng, 10, 4, 200)]))
    model = Slots()
    expected = await run_intervals(bench, plan, model)
    cocotb.log.info(f"{len(expected)} items over {len(plan)} intervals, {bench.fetches} row fetches,"
                    f" {model.fetches} by the hit rules")
    assert bench.fetches == model.fetches
    checker_clean(dut)

@cocotb.test()
async def test_interval_retire(dut):
    """Rows are not reused across intervals: the third interval on a half fetches again"""
    bench = await fresh(dut, 14)
    rng = random.Random(14)
    layer = Layer(rng, 0, 1200, 200)
    # Scale the rows to the slot count, 1,024 at full size, so that every interval fits in the buffer
    slots = slot_geometry(layer.row_bytes)[1]
    shared = random_columns(rng, 25, 5, slots * 500 // 1024)
    # Rows of the middle interval use other slots, so stale rows would still be there
    other = [[(row + slots * 600 // 1024, kind, index) for row, kind, index in column] for column in shared]
    model = Slots()
    await run_intervals(bench, [(layer, [shared]), (layer, [other]), (layer, [shared, shared])], model)
    rows = len({row for column in shared for row, _, _ in column})
    cocotb.log.info(f"{bench.fetches} row fetches, {model.fetches} by the hit rules, {rows} distinct rows")
    assert bench.fetches == model.fetches == 3 * rows
    checker_clean(dut)



def other_interval(bench, layer, rng):
    """Queue an interval of two work units on half 1 for the context that runs beside a killed one"""
    expected = []
    for number in range(2):
        expected += bench.work_unit(layer, random_columns(rng, 40, 6, 2000), 1, int(number == 1), bench.serial, None)
        bench.serial += 1
    return expected


async def drain_after_kill(bench, victim_ctx, other, expected_other):
    """Wait until the other context has finished and the victim is idle, then check that every credit and fill
    entry is back and that the other context's beats are complete and in order"""
    dut = bench.dut
    start = bench.cycle
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        other_done = len([o for o in bench.out if (o["last"] or o["marker"]) and
                          (o["info"] >> FIELD_CTX_LOW) & 7 == other.ctx])
        if other_done == len(expected_other) and (int(dut.idle.value) >> victim_ctx) & 1 and \
                not int(dut.s_row_valid.value) and not int(dut.s_edge_valid.value):
            break
        assert bench.cycle - start < 50_000, "the killed context did not go idle"
    cocotb.log.info(f"context {victim_ctx} idle and context {other.ctx} finished {bench.cycle - start} cycles later")
    assert int(dut.credit_reg.value) == CREDITS, f"{int(dut.credit_reg.value)} of {CREDITS} read credits back"
    assert int(dut.fill_valid_reg.value) == 0, "a fill entry is still held"
    await Timer(1, unit="ps")
    kept = bench.out
    bench.out = [o for o in kept if (o["info"] >> FIELD_CTX_LOW) & 7 == other.ctx]
    check_output(bench, expected_other, {info: other for _, info in expected_other}, 0)
    bench.out = kept
    return kept


@cocotb.test()
async def test_kill(dut):
    """A killed context is dropped mid-interval while another context runs on, then reopens"""
    bench = await fresh(dut, 15)
    rng = random.Random(15)
    victim = Layer(rng, 2, 2000, 500)
    other = Layer(rng, 5, 2000, 500)
    bench.layers[2] = victim
    bench.layers[5] = other
    for number in range(3):
        bench.work_unit(victim, random_columns(rng, 40, 6, 2000), 0, int(number == 2), bench.serial, None)
        bench.serial += 1
    expected_other = other_interval(bench, other, rng)
    for _ in range(400):
        await RisingEdge(dut.clk)
    bench.kill = 1 << 2
    dut.ctx_kill.value = bench.kill
    cocotb.log.info(f"context 2 killed after {len(bench.out)} output beats")
    kept = await drain_after_kill(bench, 2, other, expected_other)
    victim_beats = [o for o in kept if (o["info"] >> FIELD_CTX_LOW) & 7 == 2 and not o["marker"]]
    for beat in victim_beats:
        row = victim.row(beat["src"])
        want = int.from_bytes(row[SIZES["chunk"] * beat["chunk"]:SIZES["chunk"] * (beat["chunk"] + 1)], "little")
        assert beat["data"] == want, "a beat of the killed context carried wrong data"
    await Timer(1, unit="ps")
    bench.kill = 0
    dut.ctx_kill.value = 0
    # A reopened context starts clean
    bench.half = 0
    await run_intervals(bench, [(victim, [random_columns(rng, 20, 4, 2000)])], None)
    checker_clean(dut)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with rows, fills and edges in flight, the memory reset with it, then a row in the first cycle"""
    bench = await fresh(dut, 16)
    rng = random.Random(16)
    layer = Layer(rng, 1, 2000, 500)
    bench.layers[1] = layer
    for number in range(3):
        bench.work_unit(layer, random_columns(rng, 40, 6, 2000), 0, int(number == 2), bench.serial, None)
        bench.serial += 1
    for _ in range(300):
        await RisingEdge(dut.clk)
    cocotb.log.info(f"reset after {len(bench.out)} output beats and {bench.fetches} row fetches")
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    # The memory and both stream sources restart with the block
    bench.rows_in = []
    bench.edges_in = []
    bench.row_index = 0
    bench.edge_index = 0
    bench.held = None
    bench.ports[0].clear()
    bench.ports[1].clear()
    for _ in range(3):
        await RisingEdge(dut.clk)
    bench.out.clear()
    bench.half = 0
    other = Layer(rng, 4, 2000, 128)
    bench.layers[4] = other
    expected = bench.work_unit(other, random_columns(rng, 30, 5, 2000), 0, 1, bench.serial, None)
    layers = {info: other for _, info in expected}
    bench.serial += 1
    bench.eager = True
    await ReadOnly()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.s_row_valid.value) and int(dut.s_row_ready.value), "no row taken in the first cycle after reset"
    await RisingEdge(dut.clk)
    bench.eager = False
    await bench.wait_output(len(expected))
    check_output(bench, expected, layers, 0)
    checker_clean(dut)


@cocotb.test()
async def test_throughput(dut):
    """Output beats per cycle with a ready sink and a fixed 170-cycle memory, reported, not a target"""
    bench = await fresh(dut, 17)
    bench.ready_rate = 1.0
    bench.latency = (170, 170)
    bench.eager = True
    rng = random.Random(17)
    for flen, rows in ((128, 4000), (500, 4000)):
        layer = Layer(rng, 3, rows, flen)
        columns = [random_columns(rng, 64, 8, rows) for _ in range(4)]
        fetches = bench.fetches
        start = bench.cycle
        first = len(bench.out)
        await run_intervals(bench, [(layer, columns)], None)
        cycles = bench.cycle - start
        terms = len(bench.out) - first
        cocotb.log.info(f"flen {flen}: {terms} terms and chunks and {bench.fetches - fetches} row fetches in"
                        f" {cycles} cycles, {terms / cycles:.2f} per cycle")
    checker_clean(dut)


# Terms per cycle the read path must sustain on resident rows, as stated on the unit page
READ_RATE_FLOORS = {"dense": 3.0, "sparse": 1.0}


@cocotb.test()
async def test_read_rate(dut):
    """Terms per cycle from resident rows of 128 bytes, four-edge transfers"""
    bench = await fresh(dut, 18)
    bench.eager = True
    bench.group = LANES
    rng = random.Random(18)
    layer = Layer(rng, 5, 4096, 128)
    failures = []
    # Dense: runs of about nine terms over 128 rows; sparse: degree 8 over all 2,048 rows of a window;
    # both with the output ready in 90% of cycles
    for name, columns, degree, rows, ready in (("dense", 64, 9, 128, 0.9), ("sparse", 64, 8, 2048, 0.9)):
        bench.ready_rate = ready
        # The first work unit fetches the rows, the three after it hit and are measured
        warm = random_columns(rng, columns, degree, rows)
        units = [warm] + [random.Random(number).sample(warm, len(warm)) for number in range(3)]
        bench.layers[layer.ctx] = layer
        first_beat = len(bench.out)
        done_before = len([o for o in bench.out if o["last"] or o["marker"]])
        expected = []
        layers_by_info = {}
        for number, columns_of_unit in enumerate(units):
            close = int(number == len(units) - 1)
            info = make_info(layer, bench.half, close, bench.serial)
            layers_by_info[info] = layer
            expected += bench.work_unit(layer, columns_of_unit, bench.half, close, bench.serial, None)
            bench.serial += 1
            if number == 0:
                warm_items = len(expected)
        bench.half ^= 1
        await bench.wait_output(done_before + warm_items)
        start = bench.cycle
        terms_before = len([o for o in bench.out if not o["marker"]])
        beats_before = bench.beats
        await bench.wait_output(done_before + len(expected))
        check_output(bench, expected, layers_by_info, first_beat)
        cycles = bench.cycle - start
        terms = len([o for o in bench.out if not o["marker"]]) - terms_before
        rate = terms / cycles
        cocotb.log.info(f"{name}: {terms} terms in {bench.beats - beats_before} beats and {cycles} cycles,"
                        f" {rate:.2f} terms per cycle (floor {READ_RATE_FLOORS[name]})")
        if rate < READ_RATE_FLOORS[name]:
            failures.append(name)
    assert not failures, f"below the stated rate: {failures}"
    checker_clean(dut)


# Rows per cycle the row input must take, as stated on the unit page
ROW_RATE_FLOORS = {"consecutive hits": 3.5, "scattered hits": 3.5, "consecutive misses": 0.9, "scattered misses": 0.9}


def rows_per_cycle(bench, first_transfer):
    """Rows taken per cycle from the first to the last transfer taken since first_transfer"""
    log = bench.row_log[first_transfer:]
    rows = sum(count for _, count in log)
    cycles = log[-1][0] - log[0][0] + 1
    return rows, cycles


@cocotb.test()
async def test_row_rate(dut):
    """Rows per cycle on the row input, four ascending rows per transfer, hits and misses"""
    bench = await fresh(dut, 19)
    bench.ready_rate = 1.0
    bench.eager = True
    bench.row_group = ROW_LANES
    bench.row_order = True
    rng = random.Random(19)
    layer = Layer(rng, 6, 8192, 128)
    bench.layers[layer.ctx] = layer
    failures = []
    # Consecutive: every row of 0..255 in the window; scattered: 256 rows spread over a 2,048-row window
    cases = (("consecutive", [column_terms([(row, row) for row in range(256)], 0, False)]),
             ("scattered", [column_terms(list(enumerate(sorted(rng.sample(range(2048), 256)))), 0, False)]))
    for name, columns in cases:
        model = Slots()
        expected = []
        layers_by_info = {}
        first_beat = len(bench.out)
        done_before = len([o for o in bench.out if o["last"] or o["marker"]])
        # The first work unit fetches the rows and is measured as misses once the unit is idle
        info = make_info(layer, bench.half, 0, bench.serial)
        layers_by_info[info] = layer
        first_transfer = len(bench.row_log)
        fetches = bench.fetches
        expected += bench.work_unit(layer, columns, bench.half, 0, bench.serial, model)
        bench.serial += 1
        await bench.wait_output(done_before + len(expected))
        rows, cycles = rows_per_cycle(bench, first_transfer)
        results = [(name.split()[0] + " misses", rows, cycles)]
        assert bench.fetches - fetches == rows, f"{name}: {bench.fetches - fetches} fetches for {rows} new rows"
        # Three more work units of the same interval hit on every row
        first_transfer = len(bench.row_log)
        for number in range(3):
            close = int(number == 2)
            info = make_info(layer, bench.half, close, bench.serial)
            layers_by_info[info] = layer
            expected += bench.work_unit(layer, columns, bench.half, close, bench.serial, model)
            bench.serial += 1
        fetches = bench.fetches
        await bench.wait_output(done_before + len(expected))
        rows, cycles = rows_per_cycle(bench, first_transfer)
        results.append((name + " hits", rows, cycles))
        assert bench.fetches == fetches, f"{name}: {bench.fetches - fetches} fetches on rows that should hit"
        bench.half ^= 1
        check_output(bench, expected, layers_by_info, first_beat)
        for case, rows, cycles in results:
            floor = ROW_RATE_FLOORS[case]
            rate = rows / cycles
            cocotb.log.info(f"{case}: {rows} rows in {cycles} cycles, {rate:.2f} rows per cycle (floor {floor})")
            if rate < floor:
                failures.append(case)
    assert not failures, f"below the stated rate: {failures}"


@cocotb.test()
async def test_pair_beats(dut):
    """Runs of one and two edges over rows of 128, 64 and 100 bytes: pair beats only where the rules allow"""
    bench = await fresh(dut, 47)
    bench.eager = True
    bench.group = LANES
    rng = random.Random(47)
    for flen, allowed in ((128, True), (64, True), (100, False)):
        layer = Layer(rng, 3, 4096, flen)
        units = [random_columns(rng, 48, 1, 2048) for _ in range(2)]
        pairs_before = bench.pair_beats
        await run_intervals(bench, [(layer, units)], None)
        pairs = bench.pair_beats - pairs_before
        cocotb.log.info(f"flen {flen}: {pairs} pair beats")
        if allowed:
            assert pairs > 0, f"no pair beat at flen {flen}"
        else:
            assert pairs == 0, f"{pairs} pair beats at flen {flen}, whose rows may share banks"
    checker_clean(dut)


# Read requests and feature beats in flight on scattered misses, as stated on the unit page
IN_FLIGHT_FLOORS = {"read rate": 0.95, "beats in flight": 330, "largest in flight": CREDITS}


async def miss_intervals(bench, layer, rows_per_unit, rng):
    """Two intervals, one per half, each a work unit whose rows all miss; returns the read cycles"""
    first_beat = len(bench.out)
    done_before = len([o for o in bench.out if o["last"] or o["marker"]])
    expected = []
    layers_by_info = {}
    bench.layers[layer.ctx] = layer
    reads_before = len(bench.read_log)
    for _ in range(2):
        rows = sorted(rng.sample(range(layer.nv), rows_per_unit))
        columns = [column_terms(list(enumerate(rows[v::96])), v, False) for v in range(96)]
        info = make_info(layer, bench.half, 1, bench.serial)
        layers_by_info[info] = layer
        expected += bench.work_unit(layer, columns, bench.half, 1, bench.serial, None)
        bench.serial += 1
        bench.half ^= 1
    await bench.wait_output(done_before + len(expected))
    check_output(bench, expected, layers_by_info, first_beat)
    reads = bench.read_log[reads_before:]
    assert len(reads) == 2 * rows_per_unit, f"{len(reads)} reads for {2 * rows_per_unit} rows that miss"
    return reads


@cocotb.test()
async def test_reads_in_flight(dut):
    """Scattered rows of 128 bytes that all miss, fixed memory latency: read rate and beats in flight"""
    bench = await fresh(dut, 53)
    bench.eager = True
    bench.group = LANES
    bench.row_group = ROW_LANES
    bench.row_order = True
    bench.ready_rate = 1.0
    bench.read_ready = 1.0
    bench.port_turn = 0
    rng = random.Random(53)
    failures = []
    figures = {}
    for latency, ctx in ((170, 2), (300, 4)):
        bench.latency = (latency, latency)
        bench.inflight_log = []
        log_start = bench.cycle
        layer = Layer(rng, ctx, 2048, 128)
        reads = await miss_intervals(bench, layer, 1536, rng)
        cocotb.log.info(f"{latency}-cycle memory: {len(reads)} reads from cycle {reads[0]} to {reads[-1]}")
        # The log holds one sample per cycle from log_start + 1 on
        samples = bench.inflight_log
        if latency == 170:
            rate = len(reads) / (reads[-1] - reads[0] + 1)
            steady = samples[reads[400] - log_start - 1:reads[-400] - log_start - 1]
            average = sum(steady) / len(steady)
            figures["read rate"] = rate
            figures["beats in flight"] = average
            cocotb.log.info(f"170-cycle memory: {rate:.3f} reads per cycle, {average:.1f} beats in flight on average"
                            f" over {len(steady)} cycles, {max(samples)} at most")
        else:
            figures["largest in flight"] = max(samples)
            cocotb.log.info(f"300-cycle memory: {max(samples)} beats in flight at most")
        bench.inflight_log = None
    for name, floor in IN_FLIGHT_FLOORS.items():
        cocotb.log.info(f"{name}: {figures[name]:.2f} (floor {floor})")
        if figures[name] < floor:
            failures.append(name)
    assert not failures, f"below the stated figures: {failures}"
    checker_clean(dut)


async def kill_setup(dut, seed, nv):
    """A bench with a victim (context 3) and another context (6), both at flen_in 500, edges held back"""
    bench = await fresh(dut, seed)
    bench.eager = True
    rng = random.Random(seed)
    victim = Layer(rng, 3, nv, 500)
    other = Layer(rng, 6, nv, 500)
    bench.layers[3] = victim
    bench.layers[6] = other
    bench.hold_edges = True
    return bench, rng, victim, other


def dropped_marker(ctx, windows):
    """The marker that stands for a work unit dropped by a kill, with the windows it retires"""
    item = dict(marker=1, drop=1, windows=windows, src=0, dst=0, coef=0, self=0, run_first=0, run_last=0,
                dst_first=0, dst_last=0, win_last=0)
    return item, put(0, "WUI_CTX", ctx), None


@cocotb.test()
async def test_kill_windows(dut):
    """Rows run ahead of held edges until a slot is pinned, the context is killed, and one dropped marker per
    work unit carries its window count in place of the edges"""
    bench, rng, victim, other = await kill_setup(dut, 61, 1024)
    victim_serials = []
    for number in range(3):
        bench.work_unit(victim, random_columns(rng, 40, 8, 1024), 0, int(number == 2), bench.serial, None)
        victim_serials.append(bench.serial)
        bench.serial += 1
    expected_other = []
    for number in range(2):
        expected_other += bench.work_unit(other, random_columns(rng, 40, 8, 1024), 1, int(number == 1),
                                          bench.serial, None)
        bench.serial += 1
    victim_edges = [entry for entry in bench.edges_in if (entry[1] >> FIELD_CTX_LOW) & 7 == 3]

    # Let the rows run ahead until a row waits for a slot pinned by a window whose edges are held
    still = 0
    last_index = -1
    while still < 100:
        await RisingEdge(dut.clk)
        still = still + 1 if bench.row_index == last_index else 0
        last_index = bench.row_index
    taken = bench.row_index
    windows = {serial: len([i for i in bench.window_rows[serial] if i <= taken]) for serial in victim_serials}
    cocotb.log.info(f"rows ahead: {taken} row transfers taken, victim windows with their last row taken {windows}")
    assert sum(windows.values()) >= 2, "the rows did not run ahead of the edges"

    # Kill: the victim's rows not yet shown are dropped, and each work unit's edges become one dropped marker
    bench.kill = 1 << 3
    dut.ctx_kill.value = bench.kill
    start = bench.cycle
    bench.rows_in = bench.rows_in[:taken + 1] + [entry for entry in bench.rows_in[taken + 1:]
                                                  if (entry[2] >> FIELD_CTX_LOW) & 7 != 3]
    drops = []
    for serial in victim_serials:
        drops.append(dropped_marker(3, windows[serial]))
    kept = [entry for entry in bench.edges_in[bench.edge_index:] if (entry[1] >> FIELD_CTX_LOW) & 7 != 3]
    bench.edges_in = bench.edges_in[:bench.edge_index] + drops + kept
    bench.hold_edges = False
    cocotb.log.info(f"context 3 killed: {len(victim_edges)} edges replaced by {len(drops)} dropped markers")

    idle_cycle = None
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if idle_cycle is None and (int(dut.idle.value) >> 3) & 1 and bench.edge_index > len(drops) - 1:
            idle_cycle = bench.cycle
        other_done = len([o for o in bench.out if (o["last"] or o["marker"]) and
                          (o["info"] >> FIELD_CTX_LOW) & 7 == 6])
        if other_done == len(expected_other) and idle_cycle is not None:
            break
        assert bench.cycle - start < 50_000, "the work after the kill did not finish"
    cocotb.log.info(f"context 3 idle {idle_cycle - start} cycles after the kill,"
                    f" context 6 finished after {bench.cycle - start}")
    assert idle_cycle - start < 300, "the killed context took more than 300 cycles to leave the unit"
    assert not [o for o in bench.out if (o["info"] >> FIELD_CTX_LOW) & 7 == 3], "a beat of the killed context left"
    assert int(dut.row_windows_reg.value) == int(dut.retired_windows_reg.value), \
        f"window counts differ: {int(dut.row_windows_reg.value)} counted, {int(dut.retired_windows_reg.value)} retired"
    assert int(dut.credit_reg.value) == CREDITS, f"{int(dut.credit_reg.value)} of {CREDITS} read credits back"
    assert int(dut.fill_valid_reg.value) == 0, "a fill entry is still held"
    await Timer(1, unit="ps")
    layers = {info: other for _, info in expected_other}
    check_output(bench, expected_other, layers, 0)
    bench.kill = 0
    dut.ctx_kill.value = 0
    checker_clean(dut)


@cocotb.test()
async def test_kill_shown_behind_pinned(dut):
    """A row transfer of a killed context that waits behind another context's rows, which wait
    for slots that context's own first window pins while its edges are held, is taken and dropped
    at once, and its window is counted after those rows"""
    bench, rng, victim, other = await kill_setup(dut, 79, 2048)
    height = window_height(500, 0)

    # Context 6 fills two windows and ends with four rows in a third, on the slots of its first
    columns = []
    for v in range(64):
        sources = set(rng.randrange(0, 2 * height) for _ in range(8))
        if v < 4:
            sources |= {v, 2 * height + v}
        columns.append(column_terms(list(enumerate(sorted(sources))), v, False))
    expected_other = bench.work_unit(other, columns, 0, 1, bench.serial, None)
    bench.serial += 1
    victim_serial = bench.serial
    bench.work_unit(victim, random_columns(rng, 8, 2, 64), 1, 1, bench.serial, None)
    bench.serial += 1

    # Wait until a victim transfer is shown behind rows of context 6 held at the decision register
    waited = 0
    for _ in range(20_000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        shown = int(dut.s_row_valid.value)
        owner = (int(dut.s_row_info.value) >> FIELD_CTX_LOW) & 7 if shown else None
        held = not int(dut.r2_free.value) and int(dut.r2_ctx_reg.value) == 6
        if owner == 3 and not int(dut.s_row_ready.value) and held:
            waited += 1
            if waited == 50:
                break
        else:
            waited = 0
    assert waited == 50, "no transfer of context 3 waited behind held rows of context 6"
    await RisingEdge(dut.clk)
    taken = bench.row_index
    windows = len([i for i in bench.window_rows[victim_serial] if i <= taken])
    cocotb.log.info(f"context 3 shown behind context 6 at transfer {taken}, {windows} of its windows shown")

    # Kill: later victim rows are not sent, and its edges become one dropped marker
    bench.kill = 1 << 3
    dut.ctx_kill.value = bench.kill
    start = bench.cycle
    bench.rows_in = bench.rows_in[:taken + 1] + [entry for entry in bench.rows_in[taken + 1:]
                                                  if (entry[2] >> FIELD_CTX_LOW) & 7 != 3]
    kept = [entry for entry in bench.edges_in[bench.edge_index:] if (entry[1] >> FIELD_CTX_LOW) & 7 != 3]
    bench.edges_in = bench.edges_in[:bench.edge_index] + kept + [dropped_marker(3, windows)]

    idle_cycle = None
    for _ in range(200):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if (int(dut.idle.value) >> 3) & 1:
            idle_cycle = bench.cycle
            break
    assert idle_cycle is not None, "context 3 stayed busy behind the held rows of context 6"
    assert not int(dut.r2_free.value), "the rows of context 6 were no longer held at the kill"
    cocotb.log.info(f"context 3 idle {idle_cycle - start} cycles after the kill, context 6 still held")

    # Release the edges of context 6, which then finishes against the model
    await RisingEdge(dut.clk)
    bench.hold_edges = False
    while len([o for o in bench.out if o["marker"] and (o["info"] >> FIELD_CTX_LOW) & 7 == 6]) < 1:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 50_000, "context 6 did not finish after the kill"
    for _ in range(200):
        await RisingEdge(dut.clk)
    await Timer(1, unit="ps")
    assert not [o for o in bench.out if (o["info"] >> FIELD_CTX_LOW) & 7 == 3], "a beat of the killed context left"
    assert int(dut.row_windows_reg.value) == int(dut.retired_windows_reg.value), \
        f"window counts differ: {int(dut.row_windows_reg.value)} counted, {int(dut.retired_windows_reg.value)} retired"
    assert int(dut.credit_reg.value) == CREDITS, f"{int(dut.credit_reg.value)} of {CREDITS} read credits back"
    layers = {info: other for _, info in expected_other}
    check_output(bench, expected_other, layers, 0)
    bench.kill = 0
    dut.ctx_kill.value = 0
    checker_clean(dut)


@cocotb.test()
async def test_kill_half_reuse(dut):
    """A killed context's interval-closing marker reaches the edge stage only after another context's new
    interval has taken the half that the kill freed; the marker must not clear that half"""
    bench = await fresh(dut, 67)
    bench.eager = True
    rng = random.Random(67)
    victim = Layer(rng, 1, 2048, 128)
    other = Layer(rng, 4, 2048, 128)
    newcomer = Layer(rng, 2, 2048, 128)
    for layer in (victim, other, newcomer):
        bench.layers[layer.ctx] = layer
    # Keep each work unit in one window, so that its rows all go in while its edges are held
    rows = window_height(128, 0)
    bench.hold_edges = True
    expected = bench.work_unit(other, random_columns(rng, 40, 8, rows), 1, 1, bench.serial, None)
    bench.serial += 1
    bench.work_unit(victim, random_columns(rng, 40, 8, rows), 0, 1, bench.serial, None)
    bench.serial += 1

    # Kill the victim once its rows are in, then send the newcomer's interval on the freed half
    await RisingEdge(dut.clk)
    while bench.row_index < len(bench.rows_in):
        await RisingEdge(dut.clk)
    for _ in range(20):
        await RisingEdge(dut.clk)
    bench.kill = 1 << 1
    dut.ctx_kill.value = bench.kill
    start = bench.cycle
    expected += bench.work_unit(newcomer, random_columns(rng, 40, 8, rows), 0, 1, bench.serial, None)
    bench.serial += 1
    while bench.row_index < len(bench.rows_in):
        await RisingEdge(dut.clk)
    for _ in range(20):
        await RisingEdge(dut.clk)
    decided = int(dut.row_windows_reg.value)
    cocotb.log.info(f"victim killed at cycle {start}, newcomer's rows decided by cycle {bench.cycle},"
                    f" {decided} windows counted")

    # The victim's edges and its closing marker arrive behind the other context's edges
    bench.hold_edges = False
    layers_by_info = {info: (other if (info >> FIELD_CTX_LOW) & 7 == 4 else newcomer) for _, info in expected}
    while len([o for o in bench.out if o["marker"]]) < 2:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 20_000, "the newcomer's edges stopped after the victim's marker"
    await Timer(1, unit="ps")
    assert not [o for o in bench.out if (o["info"] >> FIELD_CTX_LOW) & 7 == 1], "a beat of the killed context left"
    check_output(bench, expected, layers_by_info, 0)
    assert int(dut.row_windows_reg.value) == int(dut.retired_windows_reg.value), "window counts differ"
    assert int(dut.credit_reg.value) == CREDITS, f"{int(dut.credit_reg.value)} of {CREDITS} read credits back"
    bench.kill = 0
    dut.ctx_kill.value = 0
    checker_clean(dut)


@cocotb.test()
async def test_kill_marker_waits(dut):
    """A dropped marker that counts a window whose last row transfer is not yet taken waits for the row stage
    to count it, then retires both of its windows in one cycle"""
    bench, rng, victim, other = await kill_setup(dut, 71, 512)
    # Span two windows of 500-byte rows
    rows = 2 * window_height(500, 0)
    bench.work_unit(victim, random_columns(rng, 24, 6, rows), 0, 1, bench.serial, None)
    windows = bench.window_rows[bench.serial]
    bench.serial += 1
    assert len(windows) == 2, f"the victim's work unit has {len(windows)} windows, the test needs two"

    # Hold the rows of the second window, so only the first window is counted at the kill
    bench.hold_rows_from = windows[0] + 1
    await RisingEdge(dut.clk)
    while bench.row_index < windows[0] + 1:
        await RisingEdge(dut.clk)
    # Misses of 500-byte rows wait for job queue room, so the first window is counted after its reads start
    for _ in range(3_000):
        await RisingEdge(dut.clk)
        if int(dut.row_windows_reg.value) == 1:
            break
    counted = int(dut.row_windows_reg.value)
    assert counted == 1, f"{counted} windows counted before the kill"
    bench.kill = 1 << 3
    dut.ctx_kill.value = bench.kill
    bench.edges_in = bench.edges_in[:bench.edge_index] + [dropped_marker(3, 2)]
    expected = bench.work_unit(other, random_columns(rng, 24, 6, rows), 1, 1, bench.serial, None)
    bench.serial += 1
    bench.hold_edges = False

    # The marker waits at the head of the edge stage while the second window is not counted
    for _ in range(60):
        await RisingEdge(dut.clk)
    await ReadOnly()
    retired = int(dut.retired_windows_reg.value)
    waiting = int(dut.u_read.count_reg.value)
    cocotb.log.info(f"marker shown for 60 cycles: {retired} windows retired, {waiting} edge entries held")
    assert retired == 0, "the marker retired its windows before the row stage counted them"
    assert waiting >= 1, "the marker left the edge stage early"
    await RisingEdge(dut.clk)

    # Let the killed rows in; the marker then retires both windows and the other context runs
    bench.hold_rows_from = None
    start = bench.cycle
    while len([o for o in bench.out if o["marker"]]) < 1:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 20_000, "the work behind the marker did not finish"
    await Timer(1, unit="ps")
    assert int(dut.row_windows_reg.value) == int(dut.retired_windows_reg.value), "window counts differ"
    assert not [o for o in bench.out if (o["info"] >> FIELD_CTX_LOW) & 7 == 3], "a beat of the killed context left"
    check_output(bench, expected, {info: other for _, info in expected}, 0)
    bench.kill = 0
    dut.ctx_kill.value = 0
    checker_clean(dut)


def read_request(dut):
    return (int(dut.m_rd_ctx.value), int(dut.m_rd_offset.value), int(dut.m_rd_two.value), int(dut.m_rd_tag.value))


@cocotb.test()
async def test_kill_offered_read(dut):
    """A read offered while the port is stalled stays offered, unchanged, when its context is killed, and is
    issued without a credit once taken"""
    bench = await fresh(dut, 73)
    bench.read_ready = 0.0
    rng = random.Random(73)
    victim = Layer(rng, 2, 2000, 500)
    other = Layer(rng, 5, 2000, 500)
    bench.layers[2] = victim
    bench.layers[5] = other
    bench.work_unit(victim, random_columns(rng, 40, 6, 2000), 0, 1, bench.serial, None)
    bench.serial += 1

    # Wait for the victim's first read to be offered to the stalled port
    start = bench.cycle
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.m_rd_valid.value) and int(dut.m_rd_ctx.value) == 2:
            break
        assert bench.cycle - start < 5_000, "the victim offered no read"
    held = read_request(dut)
    cocotb.log.info(f"read offered at cycle {bench.cycle}: ctx, offset, two, tag {held}")

    # Kill the victim while the port stays stalled
    await RisingEdge(dut.clk)
    bench.kill = 1 << 2
    dut.ctx_kill.value = bench.kill
    expected_other = other_interval(bench, other, rng)
    for _ in range(30):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.m_rd_valid.value), f"the offered read was withdrawn at cycle {bench.cycle}"
        assert read_request(dut) == held, f"the offered read changed to {read_request(dut)} at cycle {bench.cycle}"
    cocotb.log.info("read held for 30 stalled cycles after the kill")

    # Release the port: the held read is the next one taken
    await RisingEdge(dut.clk)
    bench.read_ready = 0.9
    while True:
        await ReadOnly()
        if int(dut.m_rd_valid.value) and int(dut.m_rd_ready.value):
            break
        await RisingEdge(dut.clk)
    assert read_request(dut) == held, f"{read_request(dut)} was taken in place of the held read"
    cocotb.log.info(f"held read taken at cycle {bench.cycle}")

    # Let the other context finish and the victim go idle
    await drain_after_kill(bench, 2, other, expected_other)
    bench.kill = 0
    dut.ctx_kill.value = 0
    checker_clean(dut)
