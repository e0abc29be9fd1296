"""Edge unit tests: fetch, checks, shard windows and edge order"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from edgeorder import FIELDS, column_terms, expected_stream, put
from edgeorder import window_height as buffer_window_height

NCTX = 8
GRAN_W = 42
WIN_GRAPH = 0
AGG_SUM, AGG_SUM_COEF, AGG_MEAN = 0, 1, 2
FAULT_ROW_RANGE, FAULT_ROW_ORDER, FAULT_SLICE = 0x08, 0x09, 0x0A
WATCHDOG = 400_000
LANES = 4
CREDITS = 128
# Sizes of the build, given as plusargs by the reduced bench
CAP = int(cocotb.plusargs.get("cap", 4096))
COLUMNS = int(cocotb.plusargs.get("columns", 1024))
SLOTS = int(cocotb.plusargs.get("slots", 8))
BUFFER_SLOTS = int(cocotb.plusargs.get("buffer_slots", 4096))
# Rates stated in the unit document
DENSE_CYCLES_PER_TERM = 0.5
DENSE_START_CYCLES = 12
PORT_BEATS_PER_CYCLE = 2
SPARSE_STREAM_CYCLES = 4096 // LANES + 4096 // (LANES * 10)


def window_height(flen_in, bf16):
    return buffer_window_height(flen_in, bf16, BUFFER_SLOTS)


def graph_base(ctx):
    return 0x4000 + ctx * 0x1000


class Graph:
    """CSC arrays laid out in one graph window"""

    def __init__(self, nv, columns, coefs=None, selfcoefs=None):
        self.nv = nv
        self.columns = columns
        self.colptr = [0]
        self.rowidx = []
        for column in columns:
            self.rowidx.extend(column)
            self.colptr.append(len(self.rowidx))
        self.coef = coefs if coefs is not None else [(e * 37 + 11) & 0xFFFF for e in range(len(self.rowidx))]
        self.selfcoef = selfcoefs if selfcoefs is not None else [(v * 53 + 7) & 0xFFFF for v in range(nv)]
        self.memory = bytearray()
        self.colptr_off = self.place([(p, 4) for p in self.colptr], 4)
        self.rowidx_off = self.place([(r, 4) for r in self.rowidx], 4)
        self.coef_off = self.place([(c, 2) for c in self.coef], 4)
        self.selfcoef_off = self.place([(c, 2) for c in self.selfcoef], 2)

    def place(self, elements, align):
        # Leave a random gap so arrays start anywhere within a beat
        pad = random.randrange(0, 64, align) + 64
        self.memory.extend(bytes(pad))
        offset = len(self.memory)
        for value, size in elements:
            self.memory.extend(value.to_bytes(size, "little"))
        self.memory.extend(bytes(256))
        return offset

    def beat(self, offset):
        data = self.memory[offset:offset + 64]
        data = data + bytes(64 - len(data))
        return int.from_bytes(data, "little")


FAR_FIRST_EDGE = 1 << 30
PAGE = 1 << 12


class Shifted:
    """Values of a list read at indices from a base"""

    def __init__(self, values, base):
        self.values = values
        self.base = base

    def __getitem__(self, index):
        assert index >= self.base, f"index {index} below the base {self.base}"
        return self.values[index - self.base]

    def __len__(self):
        return len(self.values)


class FarGraph(Graph):
    """CSC arrays past 4 GB: colptr from 0xFFFFFFC0 and edge numbers from 2^30"""

    def __init__(self, nv, columns):
        super().__init__(nv, columns)
        self.colptr = [FAR_FIRST_EDGE + p for p in self.colptr]
        self.rowidx = Shifted(self.rowidx, FAR_FIRST_EDGE)
        self.coef = Shifted(self.coef, FAR_FIRST_EDGE)
        self.pages = {}
        self.colptr_off = 0xFFFFFFC0
        self.rowidx_off = 0x1000
        self.coef_off = 0x8001_0000
        self.selfcoef_off = 0xFFFF_0002
        self.store(self.colptr_off, [(p, 4) for p in self.colptr])
        self.store(self.rowidx_off + 4 * FAR_FIRST_EDGE, [(r, 4) for r in self.rowidx.values])
        self.store(self.coef_off + 2 * FAR_FIRST_EDGE, [(c, 2) for c in self.coef.values])
        self.store(self.selfcoef_off, [(c, 2) for c in self.selfcoef])

    def store(self, offset, elements):
        for value, size in elements:
            for byte in value.to_bytes(size, "little"):
                page, at = divmod(offset, PAGE)
                self.pages.setdefault(page, bytearray(PAGE))[at] = byte
                offset += 1

    def beat(self, offset):
        page, at = divmod(offset, PAGE)
        data = self.pages.get(page, bytes(PAGE))[at:at + 64]
        return int.from_bytes(data, "little")


def make_info(graph, ctx, agg, self_loop, flen_in, first_v, num_v, first_e, num_e,
              iv_base, hub=0, hub_first=0, hub_last=0, self_weight=0x4000, bf16=0, samples=0,
              iv_first=1):
    info = 0
    info = put(info, "WUI_IV_FIRST", iv_first)
    if samples:
        info = put(info, "D_SAMPLED", 1)
        info = put(info, "D_SAMPLES", samples)
    info = put(info, "D_AGG", agg)
    info = put(info, "D_FMT", bf16)
    info = put(info, "D_SELF", self_loop)
    info = put(info, "D_NV", graph.nv)
    info = put(info, "D_FLEN_IN", flen_in)
    info = put(info, "D_FLEN_OUT", 16)
    info = put(info, "D_SELF_WEIGHT", self_weight)
    info = put(info, "D_COLPTR", graph.colptr_off)
    info = put(info, "D_ROWIDX", graph.rowidx_off)
    info = put(info, "D_COEF", graph.coef_off)
    info = put(info, "D_SELFCOEF", graph.selfcoef_off)
    info = put(info, "WUI_CTX", ctx)
    info = put(info, "WUI_FIRST_VERTEX", first_v)
    info = put(info, "WUI_NUM_VERTEX", num_v)
    info = put(info, "WUI_END_VERTEX", first_v + num_v)
    info = put(info, "WUI_IV_BASE", iv_base)
    info = put(info, "WUI_FIRST_EDGE", first_e)
    info = put(info, "WUI_NUM_EDGE", num_e)
    info = put(info, "WUI_HUB", hub)
    info = put(info, "WUI_HUB_FIRST", hub_first)
    info = put(info, "WUI_HUB_LAST", hub_last)
    return info


def plan(graph, cap, self_loop):
    """Work units of whole vertices, hubs cut into pieces of cap - 1 edges"""
    units = []
    v = 0
    while v < graph.nv:
        degree = len(graph.columns[v])
        if degree + self_loop > cap:
            first = graph.colptr[v]
            pieces = -(-degree // (cap - 1))
            for piece in range(pieces):
                start = first + piece * (cap - 1)
                count = min(cap - 1, graph.colptr[v + 1] - start)
                units.append(dict(first_v=v, num_v=1, first_e=start, num_e=count, hub=1,
                                  hub_first=int(piece == 0), hub_last=int(piece == pieces - 1)))
            v += 1
            continue
        start_v = v
        terms = 0
        while v < graph.nv and v - start_v < COLUMNS:
            more = len(graph.columns[v]) + self_loop
            if more + self_loop > cap or terms + more > cap:
                break
            terms += more
            v += 1
        units.append(dict(first_v=start_v, num_v=v - start_v, first_e=graph.colptr[start_v],
                          num_e=graph.colptr[v] - graph.colptr[start_v], hub=0, hub_first=0, hub_last=0))
    return units


def expected_unit(graph, unit, agg, self_loop, height, iv_base, self_weight, hub_state):
    columns = []
    for col in range(unit["num_v"]):
        v = unit["first_v"] + col
        lo = max(graph.colptr[v], unit["first_e"])
        hi = min(graph.colptr[v + 1], unit["first_e"] + unit["num_e"])
        edges = [(e, graph.rowidx[e]) for e in range(lo, hi)]
        with_self = bool(self_loop)
        if unit["hub"]:
            if unit["hub_first"]:
                hub_state["done"] = False
            last_row = edges[-1][1] if edges else None
            with_self = bool(self_loop) and not hub_state["done"] and (
                unit["hub_last"] or last_row is None or v <= last_row)
            hub_state["done"] = hub_state["done"] or with_self
        columns.append(column_terms(edges, v, with_self))
    items, rows = expected_stream(columns, height, unit["first_v"] - iv_base)
    for item in items:
        if item["self"]:
            item["coef"] = graph.selfcoef[item["index"]] if agg == AGG_SUM_COEF else (
                self_weight if agg == AGG_SUM else 0)
        else:
            item["coef"] = graph.coef[item["index"]] if agg == AGG_SUM_COEF else 0
    return items, rows


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.graphs = {}
        self.pending = []
        self.rows = []
        self.edges = []
        self.faults = []
        self.cycle = 0
        self.requests = 0
        self.ready_rate = 0.8
        self.rd_ready_rate = 0.9
        self.latency = (20, 60)
        self.kill = 0
        self.error_ctx = None
        self.transfers = []
        self.row_transfers = 0
        self.row_cycles = []
        self.rows_done = []
        # Optional sinks that decide ready from the streams seen so far
        self.row_gate = None
        self.edge_gate = None
        self.rd_gate = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        base = 0
        for ctx in range(NCTX):
            for win in range(4):
                base |= (graph_base(ctx) + win * 0x100000) << ((ctx * 4 + win) * GRAN_W)
        dut.cfg_win_base.value = base
        dut.ctx_kill.value = 0
        dut.s_wu_valid.value = 0
        dut.s_wu_info.value = 0
        dut.m_rd_ready.value = 0
        dut.m_row_ready.value = 0
        dut.m_edge_ready.value = 0
        for port in (0, 1):
            getattr(dut, f"s_rsp{port}_valid").value = 0
            getattr(dut, f"s_rsp{port}_err").value = 0
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    async def run(self):
        """Memory, sinks and fault monitor, one pass per cycle"""
        dut = self.dut
        self.ports = [[], []]
        while True:
            await RisingEdge(dut.clk)
            ports = self.ports
            self.cycle += 1
            assert self.cycle < WATCHDOG, "cycle watchdog expired"
            # Drive this cycle's inputs
            for port in (0, 1):
                queue = ports[port]
                pick = None
                for index, entry in enumerate(queue):
                    if entry[0] <= self.cycle:
                        # Beats of one read stay in order
                        if entry[3] == 1 and any(e[2] == entry[2] and e[3] == 0 and e[1] == entry[1]
                                                 for e in queue[:index]):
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
                getattr(dut, prefix + "valid").value = 1
                getattr(dut, prefix + "ctx").value = ctx
                getattr(dut, prefix + "tag").value = tag
                getattr(dut, prefix + "beat").value = beat
                getattr(dut, prefix + "err").value = int(ctx == self.error_ctx)
                getattr(dut, prefix + "data").value = self.graphs[ctx].beat(offset)
            rd_ready = self.rng.random() < self.rd_ready_rate
            if self.rd_gate is not None:
                rd_ready = rd_ready and self.rd_gate(self)
            dut.m_rd_ready.value = int(rd_ready)
            row_ready = self.rng.random() < self.ready_rate
            edge_ready = self.rng.random() < self.ready_rate
            if self.row_gate is not None:
                row_ready = row_ready and self.row_gate(self)
            if self.edge_gate is not None:
                edge_ready = edge_ready and self.edge_gate(self)
            dut.m_row_ready.value = int(row_ready)
            dut.m_edge_ready.value = int(edge_ready)
            await ReadOnly()
            if dut.m_rd_valid.value and dut.m_rd_ready.value:
                ctx = int(dut.m_rd_ctx.value)
                offset = int(dut.m_rd_offset.value)
                two = int(dut.m_rd_two.value)
                tag = int(dut.m_rd_tag.value)
                assert int(dut.m_rd_win.value) == WIN_GRAPH
                assert offset % 64 == 0 and (not two or offset % 128 == 0), "misaligned read"
                self.requests += 1
                due = self.cycle + self.rng.randint(*self.latency)
                port = self.rng.randrange(2)
                for beat in range(2 if two else 1):
                    ports[port].append((due + beat, ctx, tag, beat, offset + 64 * beat))
            if dut.m_row_valid.value and dut.m_row_ready.value:
                self.take_rows()
            if dut.m_edge_valid.value and dut.m_edge_ready.value:
                self.take_transfer()
            if dut.m_rows_valid.value:
                self.rows_done.append((self.cycle, int(dut.m_rows_info.value)))
            if dut.fault_valid.value:
                self.faults.append((int(dut.fault_ctx.value), int(dut.fault_code.value),
                                    int(dut.fault_addr.value)))

    def take_rows(self):
        """Split a row transfer into its rows and check the transfer rules"""
        dut = self.dut
        count = int(dut.m_row_count.value)
        packed = int(dut.m_row_index.value)
        last = int(dut.m_row_win_last.value)
        info = int(dut.m_row_info.value)
        assert 1 <= count <= LANES, f"row transfer of {count} rows"
        rows = [(packed >> (lane * 24)) & 0xFFFFFF for lane in range(count)]
        assert all(a < b for a, b in zip(rows, rows[1:])), f"rows of a transfer not ascending: {rows}"
        self.row_transfers += 1
        self.row_cycles.append(self.cycle)
        for lane, row in enumerate(rows):
            self.rows.append((row, last if lane == count - 1 else 0, info, self.row_transfers))

    def take_transfer(self):
        """Split a transfer into its edges and check the transfer rules"""
        dut = self.dut
        marker = int(dut.m_edge_marker.value)
        count = int(dut.m_edge_count.value)
        info = int(dut.m_edge_info.value)
        win_last = bool(dut.m_edge_win_last.value)
        self.transfers.append((self.cycle, count, marker, win_last))
        drop = int(dut.m_edge_drop.value)
        windows = int(dut.m_edge_windows.value)
        assert marker or (not drop and windows == 0), "window count on a transfer of edges"
        if marker:
            assert count == 0, f"marker with count {count}"
            assert drop or windows == 0, "window count on a marker that was not dropped"
            self.edges.append(dict(marker=1, info=info, rows_seen=len(self.rows), drop=drop, windows=windows))
            return
        assert 1 <= count <= LANES, f"transfer of {count} edges"
        fields = {}
        for name, width in (("src", 24), ("dst", 10), ("coef", 16), ("self", 1), ("run_first", 1),
                            ("run_last", 1), ("dst_first", 1), ("dst_last", 1)):
            packed = int(getattr(dut, "m_edge_" + name).value)
            fields[name] = [(packed >> (lane * width)) & ((1 << width) - 1) for lane in range(LANES)]
        for lane in range(count):
            self.edges.append(dict(
                marker=0, src=fields["src"][lane], dst=fields["dst"][lane], coef=fields["coef"][lane],
                self=bool(fields["self"][lane]), run_first=bool(fields["run_first"][lane]),
                run_last=bool(fields["run_last"][lane]), dst_first=bool(fields["dst_first"][lane]),
                dst_last=bool(fields["dst_last"][lane]), win_last=win_last and lane == count - 1,
                info=info, rows_seen=len(self.rows)))

    async def send(self, info):
        dut = self.dut
        dut.s_wu_valid.value = 1
        dut.s_wu_info.value = info
        while True:
            await ReadOnly()
            taken = bool(dut.s_wu_ready.value)
            await RisingEdge(dut.clk)
            if taken:
                break
        dut.s_wu_valid.value = 0

    async def wait_markers(self, count, limit=20_000):
        start = self.cycle
        while sum(item["marker"] for item in self.edges) < count:
            await RisingEdge(self.dut.clk)
            if self.cycle - start >= limit:
                dut = self.dut
                cocotb.log.error(f"stuck: {self.requests} reads, {len(self.edges)} edges, {len(self.rows)} rows,"
                                 f" scan state {int(dut.u_scan.state_reg.value)},"
                                 f" slots {[int(dut.slot_state_reg[i].value) for i in range(SLOTS)]},"
                                 f" credit {int(dut.credit_reg.value)}"
                                 f" issued {[int(dut.slot_issued_reg[i].value) for i in range(2)]}"
                                 f" written {[int(dut.slot_written_reg[i].value) for i in range(2)]}"
                                 f" pushed {[int(dut.slot_pushed_reg[i].value) for i in range(2)]}"
                                 f" all {[int(dut.slot_issued_all_reg[i].value) for i in range(2)]}"
                                 f" fetchq {int(dut.queue_fetch_reg.value)} wr {int(dut.queue_wr_reg.value)}"
                                 f" row space {int(dut.row_space.value)}"
                                 f" row pass state {int(dut.u_rows.state_reg.value)}"
                                 f" cur {int(dut.u_scan.u_run.cursor_reg.value)}"
                                 f" end {int(dut.u_scan.u_run.cursor_end_reg.value)}"
                                 f" col {int(dut.u_scan.u_run.col_reg.value)}")
            assert self.cycle - start < limit, "markers did not arrive"


def split_units(edges, rows):
    """Group the output streams by work unit"""
    units = []
    current = []
    for item in edges:
        if item["marker"]:
            units.append((current, item))
            current = []
        else:
            current.append(item)
    windows = []
    group = []
    transfer = None
    for row, last, info, number in rows:
        assert group or number != transfer, "a row transfer spans two windows"
        transfer = number
        group.append((row, info))
        if last:
            windows.append(group)
            group = []
    assert not group, "rows after the last window end"
    return units, windows


def field(info, name):
    high, low = FIELDS[name]
    return info >> low & ((1 << (high - low + 1)) - 1)


def row_pass_unit(info):
    """A work unit whose rows come from the row pass: one window, rows below the window height"""
    height = window_height(field(info, "D_FLEN_IN"), field(info, "D_FMT"))
    return (not field(info, "WUI_HUB") and not field(info, "D_SAMPLED")
            and field(info, "D_NV") <= height)


def claimed_windows(expected):
    """Rows each window sends, and rows it may use without sending them.

    A row-pass unit sends the distinct rows of its single window that no earlier unit of its
    interval sent, and always its first row in storage order (its first real edge, or its
    first self edge when it has none). Claims are kept per aggregation-buffer half and cleared
    by a unit that opens an interval.
    """
    claims = {0: set(), 1: set()}
    result = []
    for info, items, rows in expected:
        half = field(info, "WUI_HALF")
        if field(info, "WUI_IV_FIRST"):
            claims[half] = set()
        if not row_pass_unit(info) or not rows:
            result.append([(window, set()) for window in rows])
            continue
        assert len(rows) == 1, "a row-pass unit has one window"
        sources = set(rows[0])
        real = [item for item in items if not item["self"]]
        first = min(real, key=lambda item: item["index"])["src"] if real else items[0]["src"]
        sent = sorted((sources - claims[half]) | {first})
        result.append([(sent, set(claims[half]))])
        claims[half] |= sources
    return result


def check_units(bench, expected):
    units, row_windows = split_units(bench.edges, bench.rows)
    claimed = claimed_windows(expected)
    assert len(units) == len(expected), f"{len(units)} markers, {len(expected)} work units"
    window_index = 0
    for number, ((got, marker), (info, items, rows)) in enumerate(zip(units, expected)):
        assert marker["info"] == info, f"unit {number}: marker info differs"
        assert len(got) == len(items), f"unit {number}: {len(got)} edges, expected {len(items)}"
        for position, (have, want) in enumerate(zip(got, items)):
            for key in ("src", "dst", "coef", "self", "run_first", "run_last", "dst_first",
                        "dst_last", "win_last"):
                assert have[key] == want[key], (
                    f"unit {number} edge {position}: {key} is {have[key]}, expected {want[key]}"
                    f" (src {want['src']} dst {want['dst']})")
            assert have["info"] == info
        for window_rows, _ in claimed[number]:
            got_rows = row_windows[window_index]
            window_index += 1
            assert sorted(r for r, _ in got_rows) == sorted(window_rows), (
                f"unit {number}: window rows differ")
            assert all(i == info for _, i in got_rows)
            assert len(got_rows) == len(window_rows), "a row repeats within a window"
    assert window_index == len(row_windows), "extra row windows"
    # Every edge leaves after the last row of its window, and reads a row of its window or one
    # that an earlier unit of its interval sent
    resident = [before for windows in claimed for _, before in windows]
    windows_done = 0
    rows_done = 0
    sources = set()
    for item in bench.edges:
        if item["marker"]:
            continue
        window_rows = row_windows[windows_done]
        assert item["rows_seen"] >= rows_done + len(window_rows), "edge before its window's rows"
        sources.add(item["src"])
        if item["win_last"]:
            sent = {r for r, _ in window_rows}
            assert sent <= sources <= sent | resident[windows_done], (
                f"window {windows_done}: rows are not the distinct sources of its edges")
            sources = set()
            rows_done += len(window_rows)
            windows_done += 1


async def run_layer(bench, graph, ctx, agg, self_loop, flen_in, cap, units=None, bf16=0):
    bench.graphs[ctx] = graph
    height = window_height(flen_in, bf16)
    units = units if units is not None else plan(graph, cap, self_loop)
    hub_state = {"done": False}
    expected = []
    start = len([e for e in bench.edges if e["marker"]])
    for unit in units:
        iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
        info = make_info(graph, ctx, agg, self_loop, flen_in, unit["first_v"], unit["num_v"],
                         unit["first_e"], unit["num_e"], iv_base, unit["hub"], unit["hub_first"],
                         unit["hub_last"], bf16=bf16)
        items, rows = expected_unit(graph, unit, agg, self_loop, height, iv_base, 0x4000, hub_state)
        expected.append((info, items, rows))
    cocotb.log.info(f"ctx {ctx}: {len(units)} work units, {sum(len(i) for _, i, _ in expected)} terms, "
                    f"window height {height}")
    for info, _, _ in expected:
        await bench.send(info)
    await bench.wait_markers(start + len(expected), limit=200_000)
    return expected


def random_graph(rng, nv, degree, spread, hubs=()):
    columns = []
    for v in range(nv):
        count = rng.randint(0, 2 * degree)
        if v in hubs:
            count = hubs[v]
        rows = sorted(rng.randrange(0, spread) for _ in range(count))
        columns.append(rows)
    return Graph(nv, columns)


def checker_clean(dut):
    failures = int(dut.u_edge_checker.failures.value)
    cocotb.log.info(f"checker failures: {failures}")
    assert failures == 0, f"{failures} checker failures"


async def fresh(dut, seed):
    bench = Bench(dut, seed)
    random.seed(seed)
    await bench.start()
    return bench


@cocotb.test()
async def test_sliding_windows(dut):
    """Clustered rows, so windows slide over empty rows and shrink"""
    bench = await fresh(dut, 1)
    rng = random.Random(1)
    nv = 6000
    columns = []
    for v in range(64):
        rows = sorted(rng.choice([rng.randrange(0, 40), rng.randrange(3000, 3050),
                                  rng.randrange(5900, 6000)]) for _ in range(rng.randint(0, 12)))
        columns.append(rows)
    columns += [[] for _ in range(nv - 64)]
    graph = Graph(nv, columns)
    units = [dict(first_v=0, num_v=64, first_e=0, num_e=graph.colptr[64], hub=0, hub_first=0, hub_last=0)]
    for flen in (128, 500, 1024):
        await run_layer(bench, graph, 1, AGG_SUM_COEF, 1, flen, 4096, units)
    cocotb.log.info(f"{len(bench.edges)} edge items, {len(bench.rows)} rows")
    await check_all(bench, graph, [(units, 128), (units, 500), (units, 1024)], 1, AGG_SUM_COEF, 1)


async def check_all(bench, graph, runs, ctx, agg, self_loop):
    expected = []
    for units, flen in runs:
        hub_state = {"done": False}
        for unit in units:
            iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
            info = make_info(graph, ctx, agg, self_loop, flen, unit["first_v"], unit["num_v"],
                             unit["first_e"], unit["num_e"], iv_base, unit["hub"], unit["hub_first"],
                             unit["hub_last"])
            items, rows = expected_unit(graph, unit, agg, self_loop, window_height(flen, 0), iv_base,
                                        0x4000, hub_state)
            expected.append((info, items, rows))
    check_units(bench, expected)
    assert not bench.faults, f"unexpected faults {bench.faults}"
    checker_clean(bench.dut)

@cocotb.test()
async def test_gcn_layer(dut):
    """Whole INT8 SUM_COEF layer with self loops, random graph, flen 128 and 500"""
    bench = await fresh(dut, 2)
    rng = random.Random(2)
    graph = random_graph(rng, 1500, 4, 1500)
    runs = []
    for flen in (128, 500):
        units = plan(graph, 512, 1)
        runs.append((units, flen))
        await run_layer(bench, graph, 3, AGG_SUM_COEF, 1, flen, 512, units)
    cocotb.log.info(f"{len(bench.edges)} edge items, {len(bench.rows)} rows, {bench.requests} reads")
    await check_all(bench, graph, runs, 3, AGG_SUM_COEF, 1)
    checker_clean(dut)

@cocotb.test()
async def test_empty_and_dedup(dut):
    """Vertices without edges, a shard with no edges, and rows shared by many columns"""
    bench = await fresh(dut, 3)
    nv = 300
    columns = [[] for _ in range(nv)]
    for v in range(100, 140):
        columns[v] = sorted([5, 5, 17, 200, 201, v])
    graph = Graph(nv, columns)
    units = [
        dict(first_v=0, num_v=50, first_e=0, num_e=0, hub=0, hub_first=0, hub_last=0),
        dict(first_v=100, num_v=40, first_e=graph.colptr[100], num_e=graph.colptr[140] - graph.colptr[100],
             hub=0, hub_first=0, hub_last=0),
    ]
    await run_layer(bench, graph, 0, AGG_SUM, 0, 64, 4096, units)
    await run_layer(bench, graph, 0, AGG_MEAN, 1, 64, 4096, units)
    bench_expected = []
    for agg, self_loop in ((AGG_SUM, 0), (AGG_MEAN, 1)):
        for unit in units:
            iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
            info = make_info(graph, 0, agg, self_loop, 64, unit["first_v"], unit["num_v"], unit["first_e"],
                             unit["num_e"], iv_base)
            items, rows = expected_unit(graph, unit, agg, self_loop, window_height(64, 0), iv_base, 0x4000,
                                        {"done": False})
            bench_expected.append((info, items, rows))
    assert len(bench_expected[0][1]) == 0, "the empty shard expects no edges"
    check_units(bench, bench_expected)
    assert not bench.faults
    checker_clean(dut)

@cocotb.test()
async def test_hub_pieces(dut):
    """A hub whose edges span several work units, self edge in the piece that reaches its row"""
    bench = await fresh(dut, 4)
    rng = random.Random(4)
    nv = 3000
    columns = [sorted(rng.randrange(0, nv) for _ in range(rng.randint(0, 3))) for _ in range(nv)]
    columns[40] = sorted(rng.randrange(0, nv) for _ in range(700))
    columns[41] = sorted([41] * 5 + [rng.randrange(0, nv) for _ in range(600)])
    columns[42] = sorted(rng.randrange(0, 30) for _ in range(400))
    graph = Graph(nv, columns)
    units = plan(graph, 256, 1)
    await run_layer(bench, graph, 5, AGG_SUM_COEF, 1, 200, 256, units)
    cocotb.log.info(f"{sum(u['hub'] for u in units)} hub pieces")
    await check_all(bench, graph, [(units, 200)], 5, AGG_SUM_COEF, 1)


async def expect_fault(bench, graph, ctx, info, code, element_offset):
    dut = bench.dut
    bench.graphs[ctx] = graph
    markers = sum(item["marker"] for item in bench.edges)
    await bench.send(info)
    start = bench.cycle
    while not bench.faults:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 20_000, "no fault reported"
    fault = bench.faults.pop(0)
    want = (ctx, code, graph_base(ctx) * 64 + element_offset)
    assert fault == want, f"fault {fault}, expected {want}"
    # Kill the context and wait for the unit to drop the work unit
    await Timer(1, unit="ps")
    dut.ctx_kill.value = 1 << ctx
    await bench.wait_markers(markers + 1)
    for _ in range(20):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert (int(dut.idle.value) >> ctx) & 1, "context not idle after the kill"
    await Timer(1, unit="ps")
    dut.ctx_kill.value = 0
    assert not bench.faults, f"extra faults {bench.faults}"
    checker_clean(dut)

@cocotb.test()
async def test_faults(dut):
    """ROW_RANGE, ROW_ORDER and SLICE report the offending element and never hang"""
    bench = await fresh(dut, 5)
    nv = 200
    columns = [[v % 50, (v * 3) % 199] if v % 2 else [] for v in range(nv)]
    columns = [sorted(c) for c in columns]
    columns[20] = [3, 250, 7]
    graph = Graph(nv, columns)
    info = make_info(graph, 2, AGG_SUM, 0, 64, 10, 20, graph.colptr[10], graph.colptr[30] - graph.colptr[10], 0)
    await expect_fault(bench, graph, 2, info, FAULT_ROW_RANGE, graph.rowidx_off + 4 * (graph.colptr[20] + 1))
    columns[20] = [3, 9, 7]
    graph = Graph(nv, columns)
    info = make_info(graph, 2, AGG_SUM, 0, 64, 10, 20, graph.colptr[10], graph.colptr[30] - graph.colptr[10], 0)
    await expect_fault(bench, graph, 2, info, FAULT_ROW_ORDER, graph.rowidx_off + 4 * (graph.colptr[20] + 2))
    info = make_info(graph, 6, AGG_SUM, 0, 64, 10, 20, graph.colptr[10] + 1,
                     graph.colptr[30] - graph.colptr[10] - 1, 0)
    await expect_fault(bench, graph, 6, info, FAULT_SLICE, graph.colptr_off + 4 * 10)
    info = make_info(graph, 6, AGG_SUM, 0, 64, 10, 20, graph.colptr[10], graph.colptr[30] - graph.colptr[10] - 1, 0)
    await expect_fault(bench, graph, 6, info, FAULT_SLICE, graph.colptr_off + 4 * 30)
    # A later work unit of another context still runs
    columns[20] = [3, 7, 9]
    graph = Graph(nv, columns)
    bench.edges.clear()
    bench.rows.clear()
    units = plan(graph, CAP, 1)
    await run_layer(bench, graph, 1, AGG_SUM, 1, 64, CAP, units)
    await check_all(bench, graph, [(units, 64)], 1, AGG_SUM, 1)
    checker_clean(dut)



@cocotb.test()
async def test_offsets_past_4g(dut):
    """Colptr from 0xFFFFFFC0 and edges numbered from 2^30 are read past 4 GB, and faults report it"""
    bench = await fresh(dut, 31)
    rng = random.Random(31)
    columns = random_graph(rng, 300, 4, 300).columns
    graph = FarGraph(300, columns)
    cocotb.log.info(f"colptr at {graph.colptr_off:#x}, rowidx of edge 2^30 at "
                    f"{graph.rowidx_off + 4 * FAR_FIRST_EDGE:#x}, coef at {graph.coef_off + 2 * FAR_FIRST_EDGE:#x}")
    units = plan(graph, 512, 1)
    await run_layer(bench, graph, 3, AGG_SUM_COEF, 1, 128, 512, units)
    await check_all(bench, graph, [(units, 128)], 3, AGG_SUM_COEF, 1)

    columns = [list(column) for column in columns]
    columns[20] = [3, 400, 7]
    graph = FarGraph(300, columns)
    info = make_info(graph, 2, AGG_SUM, 0, 64, 10, 20, graph.colptr[10], graph.colptr[30] - graph.colptr[10], 0)
    await expect_fault(bench, graph, 2, info, FAULT_ROW_RANGE, graph.rowidx_off + 4 * (graph.colptr[20] + 1))
    checker_clean(dut)


def window_spans(transfers):
    """Terms, transfers and cycle span of every window on the edge port"""
    spans = []
    first = None
    terms = 0
    moves = 0
    for cycle, count, marker, win_last in transfers:
        if marker:
            continue
        if first is None:
            first = cycle
        terms += count
        moves += 1
        if win_last:
            spans.append((terms, moves, cycle - first + 1))
            first = None
            terms = 0
            moves = 0
    return spans


SCAN_STATES = {17: "single pass", 0: "idle", 1: "hub", 2: "hub", 3: "column pass", 4: "window", 5: "runs", 6: "runs", 7: "window",
               8: "marker", 9: "fault", 10: "abort", 11: "window", 12: "window", 13: "window", 14: "window",
               15: "sample sort", 16: "window"}


async def count_scan_states(dut, counts):
    """Cycles the scan spends in each group of states, for the report"""
    while True:
        await RisingEdge(dut.clk)
        name = SCAN_STATES.get(int(dut.u_scan.state_reg.value), "other")
        counts[name] = counts.get(name, 0) + 1


def marker_cycles(transfers):
    return [cycle for cycle, _, marker, _ in transfers if marker]


@cocotb.test()
async def test_window_rate(dut):
    """Dense layer of 2,048 vertices of in-degree 8, INT8 flen 128: four terms per cycle inside every window,
    with and without backpressure on both output streams"""
    bench = await fresh(dut, 11)
    bench.latency = (170, 170)
    bench.rd_ready_rate = 1.0
    rng = random.Random(11)
    graph = random_graph(rng, 2048, 8, 2048)
    runs = []
    for ready in (1.0, 0.8):
        bench.ready_rate = ready
        bench.transfers.clear()
        units = plan(graph, 4096, 1)
        runs.append((units, 128))
        start = bench.cycle
        row_start = bench.row_transfers
        states = {}
        counter = cocotb.start_soon(count_scan_states(dut, states))
        expected = await run_layer(bench, graph, 6, AGG_SUM_COEF, 1, 128, 4096, units)
        counter.cancel()
        cocotb.log.info(f"scan cycles by state: {states}")
        terms = sum(len(items) for _, items, _ in expected)
        rows = sum(len(r) for _, _, window_rows in expected for r in window_rows)
        cycles = bench.cycle - start
        markers = marker_cycles(bench.transfers)
        steady = (markers[-1] - markers[0]) / sum(len(items) for _, items, _ in expected[1:])
        spans = window_spans(bench.transfers)
        inside = sum(t for t, _, _ in spans) / sum(c for _, _, c in spans)
        cocotb.log.info(f"ready {ready}: {terms} terms, {rows} window rows, {len(units)} work units in {cycles} cycles;"
                        f" {inside:.2f} terms per cycle inside windows, {steady:.2f} cycles per term"
                        f" between the first and last marker, {rows / (bench.row_transfers - row_start):.2f}"
                        f" rows per row transfer")
        if ready == 1.0:
            for window_terms, moves, span in spans:
                assert moves == -(-window_terms // LANES), f"window of {window_terms} terms in {moves} transfers"
                assert span == moves, f"window of {window_terms} terms took {span} cycles"
            assert steady <= DENSE_CYCLES_PER_TERM, f"{steady:.2f} cycles per term, limit {DENSE_CYCLES_PER_TERM}"
            # Every row transfer but the last of a window carries four rows
            window_rows = 0
            window_transfers = set()
            for _, last, _, number in (r for r in bench.rows if r[3] > row_start):
                window_rows += 1
                window_transfers.add(number)
                if last:
                    assert len(window_transfers) == -(-window_rows // LANES), (
                        f"window of {window_rows} rows in {len(window_transfers)} row transfers")
                    window_rows = 0
                    window_transfers = set()
    await check_all(bench, graph, runs, 6, AGG_SUM_COEF, 1)
    checker_clean(dut)


@cocotb.test()
async def test_throughput(dut):
    """Cycles per term with ready sinks and a fixed 170-cycle memory, reported, not a target"""
    bench = await fresh(dut, 6)
    bench.ready_rate = 1.0
    bench.rd_ready_rate = 1.0
    bench.latency = (170, 170)
    rng = random.Random(6)
    graph = random_graph(rng, 2048, 4, 2048)
    runs = []
    for flen in (128, 500):
        units = plan(graph, 4096, 1)
        runs.append((units, flen))
        start = bench.cycle
        expected = await run_layer(bench, graph, 2, AGG_SUM_COEF, 1, flen, 4096, units)
        terms = sum(len(items) for _, items, _ in expected)
        cycles = bench.cycle - start
        cocotb.log.info(f"flen {flen}: {terms} terms in {cycles} cycles, {cycles / terms:.2f} cycles per term")
    await check_all(bench, graph, runs, 2, AGG_SUM_COEF, 1)
    checker_clean(dut)


async def sparse_wide_layer(dut, states=None):
    """One work unit of 1,024 columns of degree 4 over 2^20 rows at BF16 flen_in 1,024, with ready sinks"""
    bench = await fresh(dut, 7)
    bench.ready_rate = 1.0
    bench.rd_ready_rate = 1.0
    bench.latency = (170, 170)
    rng = random.Random(7)
    nv = 1 << 20
    columns = [sorted(rng.randrange(0, nv) for _ in range(4)) for _ in range(1024)]
    graph = Graph(1024, columns)
    graph.nv = nv
    units = [dict(first_v=0, num_v=1024, first_e=0, num_e=4096, hub=0, hub_first=0, hub_last=0)]
    start = bench.cycle
    counter = cocotb.start_soon(count_scan_states(dut, states)) if states is not None else None
    expected = await run_layer(bench, graph, 4, AGG_SUM_COEF, 0, 1024, 4096, units, bf16=1)
    if counter is not None:
        counter.cancel()
    return bench, start, expected


@cocotb.test()
async def test_sparse_wide(dut):
    """1,024 columns of degree 4 over a wide row range, so nearly every term opens its own window"""
    states = {}
    bench, start, expected = await sparse_wide_layer(dut, states)
    cycles = bench.cycle - start
    windows = sum(len(rows) for _, _, rows in expected)
    cocotb.log.info(f"4096 terms in {windows} windows took {cycles} cycles, {cycles / 4096:.2f} cycles per term;"
                    f" scan cycles by state: {states}")
    check_units(bench, expected)
    checker_clean(dut)


@cocotb.test()
async def test_sparse_rate(dut):
    """The sparse work unit of test_sparse_wide streams its 4,096 terms at four per cycle after the first edge"""
    bench, start, expected = await sparse_wide_layer(dut)
    check_units(bench, expected)
    first_edge = next(cycle for cycle, _, marker, _ in bench.transfers if not marker)
    stream = marker_cycles(bench.transfers)[-1] - first_edge
    cocotb.log.info(f"first edge after {first_edge - start} cycles, then {stream} cycles to the marker,"
                    f" limit {SPARSE_STREAM_CYCLES}")
    assert stream <= SPARSE_STREAM_CYCLES, f"{stream} cycles from the first edge to the marker"


@cocotb.test()
async def test_sparse_windows(dut):
    """Sparse work units over a wide row range with self edges, hub pieces and empty shards"""
    bench = await fresh(dut, 12)
    bench.ready_rate = 0.9
    rng = random.Random(12)
    count = 600
    columns = [sorted(rng.randrange(0, 1 << 20) for _ in range(rng.choice((0, 0, 1, 2, 3))))
               for _ in range(count)]
    columns[77] = sorted(rng.randrange(0, 1 << 20) for _ in range(300))
    columns[78] = sorted([78, 78] + [rng.randrange(0, 1 << 20) for _ in range(200)])
    for v in range(200, 260):
        columns[v] = []
    graph = Graph(count, columns)
    with_self = plan(graph, 128, 1)
    without_self = plan(graph, 128, 0)
    empty = dict(first_v=200, num_v=60, first_e=graph.colptr[200], num_e=0, hub=0, hub_first=0, hub_last=0)
    without_self.insert(0, empty)
    graph.nv = 1 << 20
    expected = await run_layer(bench, graph, 4, AGG_SUM_COEF, 1, 1024, 128, with_self, bf16=1)
    expected += await run_layer(bench, graph, 4, AGG_SUM, 0, 500, 128, without_self)
    windows = sum(len(rows) for _, _, rows in expected)
    terms = sum(len(items) for _, items, _ in expected)
    self_terms = sum(item["self"] for _, items, _ in expected for item in items)
    pieces = sum(unit["hub"] for unit in with_self + without_self)
    cocotb.log.info(f"{terms} terms, {self_terms} self edges, {windows} windows, {pieces} hub pieces")
    assert pieces >= 4 and self_terms > 0 and not expected[len(with_self)][1], "the input lost a case it covers"
    check_units(bench, expected)
    assert not bench.faults, f"unexpected faults {bench.faults}"
    checker_clean(dut)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with reads and windows in flight, the memory reset with it, then a work unit in the first cycle"""
    bench = await fresh(dut, 8)
    rng = random.Random(8)
    graph = random_graph(rng, 1500, 4, 1500)
    bench.graphs[3] = graph
    units = plan(graph, 512, 1)
    sender = cocotb.start_soon(send_all(bench, graph, units))
    while len(bench.edges) < 200:
        await RisingEdge(dut.clk)
    sender.cancel()
    cocotb.log.info(f"reset after {len(bench.edges)} edge items and {bench.requests} reads")
    dut.rst_n.value = 0
    dut.s_wu_valid.value = 0
    await RisingEdge(dut.clk)
    bench.ports[0].clear()
    bench.ports[1].clear()
    for _ in range(3):
        await RisingEdge(dut.clk)
    bench.edges.clear()
    bench.rows.clear()
    bench.faults.clear()
    unit = units[len(units) // 2]
    iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
    info = make_info(graph, 3, AGG_SUM_COEF, 1, 128, unit["first_v"], unit["num_v"], unit["first_e"],
                     unit["num_e"], iv_base)
    dut.s_wu_valid.value = 1
    dut.s_wu_info.value = info
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.s_wu_ready.value) == 1, "work unit not taken in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_wu_valid.value = 0
    await bench.wait_markers(1)
    items, rows = expected_unit(graph, unit, AGG_SUM_COEF, 1, window_height(128, 0), iv_base, 0x4000,
                                {"done": False})
    check_units(bench, [(info, items, rows)])
    assert not bench.faults
    checker_clean(dut)


