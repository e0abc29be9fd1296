"""Aggregation reference and edge-stream source for the aggregation bench"""

import re
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

DEFS = Path(__file__).resolve().parents[3] / "rtl" / "bw_defs.vh"

SUM, SUM_COEF, MEAN, MAX, MIN = range(5)
AGG_NAMES = {SUM: "SUM", SUM_COEF: "SUM_COEF", MEAN: "MEAN", MAX: "MAX", MIN: "MIN"}



def _size(name, default):
    """A size of the build under test, from its plusarg when the simulator runs the bench."""
    try:
        import cocotb
        return int(cocotb.plusargs.get(name, default))
    except (ImportError, AttributeError, TypeError):
        return default


# Aggregation lanes (one INT8 byte of a chunk each) and elements of one row read
LANES = _size("agg_lanes", 256)
PIPE_ELEMS = _size("pipe_elems", 32)

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1


def read_fields():
    """Bit ranges of the descriptor and work-unit info fields from the shared definitions."""
    fields = {}
    pattern = re.compile(r"`define\s+(BW_(?:WUI|D)_\w+)\s+(\d+)(?::(\d+))?\s*$")
    for line in DEFS.read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (high, low)
    return fields


FIELDS = read_fields()


def put(vector, name, value):
    high, low = FIELDS[name]
    width = high - low + 1
    assert 0 <= value < (1 << width), f"{name} value {value} does not fit {width} bits"
    return vector | (value << low)


def get(vector, name):
    high, low = FIELDS[name]
    return (vector >> low) & ((1 << (high - low + 1)) - 1)


@dataclass
class Layer:
    """One INT8 aggregation over an interval of destinations."""
    agg: int
    flen: int
    features: np.ndarray            # source rows x flen, int8
    columns: dict                   # destination -> list of (source, coef), sorted by source
    self_loop: bool = True
    self_weight: int = 0x4000       # Q2.14
    selfcoef: dict = field(default_factory=dict)
    fmt: int = 0                    # 0 INT8, 1 BF16 (features, coef and self weight as BF16 patterns)
    ctx: int = 0
    layer_seq: int = 0
    iv_base: int = 0
    num_vertex: int = 0

    def terms(self, v):
        """Terms of destination v in summation order: (source, is_self, coef)."""
        real = [(src, False, coef, index) for index, (src, coef) in enumerate(self.columns.get(v, []))]
        if self.self_loop:
            coef = self.selfcoef.get(v, 0) if self.agg == SUM_COEF else self.self_weight
            real.append((v, True, coef, -1))
        real.sort(key=lambda term: (term[0], 0 if term[1] else 1, term[3]))
        return [(src, is_self, coef) for src, is_self, coef, _ in real]


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def term_values(layer, src, is_self, coef):
    x = layer.features[src].astype(np.int64)
    if layer.agg == SUM:
        return x * signed16(coef) * 2 if is_self else x * (1 << 15)
    if layer.agg == SUM_COEF:
        return x * signed16(coef)
    if layer.agg == MEAN:
        return x
    return x * (1 << 15)


def reference_row(layer, v):
    """Accumulated row and term count of destination v, saturating after every term."""
    if layer.fmt:
        return reference_row_bf16(layer, v)
    acc = None
    terms = layer.terms(v)
    for src, is_self, coef in terms:
        value = term_values(layer, src, is_self, coef)
        if acc is None:
            acc = value
        elif layer.agg in (SUM, SUM_COEF, MEAN):
            acc = np.clip(acc + value, INT32_MIN, INT32_MAX)
        elif layer.agg == MAX:
            acc = np.maximum(acc, value)
        else:
            acc = np.minimum(acc, value)
    if acc is None:
        acc = np.zeros(layer.flen, dtype=np.int64)
    return acc.astype(np.int64), len(terms)


@dataclass
class WorkUnit:
    vertices: list
    terms: dict                     # destination -> list of terms in this unit
    hub: bool = False
    hub_first: bool = False
    hub_last: bool = False


def plan(layer, cap):
    """Cut the interval into work units of at most cap terms; hubs become pieces."""
    units = []
    current = []
    current_terms = {}
    used = 0
    for v in range(layer.iv_base, layer.iv_base + layer.num_vertex):
        terms = layer.terms(v)
        if len(terms) > cap:
            if current:
                units.append(WorkUnit(current, current_terms))
                current, current_terms, used = [], {}, 0
            pieces = []
            piece = []
            real = 0
            for term in terms:
                if not term[1] and real == cap - 1:
                    pieces.append(piece)
                    piece, real = [], 0
                piece.append(term)
                real += 0 if term[1] else 1
            pieces.append(piece)
            for index, piece in enumerate(pieces):
                units.append(WorkUnit([v], {v: piece}, hub=True, hub_first=index == 0,
                                      hub_last=index == len(pieces) - 1))
            continue
        if used + len(terms) > cap and current:
            units.append(WorkUnit(current, current_terms))
            current, current_terms, used = [], {}, 0
        current.append(v)
        current_terms[v] = terms
        used += len(terms)
    if current:
        units.append(WorkUnit(current, current_terms))
    return units