async def send_all(bench, graph, units):
    for unit in units:
        iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
        await bench.send(make_info(graph, 3, AGG_SUM_COEF, 1, 128, unit["first_v"], unit["num_v"],
                                   unit["first_e"], unit["num_e"], iv_base))


class SampledGraph(Graph):
    """A host-built sample index: samples slots per vertex, 0xFFFFFFFF for an empty slot"""

    def __init__(self, nv, slots, samples):
        self.nv = nv
        self.samples = samples
        self.slots = slots
        self.memory = bytearray()
        self.colptr_off = 0
        self.rowidx_off = 0
        self.selfcoef_off = 0
        flat = [row for vertex in slots for row in vertex]
        self.coef_off = self.place([(row, 4) for row in flat], 4)

    def columns_for(self, first_v, num_v, self_loop):
        columns = []
        for v in range(first_v, first_v + num_v):
            kept = sorted(((row, slot) for slot, row in enumerate(self.slots[v]) if row != 0xFFFF_FFFF))
            columns.append(column_terms([(slot, row) for row, slot in kept], v, bool(self_loop)))
        return columns


def sampled_plan(graph, cap, self_loop):
    units = []
    v = 0
    per_vertex = graph.samples + self_loop
    while v < graph.nv:
        count = max(1, min(COLUMNS, cap // per_vertex, graph.nv - v))
        units.append(dict(first_v=v, num_v=count, first_e=v * graph.samples, num_e=count * graph.samples))
        v += count
    return units


async def run_sampled(bench, graph, ctx, agg, self_loop, flen_in, cap):
    bench.graphs[ctx] = graph
    height = window_height(flen_in, 0)
    expected = []
    start = len([e for e in bench.edges if e["marker"]])
    for unit in sampled_plan(graph, cap, self_loop):
        iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
        info = make_info(graph, ctx, agg, self_loop, flen_in, unit["first_v"], unit["num_v"],
                         unit["first_e"], unit["num_e"], iv_base, samples=graph.samples)
        columns = graph.columns_for(unit["first_v"], unit["num_v"], self_loop)
        items, rows = expected_stream(columns, height, unit["first_v"] - iv_base)
        for item in items:
            item["coef"] = 0x4000 if (item["self"] and agg == AGG_SUM) else 0
        expected.append((info, items, rows))
    for info, _, _ in expected:
        await bench.send(info)
    await bench.wait_markers(start + len(expected))
    return expected


@cocotb.test()
async def test_sampled(dut):
    """Sampled layers: empty slots skipped, slots sorted by row, repeated rows once per slot"""
    bench = await fresh(dut, 9)
    rng = random.Random(9)
    nv = 300
    slots = [[rng.randrange(0, nv) if rng.random() > 0.25 else 0xFFFF_FFFF for _ in range(8)]
             for _ in range(nv)]
    slots[0] = [0xFFFF_FFFF] * 8
    graph = SampledGraph(nv, slots, 8)
    expected = await run_sampled(bench, graph, 2, AGG_MEAN, 1, 64, CAP)
    wide = [[rng.randrange(0, 40) if rng.random() > 0.1 else 0xFFFF_FFFF for _ in range(64)]
            for _ in range(200)]
    wide_graph = SampledGraph(200, wide, 64)
    expected += await run_sampled(bench, wide_graph, 5, AGG_SUM, 0, 500, min(700, CAP))
    cocotb.log.info(f"{len(expected)} sampled work units, {sum(len(i) for _, i, _ in expected)} terms")
    check_units(bench, expected)
    assert not bench.faults, f"unexpected faults {bench.faults}"
    # A filled slot at or above nv faults with its address
    slots[7][3] = nv + 5
    bad = SampledGraph(nv, slots, 8)
    info = make_info(bad, 6, AGG_MEAN, 1, 64, 0, 20, 0, 160, 0, samples=8)
    await expect_fault(bench, bad, 6, info, FAULT_ROW_RANGE, bad.coef_off + 4 * (7 * 8 + 3))
    checker_clean(dut)


def info_ctx(info):
    return (info >> FIELDS["WUI_CTX"][1]) & 7


@cocotb.test()
async def test_kill_in_flight(dut):
    """A kill with reads outstanding and an error response: the other context runs on and every credit returns"""
    bench = await fresh(dut, 10)
    bench.latency = (150, 250)
    rng = random.Random(10)
    graphs = {ctx: random_graph(rng, 800, 4, 800) for ctx in (1, 4, 6)}
    bench.graphs.update(graphs)
    plans = {ctx: plan(graphs[ctx], 512, 1) for ctx in (1, 4, 6)}
    expected = []
    infos = []
    for number in range(3):
        for ctx in (1, 4, 6):
            unit = plans[ctx][number]
            iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
            info = make_info(graphs[ctx], ctx, AGG_SUM_COEF, 1, 128, unit["first_v"], unit["num_v"],
                             unit["first_e"], unit["num_e"], iv_base)
            infos.append(info)
            if ctx == 4:
                items, rows = expected_unit(graphs[ctx], unit, AGG_SUM_COEF, 1, window_height(128, 0), iv_base,
                                            0x4000, {"done": False})
                expected.append((info, items, rows))
    # Every beat of context 6 comes back with an error, as the read tracker reports a bad response
    bench.error_ctx = 6
    sender = cocotb.start_soon(send_infos(bench, infos))
    for _ in range(100):
        await RisingEdge(dut.clk)
    await Timer(1, unit="ps")
    bench.kill = (1 << 1) | (1 << 6)
    dut.ctx_kill.value = bench.kill
    cocotb.log.info(f"contexts 1 and 6 killed with {bench.requests} reads issued")
    await sender
    start = bench.cycle
    while len([e for e in bench.edges if e["marker"] and info_ctx(e["info"]) == 4]) < 3:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 40_000, "context 4 stopped"
    for _ in range(300):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.idle.value) == 0xFF, f"idle {int(dut.idle.value):02x} after the kill"
    assert int(dut.credit_reg.value) == CREDITS, f"{int(dut.credit_reg.value)} of {CREDITS} read credits back"
    cocotb.log.info("every context idle and every credit back")
    kept_edges = [e for e in bench.edges if info_ctx(e["info"]) == 4]
    kept_rows = [r for r in bench.rows if info_ctx(r[2]) == 4]
    edges, rows = bench.edges, bench.rows
    bench.edges, bench.rows = kept_edges, kept_rows
    for item in bench.edges:
        item["rows_seen"] = len(bench.rows)
    check_units(bench, expected)
    bench.edges, bench.rows = edges, rows
    assert not bench.faults
    await Timer(1, unit="ps")
    bench.kill = 0
    bench.error_ctx = None
    dut.ctx_kill.value = 0
    # The reopened context runs a work unit cleanly
    bench.edges.clear()
    bench.rows.clear()
    unit = plans[1][0]
    iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
    info = make_info(graphs[1], 1, AGG_SUM_COEF, 1, 128, unit["first_v"], unit["num_v"], unit["first_e"],
                     unit["num_e"], iv_base)
    await bench.send(info)
    await bench.wait_markers(1)
    items, rows = expected_unit(graphs[1], unit, AGG_SUM_COEF, 1, window_height(128, 0), iv_base, 0x4000,
                                {"done": False})
    check_units(bench, [(info, items, rows)])
    checker_clean(dut)


@cocotb.test()
async def test_kill_read_waiting(dut):
    """A kill while a graph read waits for ready: the read stays until the kill, may go with it, and the
    other context runs on"""
    bench = await fresh(dut, 15)
    rng = random.Random(15)
    graphs = {ctx: random_graph(rng, 600, 4, 600) for ctx in (2, 5)}
    bench.graphs.update(graphs)
    plans = {ctx: plan(graphs[ctx], 512, 1) for ctx in (2, 5)}
    stalled = {"on": True}
    bench.rd_gate = lambda b: not stalled["on"]

    # Offer a read of context 5 and hold it without ready
    info = make_info(graphs[5], 5, AGG_SUM_COEF, 1, 128, plans[5][0]["first_v"], plans[5][0]["num_v"],
                     plans[5][0]["first_e"], plans[5][0]["num_e"], 0)
    await bench.send(info)
    offered = None
    for _ in range(200):
        await ReadOnly()
        if dut.m_rd_valid.value:
            offered = (int(dut.m_rd_ctx.value), int(dut.m_rd_offset.value), int(dut.m_rd_two.value),
                       int(dut.m_rd_tag.value))
            break
        await RisingEdge(dut.clk)
    assert offered is not None and offered[0] == 5, f"no read of context 5 offered: {offered}"
    cocotb.log.info(f"read of context 5 at offset {offered[1]:#x} waits for ready")

    # Check the read stays while it waits
    for _ in range(6):
        await RisingEdge(dut.clk)
        await ReadOnly()
        now = (int(dut.m_rd_ctx.value), int(dut.m_rd_offset.value), int(dut.m_rd_two.value),
               int(dut.m_rd_tag.value))
        assert dut.m_rd_valid.value and now == offered, f"waiting read changed to {now}"

    # Raise the kill while the read waits, and see it withdrawn
    await RisingEdge(dut.clk)
    await Timer(1, unit="ps")
    bench.kill = 1 << 5
    dut.ctx_kill.value = bench.kill
    withdrawn = None
    for cycle in range(4):
        await ReadOnly()
        if not dut.m_rd_valid.value or int(dut.m_rd_ctx.value) != 5:
            withdrawn = cycle
            break
        await RisingEdge(dut.clk)
    assert withdrawn is not None, "read of the killed context still offered four cycles after the kill"
    cocotb.log.info(f"read of context 5 withdrawn {withdrawn} cycles after its kill rose")
    requests = bench.requests
    for _ in range(20):
        await RisingEdge(dut.clk)
    stalled["on"] = False
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert bench.requests == requests, "a read was issued for the killed context"

    # Run a work unit of context 2 beside the killed one
    expected = unit_infos(graphs[2], 2, plans[2][:1], 128)
    await bench.send(expected[0][0])
    start = bench.cycle
    while not any(e["marker"] and info_ctx(e["info"]) == 2 for e in bench.edges):
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 20_000, "context 2 stopped"
    bench.edges = [e for e in bench.edges if info_ctx(e["info"]) == 2]
    bench.rows = [r for r in bench.rows if info_ctx(r[2]) == 2]
    for item in bench.edges:
        item["rows_seen"] = len(bench.rows)
    check_units(bench, expected)
    cocotb.log.info("context 2 ran its work unit after the kill")
    for _ in range(300):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.idle.value) == 0xFF, f"idle {int(dut.idle.value):02x} after the kill"
    assert int(dut.credit_reg.value) == CREDITS, f"{int(dut.credit_reg.value)} of {CREDITS} read credits back"
    checker_clean(dut)


async def send_infos(bench, infos):
    for info in infos:
        if (bench.kill >> info_ctx(info)) & 1:
            continue
        await bench.send(info)


def unit_infos(graph, ctx, units, flen_in, bf16=0, agg=AGG_SUM_COEF, self_loop=1, one_interval=False):
    """Infos and expected streams of a list of planned work units, each its own interval unless
    one_interval puts them all in the first unit's interval"""
    height = window_height(flen_in, bf16)
    hub_state = {"done": False}
    expected = []
    for number, unit in enumerate(units):
        iv_base = unit["first_v"] - min(unit["first_v"] % 512, 1024 - unit["num_v"])
        info = make_info(graph, ctx, agg, self_loop, flen_in, unit["first_v"], unit["num_v"], unit["first_e"],
                         unit["num_e"], iv_base, unit["hub"], unit["hub_first"], unit["hub_last"], bf16=bf16,
                         iv_first=int(number == 0 or not one_interval))
        items, rows = expected_unit(graph, unit, agg, self_loop, height, iv_base, 0x4000, hub_state)
        expected.append((info, items, rows))
    return expected


def row_windows_taken(bench):
    return sum(1 for _, last, _, _ in bench.rows if last)


def edge_windows_taken(bench):
    return sum(1 for _, _, marker, win_last in bench.transfers if win_last and not marker)