def info_vector(layer, unit, half, iv_first, iv_close, layer_last=False, est=0, bound=0):
    vector = 0
    vector = put(vector, "BW_D_AGG", layer.agg)
    vector = put(vector, "BW_D_FMT", layer.fmt)
    vector = put(vector, "BW_D_SELF", int(layer.self_loop))
    vector = put(vector, "BW_D_NV", max(layer.features.shape[0], 1))
    vector = put(vector, "BW_D_FLEN_IN", layer.flen)
    vector = put(vector, "BW_D_FLEN_OUT", 16)
    vector = put(vector, "BW_D_SELF_WEIGHT", layer.self_weight & 0xFFFF)
    vector = put(vector, "BW_WUI_CTX", layer.ctx)
    vector = put(vector, "BW_WUI_HALF", half)
    vector = put(vector, "BW_WUI_LAYER_SEQ", layer.layer_seq)
    vector = put(vector, "BW_WUI_FIRST_VERTEX", unit.vertices[0])
    vector = put(vector, "BW_WUI_NUM_VERTEX", len(unit.vertices))
    end = unit.vertices[-1] + 1 if (not unit.hub or unit.hub_last) else unit.vertices[0]
    vector = put(vector, "BW_WUI_END_VERTEX", end)
    vector = put(vector, "BW_WUI_IV_BASE", layer.iv_base)
    vector = put(vector, "BW_WUI_HUB", int(unit.hub))
    vector = put(vector, "BW_WUI_HUB_FIRST", int(unit.hub_first))
    vector = put(vector, "BW_WUI_HUB_LAST", int(unit.hub_last))
    vector = put(vector, "BW_WUI_IV_FIRST", int(iv_first))
    vector = put(vector, "BW_WUI_IV_CLOSE", int(iv_close))
    vector = put(vector, "BW_WUI_LAYER_LAST", int(layer_last))
    vector = put(vector, "BW_WUI_AGG_EST", est)
    vector = put(vector, "BW_WUI_AGG_BOUND", bound)
    return vector


def row_chunks(layer, src):
    """The source row as chunks of one byte per lane, realigned and zero past the row."""
    row = layer.features[src].astype("<u2" if layer.fmt else np.int8).tobytes()
    chunks = []
    for start in range(0, len(row), LANES):
        piece = row[start:start + LANES]
        chunks.append(int.from_bytes(piece + bytes(LANES - len(piece)), "little"))
    return chunks