@cocotb.test()
async def test_rows_ahead(dut):
    """Rows of three work units of 4,096 terms leave while the edge stream is held, and their edges follow"""
    bench = await fresh(dut, 21)
    bench.ready_rate = 1.0
    bench.latency = (60, 120)
    rng = random.Random(21)
    graph = random_graph(rng, 2048, 8, 2048)
    bench.graphs[2] = graph
    expected = unit_infos(graph, 2, plan(graph, 4096, 1)[:3], 128)
    held = {"on": True}
    bench.edge_gate = lambda b: not held["on"]
    for info, _, _ in expected:
        await bench.send(info)
    total_rows = sum(len(r) for _, _, rows in expected for r in rows)
    start = bench.cycle
    while len(bench.rows) < total_rows:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 40_000, f"{len(bench.rows)} of {total_rows} rows with the edge stream held"
    await ReadOnly()
    cocotb.log.info(f"all {total_rows} rows of three work units taken after {bench.cycle - start} cycles,"
                    f" edge valid {int(dut.m_edge_valid.value)}, no edge taken")
    assert not bench.edges, "an edge left while the edge stream was held"
    await RisingEdge(dut.clk)
    held["on"] = False
    await bench.wait_markers(len(expected))
    check_units(bench, expected)
    checker_clean(dut)


@cocotb.test()
async def test_wrap_slots(dut):
    """flen_in 500 with sources over rows 0 to 767: a window's rows wait for the edges of the window two back"""
    bench = await fresh(dut, 22)
    bench.ready_rate = 1.0
    rng = random.Random(22)
    height = window_height(500, 0)
    assert height == 256
    columns = [sorted(rng.randrange(0, 768) for _ in range(rng.randint(1, 9))) for _ in range(768)]
    graph = Graph(768, columns)
    bench.graphs[3] = graph
    expected = unit_infos(graph, 3, plan(graph, 1024, 1), 500)
    # With H = N / 2, window w + 2 can map onto the slots that window w still pins
    bench.row_gate = lambda b: row_windows_taken(b) - edge_windows_taken(b) < 2
    windows = sum(len(rows) for _, _, rows in expected)
    cocotb.log.info(f"{len(expected)} work units, {windows} windows of height {height}")
    assert windows >= 3 * len(expected), "each work unit should wrap the slots"
    for info, _, _ in expected:
        await bench.send(info)
    await bench.wait_markers(len(expected), limit=60_000)
    check_units(bench, expected)
    checker_clean(dut)


async def kept_and_killed(dut, seed, latency, killed_nv, killed_units, caps, killed_flen, gate):
    """A bench with a unit of context 5 to keep and units of context 3 to kill, with one output stream held"""
    bench = await fresh(dut, seed)
    bench.ready_rate = 1.0
    bench.latency = latency
    rng = random.Random(seed)
    graphs = {5: random_graph(rng, 1024, 6, 1024), 3: random_graph(rng, killed_nv, 6, killed_nv)}
    bench.graphs.update(graphs)
    kept = unit_infos(graphs[5], 5, plan(graphs[5], caps[0], 1)[:1], 128)
    killed = unit_infos(graphs[3], 3, plan(graphs[3], caps[1], 1)[:killed_units], killed_flen)
    held = {"on": True}
    setattr(bench, gate, lambda b: not held["on"])
    for info, _, _ in kept + killed:
        await bench.send(info)
    return bench, kept, killed, held