def edge_items(layer, unit, info, window_height):
    """Items of one work unit as bw_gather sends them: windows, runs, chunks, marker."""
    items = []
    offsets = {v: v - layer.iv_base for v in unit.vertices}
    windows = sorted({src // window_height for v in unit.vertices for src, _, _ in unit.terms[v]})
    remaining = {v: len(unit.terms[v]) for v in unit.vertices}
    seen = set()
    for window in windows:
        for v in unit.vertices:
            run = [t for t in unit.terms[v] if t[0] // window_height == window]
            for index, (src, is_self, coef) in enumerate(run):
                chunks = row_chunks(layer, src)
                dst_first = v not in seen
                seen.add(v)
                remaining[v] -= 1
                for chunk, data in enumerate(chunks):
                    items.append(dict(
                        marker=0, data=data, chunk=chunk, chunk_last=int(chunk == len(chunks) - 1),
                        src=src, dst=offsets[v], coef=coef & 0xFFFF, self=int(is_self),
                        run_first=int(index == 0), run_last=int(index == len(run) - 1),
                        dst_first=int(dst_first), dst_last=int(remaining[v] == 0), info=info))
    items.append(dict(marker=1, data=0, chunk=0, chunk_last=0, src=0, dst=0, coef=0, self=0,
                      run_first=0, run_last=0, dst_first=0, dst_last=0, info=info))
    return items


def random_layer(rng, agg, flen, num_vertex, degree, sources, ctx=0, layer_seq=0, iv_base=0,
                 self_loop=True, feature_range=(-128, 127), hubs=(), hub_degree=0):
    features = rng.integers(feature_range[0], feature_range[1] + 1, size=(sources, flen)).astype(np.int8)
    columns = {}
    for v in range(iv_base, iv_base + num_vertex):
        count = hub_degree if v in hubs else int(rng.integers(0, 2 * degree + 1))
        srcs = sorted(int(s) for s in rng.integers(0, sources, size=count))
        columns[v] = [(s, int(rng.integers(0, 1 << 16))) for s in srcs]
    selfcoef = {v: int(rng.integers(0, 1 << 16)) for v in range(iv_base, iv_base + num_vertex)}
    self_weight = int(rng.integers(0, 1 << 16))
    return Layer(agg=agg, flen=flen, features=features, columns=columns, self_loop=self_loop,
                 self_weight=self_weight, selfcoef=selfcoef, ctx=ctx, layer_seq=layer_seq,
                 iv_base=iv_base, num_vertex=num_vertex)


# BF16 arithmetic with binary32 results, subnormals flushed to zero of the same sign

CANONICAL_NAN = 0x7FC00000


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def f32_value(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def flush(bits):
    """Canonical NaN and flush to zero of one binary32 pattern."""
    exponent = (bits >> 23) & 0xFF
    if exponent == 0xFF and bits & 0x7FFFFF:
        return CANONICAL_NAN
    if exponent == 0:
        return bits & 0x80000000
    return bits


def bf16_product(x, m):
    """Exact product of two BF16 patterns as binary32."""
    a = f32_value(flush(x << 16))
    b = f32_value(flush(m << 16))
    with np.errstate(all="ignore"):
        return flush(f32_bits(np.float32(a) * np.float32(b)))


def f32_add(a, b):
    with np.errstate(all="ignore"):
        return flush(f32_bits(np.float32(f32_value(flush(a))) + np.float32(f32_value(flush(b)))))


def f32_order(bits):
    return (~bits) & 0xFFFFFFFF if bits >> 31 else bits | 0x80000000


def f32_is_nan(bits):
    return ((bits >> 23) & 0xFF) == 0xFF and (bits & 0x7FFFFF) != 0


def f32_max(a, b):
    if f32_is_nan(a) or f32_is_nan(b):
        return CANONICAL_NAN
    return a if f32_order(a) > f32_order(b) else b


def f32_min(a, b):
    if f32_is_nan(a) or f32_is_nan(b):
        return CANONICAL_NAN
    return b if f32_order(a) > f32_order(b) else a


def flush_array(bits):
    bits = np.asarray(bits, dtype=np.uint32)
    exponent = (bits >> 23) & 0xFF
    nan = (exponent == 0xFF) & ((bits & 0x7FFFFF) != 0)
    out = np.where(exponent == 0, bits & 0x80000000, bits)
    return np.where(nan, np.uint32(CANONICAL_NAN), out).astype(np.uint32)


def bf16_term_array(layer, src, is_self, coef):
    """Binary32 terms of one source row under the layer's aggregation."""
    features = flush_array(layer.features[src].astype(np.uint32) << 16)
    if layer.agg == SUM_COEF or (layer.agg == SUM and is_self):
        multiplier = np.uint32(flush(coef << 16))
    else:
        multiplier = np.uint32(0x3F800000)
    with np.errstate(all="ignore"):
        product = features.view(np.float32) * np.array([multiplier], dtype=np.uint32).view(np.float32)[0]
    return flush_array(product.view(np.uint32))


def reference_row_bf16(layer, v):
    """Binary32 row of destination v as unsigned patterns, and its term count."""
    acc = None
    terms = layer.terms(v)
    for src, is_self, coef in terms:
        term = bf16_term_array(layer, src, is_self, coef)
        if acc is None:
            acc = term
        elif layer.agg in (SUM, SUM_COEF, MEAN):
            with np.errstate(all="ignore"):
                total = acc.view(np.float32) + term.view(np.float32)
            acc = flush_array(total.view(np.uint32))
        else:
            nan = ((acc & 0x7FFFFFFF) > 0x7F800000) | ((term & 0x7FFFFFFF) > 0x7F800000)
            key_acc = np.where(acc >> 31, ~acc, acc | 0x80000000)
            key_term = np.where(term >> 31, ~term, term | 0x80000000)
            if layer.agg == MAX:
                pick = np.where(key_term > key_acc, term, acc)
            else:
                pick = np.where(key_term > key_acc, acc, term)
            acc = np.where(nan, np.uint32(CANONICAL_NAN), pick).astype(np.uint32)
    if acc is None:
        acc = np.zeros(layer.flen, dtype=np.uint32)
    return acc.astype(np.int64), len(terms)


def random_bf16_layer(rng, agg, flen, num_vertex, degree, sources, specials=0.0, **options):
    """A BF16 layer with features near 1.0 in magnitude and a share of special patterns."""
    layer = random_layer(rng, agg, flen, num_vertex, degree, sources, **options)
    layer.fmt = 1
    exponent = rng.integers(0x7A, 0x84, size=(sources, flen))
    patterns = (rng.integers(0, 2, size=(sources, flen)) << 15) | (exponent << 7) | \
        rng.integers(0, 128, size=(sources, flen))
    pool = np.array([0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0xFFA0, 0x0003, 0x8041])
    pick = rng.random(size=(sources, flen)) < specials
    patterns = np.where(pick, pool[rng.integers(0, len(pool), size=(sources, flen))], patterns)
    layer.features = patterns.astype(np.uint16)

    def bf16_coef():
        return int(rng.integers(0, 2)) << 15 | int(rng.integers(0x78, 0x82)) << 7 | int(rng.integers(0, 128))
    layer.columns = {v: [(src, bf16_coef()) for src, _ in edges] for v, edges in layer.columns.items()}
    layer.selfcoef = {v: bf16_coef() for v in layer.selfcoef}
    layer.self_weight = bf16_coef()
    return layer


BEAT_TERMS = 4


def terms_per_beat(layer):
    """Terms that share one beat: INT8 rows of half a chunk or less take four, up to a chunk two."""
    if layer.fmt or layer.flen > LANES:
        return 1
    return 4 if layer.flen <= LANES // 2 else 2


def pairs_allowed(layer):
    """Rows whose padded length is a power of two of granules, up to half a chunk, may carry two
    destinations per beat (16 to 128 INT8 elements at 256 lanes)."""
    padded = (layer.flen + 15) // 16
    return not layer.fmt and padded <= LANES // 32 and padded & (padded - 1) == 0


def pair_run(items, index, first):
    """The first one or two terms of the run starting at items[index] if that run can be the second
    destination of first's beat, else None. A run that goes on continues in the next beat."""
    if index >= len(items):
        return None
    head = items[index]
    if head["marker"] or not head["run_first"] or head["dst"] == first["dst"] or \
            (head["dst"] & 1) == (first["dst"] & 1):
        return None
    if head["run_last"]:
        return [head]
    following = items[index + 1]
    assert not following["marker"] and following["dst"] == head["dst"], "run without its last term"
    return [head, following]


def pack_beats(layer, items, rng=None):
    """Beats as bw_gather sends them: consecutive terms of one destination run share a beat.

    Terms of a beat sit at a stride of half a chunk (four per beat) or a chunk (two per beat).
    With rng, each beat takes a random number of terms up to the limit, as bank conflicts split them.
    A beat of at most two terms that ends its run is joined by the next run as a second destination
    in terms 2 and 3 when the pair rule allows it; with rng, only in half of the cases. The second run
    takes its first one or two terms, and a run that goes on continues at term 0 of the next beat.
    """
    limit = terms_per_beat(layer)
    stride = LANES * 4 if limit == 4 else LANES * 8
    pairs = pairs_allowed(layer)
    beats = []
    index = 0
    while index < len(items):
        first = items[index]
        group = [first]
        if not first["marker"] and limit > 1:
            size = limit if rng is None else rng.randint(1, limit)
            while len(group) < size and index + len(group) < len(items):
                following = items[index + len(group)]
                if following["marker"] or following["run_first"] or following["dst"] != first["dst"] or \
                        group[-1]["run_last"]:
                    break
                group.append(following)
        index += len(group)
        second = None
        if pairs and not first["marker"] and len(group) <= 2 and group[-1]["run_last"] and \
                not get(first["info"], "BW_WUI_HUB") and (rng is None or rng.random() < 0.5):
            second = pair_run(items, index, first)
        if second:
            index += len(second)
        terms = group + [None] * (2 - len(group)) + second if second else group
        beat = dict(first)
        beat["terms"] = 0 if first["marker"] else len(group)
        beat["data"] = sum(term["data"] << (stride * lane) for lane, term in enumerate(terms) if term) \
            if len(terms) > 1 else first["data"]
        beat["src"] = sum(term["src"] << (24 * lane) for lane, term in enumerate(terms) if term)
        beat["coef"] = sum(term["coef"] << (16 * lane) for lane, term in enumerate(terms) if term)
        beat["self"] = sum(term["self"] << lane for lane, term in enumerate(terms) if term)
        beat["run_last"] = group[-1]["run_last"]
        beat["dst_last"] = group[-1]["dst_last"]
        beat["pair"] = int(bool(second))
        beat["pair_dst"] = second[0]["dst"] if second else 0
        beat["pair_terms"] = len(second) if second else 0
        beat["pair_dst_first"] = second[0]["dst_first"] if second else 0
        beat["pair_dst_last"] = second[-1]["dst_last"] if second else 0
        beat["pair_run_last"] = second[-1]["run_last"] if second else 0
        beats.append(beat)
    return beats