@cocotb.test()
async def test_kill_queued(dut):
    """Kill a context whose edges wait behind another context's: freed at once, one dropped marker per unit"""
    bench, kept, killed, held = await kept_and_killed(dut, 23, (60, 120), 3000, 3, (2048, 1024), 500, "edge_gate")
    total_rows = sum(len(r) for _, _, rows in kept + killed for r in rows)
    start = bench.cycle
    while len(bench.rows) < total_rows:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 60_000, f"{len(bench.rows)} of {total_rows} rows with the edge stream held"
    queued = sum(len(items) for _, items, _ in killed)
    for _ in range(20):
        await RisingEdge(dut.clk)
    await kill_one(bench, 3, f"with {queued} edges queued behind context 5")
    wait = await idle_within(bench, 3, 40)
    cocotb.log.info(f"context 3 idle {wait} cycles after the kill, slots {[int(dut.slot_state_reg[i].value) for i in range(SLOTS)]}")
    assert wait is not None, "context 3 not idle 40 cycles after the kill"
    await RisingEdge(dut.clk)
    held["on"] = False
    await bench.wait_markers(len(kept) + len(killed))
    markers = [e for e in bench.edges if e["marker"]]
    dropped = markers[len(kept):]
    for number, (marker, (_, _, rows)) in enumerate(zip(dropped, killed)):
        assert marker["drop"], f"marker of killed unit {number} is not dropped"
        assert marker["info"] == 3 << FIELDS["WUI_CTX"][1], "a dropped marker carries more than its context"
        assert marker["windows"] == len(rows), (
            f"killed unit {number}: {marker['windows']} windows retired, {len(rows)} taken on rows")
    assert not any(e["drop"] for e in markers[:len(kept)])
    assert not any(not e["marker"] and info_ctx(e["info"]) == 3 for e in bench.edges), "an edge of the killed context left"
    check_context(bench, dut, 5, kept)


def sparse_graph(rng, columns, degree, nv):
    graph = Graph(columns, [sorted(rng.randrange(0, nv) for _ in range(degree)) for _ in range(columns)])
    graph.nv = nv
    return graph


@cocotb.test()
async def test_sparse_port_rate(dut):
    """Sparse work units send distinct rows at least as fast as both ports fetch them, at H = 128 and 2,048"""
    bench = await fresh(dut, 24)
    bench.ready_rate = 1.0
    bench.rd_ready_rate = 1.0
    bench.latency = (170, 170)
    rng = random.Random(24)
    misses = []
    for ctx, flen, bf16 in ((1, 1024, 1), (2, 128, 0)):
        graph = sparse_graph(rng, 4096, 4, 1 << 20)
        bench.graphs[ctx] = graph
        units = [dict(first_v=1024 * n, num_v=1024, first_e=4096 * n, num_e=4096, hub=0, hub_first=0, hub_last=0)
                 for n in range(4)]
        expected = unit_infos(graph, ctx, units, flen, bf16=bf16, self_loop=0)
        height = window_height(flen, bf16)
        row_bytes = flen * (2 if bf16 else 1)
        stride = -(-row_bytes // 64) + (0 if row_bytes % 64 == 0 else 1)
        need = PORT_BEATS_PER_CYCLE / stride
        first_row = len(bench.row_cycles)
        first_marker = len([e for e in bench.edges if e["marker"]])
        for info, _, _ in expected:
            await bench.send(info)
        await bench.wait_markers(first_marker + len(expected), limit=200_000)
        cycles = bench.row_cycles[-1] - bench.row_cycles[first_row] + 1
        rows = sum(len(r) for _, _, rows in expected for r in rows)
        windows = sum(len(rows) for _, _, rows in expected)
        rate = rows / cycles
        cocotb.log.info(f"H = {height}: {rows} rows in {windows} windows over {cycles} cycles, {rate:.3f} rows per"
                        f" cycle against the port rate of {need:.4f}")
        if rate < need:
            misses.append(f"H = {height}: {rate:.3f} rows per cycle, port rate {need:.4f}")
        bench.edges = [e for e in bench.edges if info_ctx(e["info"]) == ctx]
        bench.rows = [r for r in bench.rows if info_ctx(r[2]) == ctx]
        check_units(bench, expected)
        bench.edges.clear()
        bench.rows.clear()
    checker_clean(dut)
    assert not misses, "; ".join(misses)


@cocotb.test()
async def test_dense_rate(dut):
    """The dense layer of test_window_rate at four terms per cycle between markers, with ready sinks"""
    bench = await fresh(dut, 11)
    bench.latency = (170, 170)
    bench.rd_ready_rate = 1.0
    bench.ready_rate = 1.0
    rng = random.Random(11)
    graph = random_graph(rng, 2048, 8, 2048)
    units = plan(graph, 4096, 1)
    expected = await run_layer(bench, graph, 6, AGG_SUM_COEF, 1, 128, 4096, units)
    check_units(bench, expected)
    markers = marker_cycles(bench.transfers)
    terms = sum(len(items) for _, items, _ in expected[1:])
    limit = terms / LANES + DENSE_START_CYCLES * (len(expected) - 1)
    cycles = markers[-1] - markers[0]
    cocotb.log.info(f"{terms} terms of {len(expected) - 1} work units in {cycles} cycles between the first and last"
                    f" marker, {terms / cycles:.2f} terms per cycle, limit {limit:.0f} cycles")
    checker_clean(dut)
    assert cycles <= limit, f"{cycles} cycles between markers, limit {limit:.0f}"


async def idle_within(bench, ctx, cycles):
    """Cycles until idle[ctx] rises, or None"""
    for wait in range(1, cycles + 1):
        await RisingEdge(bench.dut.clk)
        await ReadOnly()
        if (int(bench.dut.idle.value) >> ctx) & 1:
            return wait
    return None


async def small_unit_and_other(dut, seed, columns):
    """A bench with one small work unit of context 1 and two units of context 4 to queue behind it"""
    bench = await fresh(dut, seed)
    bench.ready_rate = 1.0
    bench.latency = (40, 80)
    rng = random.Random(seed)
    small = Graph(400, columns + [[] for _ in range(400 - len(columns))])
    bench.graphs[1] = small
    terms = sum(len(column) for column in columns)
    killed = unit_infos(small, 1, [dict(first_v=0, num_v=len(columns), first_e=0, num_e=terms, hub=0, hub_first=0,
                                        hub_last=0)], 128, self_loop=0)
    other = random_graph(rng, 1024, 6, 1024)
    bench.graphs[4] = other
    kept = unit_infos(other, 4, plan(other, 1024, 1)[:2], 128)
    return bench, killed, kept


async def wait_shown(bench, valid, what):
    start = bench.cycle
    while True:
        await RisingEdge(bench.dut.clk)
        await ReadOnly()
        if int(valid.value):
            return
        assert bench.cycle - start < 2_000, f"the killed unit's {what} never showed"


async def kill_one(bench, ctx, why):
    await RisingEdge(bench.dut.clk)
    await Timer(1, unit="ps")
    bench.kill = 1 << ctx
    bench.dut.ctx_kill.value = bench.kill
    cocotb.log.info(f"context {ctx} killed {why}")


def check_context(bench, dut, ctx, kept):
    """Check one context's streams against the model, with the other contexts' items left out"""
    bench.edges = [e for e in bench.edges if info_ctx(e["info"]) == ctx]
    bench.rows = [r for r in bench.rows if info_ctx(r[2]) == ctx]
    for item in bench.edges:
        item["rows_seen"] = len(bench.rows)
    check_units(bench, kept)
    checker_clean(dut)


@cocotb.test()
async def test_kill_row_shown(dut):
    """A killed unit's last row transfer waits shown across the kill while its slot goes to another unit"""
    bench, killed, kept = await small_unit_and_other(dut, 25, [[10, 300], [10]])
    held = {"on": True}
    bench.row_gate = lambda b: not held["on"]
    await bench.send(killed[0][0])
    await wait_shown(bench, dut.m_row_valid, "row transfer")
    assert int(dut.m_row_win_last.value) and int(dut.m_row_count.value) == 2, "expected one transfer of two rows"
    await kill_one(bench, 1, "with its window's last row transfer shown")
    for _ in range(4):
        await RisingEdge(dut.clk)
    slots = [int(dut.slot_state_reg[i].value) for i in range(SLOTS)]
    assert slots[0] == 0, f"the killed unit's slot is not free: {slots}"
    for info, _, _ in kept:
        await bench.send(info)
    for _ in range(600):
        await RisingEdge(dut.clk)
    cocotb.log.info(f"slot 0 taken again by context 4, state {int(dut.slot_state_reg[0].value)};"
                    " row stream released")
    held["on"] = False
    await bench.wait_markers(1 + len(kept))
    markers = [e for e in bench.edges if e["marker"]]
    assert markers[0]["drop"] and markers[0]["windows"] == 1, (
        f"dropped marker drop {markers[0]['drop']} windows {markers[0]['windows']}, expected the shown window")
    check_context(bench, dut, 4, kept)


@cocotb.test()
async def test_kill_run_shown(dut):
    """A kill while the edge transfer shown ends inside a run: the dropped marker follows the cut run"""
    bench, killed, kept = await small_unit_and_other(dut, 27, [[10 * row for row in range(1, 11)], [10]])
    held = {"on": True}
    bench.edge_gate = lambda b: not held["on"]
    await bench.send(killed[0][0])

    # Wait for the first four terms of the ten-term column on the held edge stream
    await wait_shown(bench, dut.m_edge_valid, "first edge transfer")
    count = int(dut.m_edge_count.value)
    run_last = int(dut.m_edge_run_last.value)
    assert not int(dut.m_edge_marker.value) and count == 4, f"expected four edges shown, count {count}"
    assert not (run_last >> (count - 1)) & 1, "the shown transfer closes its run"
    cocotb.log.info("edge transfer of context 1 shown with its run open")

    # Kill the context, then queue another context behind it
    await kill_one(bench, 1, "with the open run shown")
    for _ in range(4):
        await RisingEdge(dut.clk)
    for info, _, _ in kept:
        await bench.send(info)
    for _ in range(200):
        await RisingEdge(dut.clk)
    held["on"] = False
    await bench.wait_markers(1 + len(kept))

    # Check the cut run, its dropped marker and the other context
    cut = [e for e in bench.edges if info_ctx(e["info"]) == 1]
    assert [e["marker"] for e in cut] == [0, 0, 0, 0, 1], f"context 1 sent {len(cut)} items, expected 4 and a marker"
    assert cut[0]["run_first"] and not cut[3]["run_last"], "the shown run is not the one left open"
    assert cut[4]["drop"] and cut[4]["windows"] == 1, (
        f"dropped marker drop {cut[4]['drop']} windows {cut[4]['windows']}, expected the cut window")
    cocotb.log.info("the cut run was taken and the dropped marker retires its window")
    check_context(bench, dut, 4, kept)


@cocotb.test()
async def test_kill_rows_queued(dut):
    """A context killed with its rows queued behind another context's is idle at once"""
    bench, kept, _, held = await kept_and_killed(dut, 26, (40, 80), 1024, 1, (1024, 1024), 128, "row_gate")
    start = bench.cycle
    while int(dut.u_scan.state_reg.value) != 0 or int(dut.queue_scan_reg.value) != 2:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 20_000, "the scan did not finish both units"
    queued = [int(dut.u_out.row_count_reg[c].value) for c in (5, 3)]
    cocotb.log.info(f"rows queued: context 5 {queued[0]}, context 3 {queued[1]}, row stream held")
    await kill_one(bench, 3, "with its rows still queued")
    wait = await idle_within(bench, 3, 40)
    cocotb.log.info(f"context 3 idle {wait} cycles after the kill with its rows still queued")
    assert wait is not None, "context 3 not idle 40 cycles after the kill"
    await RisingEdge(dut.clk)
    held["on"] = False
    await bench.wait_markers(2)
    markers = [e for e in bench.edges if e["marker"]]
    assert markers[1]["drop"] and markers[1]["windows"] == 0, "the killed unit showed no row transfer"
    assert not any(info_ctx(r[2]) == 3 for r in bench.rows), "a row of the killed context was sent"
    check_context(bench, dut, 5, kept)


@cocotb.test()
async def test_row_pass_rate(dut):
    """Row pass on resident rows: one rowidx beat of 16 indices per cycle"""
    bench = await fresh(dut, 41)
    bench.ready_rate = 1.0
    bench.rd_ready_rate = 1.0
    bench.latency = (12, 12)
    rng = random.Random(41)
    nv = min(2048, window_height(128, 0))
    # The first unit reads every row once, so the rows of the units after it are all resident
    first_columns = 256 if CAP >= 4096 else 32
    columns = [[] for _ in range(nv)]
    rows = list(range(nv))
    rng.shuffle(rows)
    for position, row in enumerate(rows):
        columns[position % first_columns].append(row)
    for v in range(first_columns, nv):
        columns[v] = [rng.randrange(0, nv) for _ in range(8)]
    graph = Graph(nv, [sorted(column) for column in columns])
    bench.graphs[4] = graph
    units = plan(graph, CAP, 1)[:4]
    expected = unit_infos(graph, 4, units, 128, one_interval=True)
    cocotb.log.info(f"{len(units)} work units of {[u['num_e'] + u['num_v'] for u in units]} terms, "
                    f"window height {nv}, eight in-edges after the first {first_columns} columns")
    for info, _, _ in expected:
        await bench.send(info)
    await bench.wait_markers(len(expected), limit=60_000)
    check_units(bench, expected)
    checker_clean(dut)

    # Each resident unit's pass: from the previous unit's report to its own
    reports = [cycle for cycle, _ in bench.rows_done]
    assert len(reports) == len(units), f"{len(reports)} row-pass reports for {len(units)} units"
    failures = []
    for number in range(2, len(units)):
        unit = units[number]
        beats = -(-unit["num_e"] // 16) + 1 + -(-unit["num_v"] // 16)
        cycles = reports[number] - reports[number - 1]
        limit = int(beats * 1.1) + 16
        cocotb.log.info(f"unit {number}: {unit['num_e']} edges and {unit['num_v']} self rows, "
                        f"{beats} beats, row pass {cycles} cycles (limit {limit})")
        if cycles > limit:
            failures.append(f"unit {number}: {cycles} cycles for {beats} beats")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_claims_clear_hub_first(dut):
    """An interval that opens with hub pieces after another context's interval on the same half
    starts with no claims, so its row-pass units send rows the other context sent"""
    bench = await fresh(dut, 42)
    bench.ready_rate = 1.0
    rng = random.Random(42)
    nv = min(300, window_height(128, 0))
    first = Graph(nv, [sorted(rng.sample(range(nv), 6)) if v < 60 else [] for v in range(nv)])
    second = Graph(nv, [sorted(rng.sample(range(100), 90))] +
                   [sorted(rng.sample(range(100, nv), 3)) for _ in range(1, 40)] +
                   [[] for _ in range(40, nv)])
    bench.graphs[1] = first
    bench.graphs[2] = second
    expected = unit_infos(first, 1, plan(first, 4096, 1)[:1], 128)
    pieces = plan(second, 64, 1)[:4]
    assert pieces[0]["hub"] and pieces[0]["hub_first"] and not pieces[-1]["hub"], pieces
    expected += unit_infos(second, 2, pieces, 128, one_interval=True)
    for info, _, _ in expected:
        await bench.send(info)
    await bench.wait_markers(len(expected))
    check_units(bench, expected)
    checker_clean(dut)


@cocotb.test()
async def test_row_pass_geometry_change(dut):
    """Row-pass units of two contexts with different window heights: the second unit's rows fill the
    row queue while the scan still owes the first unit's edges, and the sink holds rows of the new
    height until the first unit's marker has been taken, as bw_gather does at a geometry change"""
    bench = await fresh(dut, 7)
    bench.ready_rate = 1.0
    bench.rd_ready_rate = 1.0
    rng = random.Random(7)
    wide = window_height(500, 0)
    narrow = window_height(16, 0)
    assert narrow > 2016 and wide < narrow, (wide, narrow)
    first = Graph(wide, [sorted(rng.sample(range(wide), 14)) for _ in range(wide)])
    second = Graph(narrow, [sorted({(v * 20 + k) % narrow for k in range(20)}) if v < 190 else []
                            for v in range(narrow)])
    bench.graphs[1] = first
    bench.graphs[2] = second
    expected = unit_infos(first, 1, plan(first, 4096, 1)[:1], 500)
    expected += unit_infos(second, 2, plan(second, 4096, 1)[:1], 16)
    state = {"seen": 0, "marker": False}

    # Hold rows of the second context until the first marker is out
    def gate(b):
        while state["seen"] < len(b.edges):
            if b.edges[state["seen"]]["marker"]:
                state["marker"] = True
            state["seen"] += 1
        if state["marker"] or not int(b.dut.m_row_valid.value):
            return True
        return field(int(b.dut.m_row_info.value), "WUI_CTX") != 2

    bench.row_gate = gate
    for info, _, _ in expected:
        await bench.send(info)
    cocotb.log.info(f"sent 2 units of {sum(len(i) for _, i, _ in expected)} terms, heights {wide} and {narrow}")
    start = bench.cycle
    await bench.wait_markers(len(expected), limit=8_000)
    cocotb.log.info(f"both markers after {bench.cycle - start} cycles")
    check_units(bench, expected)
    checker_clean(dut)
