"""Descriptor, validation and work-unit model of the command unit"""

# Fault codes
DESC_RSV = 0x01
DESC_CODE = 0x02
DESC_ALIGN = 0x03
DESC_RANGE = 0x04
DESC_CHAIN = 0x05
COLPTR = 0x07

AGG_SUM, AGG_SUM_COEF, AGG_MEAN, AGG_MAX, AGG_MIN = range(5)

# Word, low bit, width of every descriptor field
FIELDS = {
    "agg": (0, 0, 3),
    "fmt": (0, 4, 1),
    "self_loop": (0, 5, 1),
    "mlp_next": (0, 6, 1),
    "sampled": (0, 7, 1),
    "readout": (0, 8, 2),
    "act": (0, 10, 1),
    "chained": (0, 11, 1),
    "samples": (0, 16, 8),
    "nv": (1, 0, 24),
    "agg_shift": (1, 24, 6),
    "flen_in": (2, 0, 11),
    "out_shift": (2, 11, 5),
    "flen_out": (2, 16, 11),
    "hidden": (3, 0, 11),
    "self_weight": (3, 16, 16),
    "agg_mult": (4, 0, 16),
    "out_mult": (4, 16, 16),
    "ro_first": (5, 0, 24),
    "ro_last": (6, 0, 24),
    "colptr": (7, 0, 32),
    "rowidx": (8, 0, 32),
    "coef": (9, 0, 32),
    "selfcoef": (10, 0, 32),
    "x_in": (11, 0, 32),
    "w": (12, 0, 32),
    "bias": (13, 0, 32),
    "x_out": (14, 0, 32),
    "ro_ptr": (15, 0, 32),
}

# Reserved bits as (word, low bit, width)
RESERVED = [(0, 3, 1), (0, 12, 4), (0, 24, 8), (1, 30, 2), (2, 27, 5), (3, 11, 5), (5, 24, 8), (6, 24, 8)]

DEFAULTS = {
    "agg": AGG_SUM,
    "nv": 16,
    "flen_in": 16,
    "flen_out": 16,
    "colptr": 0x1000,
    "rowidx": 0x8000,
    "coef": 0x9000,
    "selfcoef": 0xA000,
    "x_in": 0x0,
    "w": 0x0,
    "bias": 0x800,
    "x_out": 0x0,
    "ro_ptr": 0x40,
}


def make_desc(**fields):
    """Pack a descriptor into a 512-bit integer, word 0 in the low bits."""
    values = dict(DEFAULTS)
    values.update({k: v for k, v in fields.items() if not k.startswith("rsv")})
    words = [0] * 16
    for name, value in values.items():
        word, low, width = FIELDS[name]
        words[word] |= (value & ((1 << width) - 1)) << low
    for word, low, width in fields.get("rsv", []):
        words[word] |= ((1 << width) - 1) << low
    return sum(w << (32 * i) for i, w in enumerate(words))


def field(desc, name):
    word, low, width = FIELDS[name]
    return (desc >> (32 * word + low)) & ((1 << width) - 1)


def check_desc(desc, second=False, next_posted=True, first=None):
    """Validation in the order of the specification's table."""
    f = lambda name: field(desc, name)
    for word, low, width in RESERVED:
        if (desc >> (32 * word + low)) & ((1 << width) - 1):
            return DESC_RSV
    if f("agg") > AGG_MIN or (f("sampled") and f("agg") == AGG_SUM_COEF) or (not second and f("chained")):
        return DESC_CODE
    if any(f(n) % 128 for n in ("x_in", "x_out", "w", "bias")) or \
            any(f(n) % 4 for n in ("colptr", "rowidx", "coef", "ro_ptr")) or f("selfcoef") % 2:
        return DESC_ALIGN
    bad_range = (
        f("nv") < 1
        or not 1 <= f("flen_in") <= 1024
        or not 1 <= f("flen_out") <= 1024
        or (not 1 <= f("samples") <= 64 if f("sampled") else f("samples") != 0)
        or (not 1 <= f("hidden") <= 1024 if f("mlp_next") else f("hidden") != 0)
        or (f("readout") != 0 and not f("ro_first") <= f("ro_last") < f("nv"))
        or f("agg_shift") > 47
    )
    if bad_range:
        return DESC_RANGE
    if not second and f("mlp_next"):
        if not next_posted or f("readout") != 0 or f("flen_out") != f("hidden"):
            return DESC_CHAIN
    if second:
        if (not f("chained") or f("mlp_next") or f("readout") != 0
                or f("nv") != field(first, "nv") or f("fmt") != field(first, "fmt")
                or f("flen_in") != field(first, "hidden")):
            return DESC_CHAIN
    return 0


def pad16(n):
    return (n + 15) // 16 * 16


def vmax_of(flen_in, hidden):
    return min(1024, 131072 // (pad16(flen_in) + pad16(hidden)))


def row_bytes(desc):
    return field(desc, "flen_in") * (2 if field(desc, "fmt") else 1)


def row_beats(desc):
    """Beats P that one input row can touch: R, or R + 1 when L mod 64 is not a power of two."""
    length = row_bytes(desc)
    beats = -(-length // 64)
    rest = length % 64
    return beats if rest & (rest - 1) == 0 else beats + 1


def estimates(desc, terms, vertices):
    """Aggregation and combination estimates of one work unit."""
    length = row_bytes(desc)
    agg = terms * -(-length // 256)
    comb = -(-vertices // 32) * -(-field(desc, "flen_out") // 64) * field(desc, "flen_in")
    if field(desc, "fmt"):
        comb *= 4
    return agg, comb


LOOKAHEAD = 4096


def layer_cap(desc, wu_cap, rate=0, depth=0x200):
    """Terms per work unit: WU_CAP within LOOKAHEAD cycles of aggregation (half of it for rows
    over 256 bytes), cut to the read bucket, never below a sampled vertex."""
    factor = -(-row_bytes(desc) // 256)
    cap = min(max(2, wu_cap), LOOKAHEAD if factor == 1 else LOOKAHEAD // (2 * factor))
    if rate:
        unit = 64 * row_beats(desc) + 6
        fits = max(0, 64 * depth - 1349) // unit
        cap = max(2, min(cap, fits))
    if field(desc, "sampled"):
        cap = max(cap, field(desc, "samples") + 1)
    return cap


def comb_limit(desc, cap):
    """The combination limit is the aggregation estimate of a full work unit."""
    return estimates(desc, cap, 1)[0]


def span(start, count):
    """64-byte beats touched by count bytes from start."""
    if count == 0:
        return 0
    last = start + count - 1
    return (last >> 6) - (start >> 6) + 1


def read_bound(desc, first_vertex, num_vertex, first_edge, num_edge, terms):
    """Worst-case read beats of a work unit: its graph ranges and a row per term."""
    sampled = field(desc, "sampled")
    coef_on = field(desc, "agg") == AGG_SUM_COEF and not sampled
    beats = terms * row_beats(desc)
    if not sampled:
        beats += span(field(desc, "colptr") + 4 * first_vertex, 4 * num_vertex + 4)
    rows = field(desc, "coef") if sampled else field(desc, "rowidx")
    beats += span(rows + 4 * first_edge, 4 * num_edge)
    if coef_on:
        beats += span(field(desc, "coef") + 2 * first_edge, 2 * num_edge)
        if field(desc, "self_loop"):
            beats += span(field(desc, "selfcoef") + 2 * first_vertex, 2 * num_vertex)
    return beats


def keep_of(desc, cap, depth):
    """Free beats a read-limited load must leave for its interval to stay open."""
    unit = 64 * row_beats(desc) + 6
    return min(depth, (388 + unit * cap) // 64 + 16)


def plan_layer(desc, colptr, wu_cap, rate=0, depth=0x200):
    """Cut a layer into work units.

    Work units hold whole consecutive vertices, at most cap terms, never cross a multiple of
    V_MAX and keep their combination estimate to the limit, down to one group of 32 vertices.
    A read-limited context's units hold at most 64 vertices. A vertex over the cap is a hub,
    cut into pieces of cap - 1 real edges.
    """
    cap = layer_cap(desc, wu_cap, rate, depth)
    nv = field(desc, "nv")
    self_loop = field(desc, "self_loop")
    sampled = field(desc, "sampled")
    samples = field(desc, "samples")
    hidden = field(desc, "hidden") if field(desc, "mlp_next") else 0
    vmax = vmax_of(field(desc, "flen_in"), hidden)
    group_cost = estimates(desc, 0, 1)[1]
    limit = comb_limit(desc, cap)
    units = []

    def add(first_vertex, num_vertex, end_vertex, first_edge, num_edge, terms, hub=(0, 0, 0), grid_end=0):
        agg, comb = estimates(desc, terms, num_vertex)
        bound = read_bound(desc, first_vertex, num_vertex, first_edge, num_edge, terms)
        units.append(dict(first_vertex=first_vertex, num_vertex=num_vertex, end_vertex=end_vertex,
                          first_edge=first_edge, num_edge=num_edge, hub=hub[0], hub_first=hub[1],
                          hub_last=hub[2], layer_last=0, grid_end=grid_end, agg_est=agg,
                          agg_bound=int(agg >= comb), charge=max(agg, comb), rd_beats=bound,
                          rd_need=min(bound + 8, depth)))

    def start_edge(v):
        return samples * v if sampled else colptr[v]

    open_first = None
    open_terms = 0
    for v in range(nv):
        degree = samples if sampled else colptr[v + 1] - colptr[v]
        terms = degree + self_loop
        cell_start = v % vmax == 0
        open_count = 0 if open_first is None else v - open_first
        over_comb = open_count % 32 == 0 and (open_count // 32 + 1) * group_cost > limit
        over_vertices = rate != 0 and open_count == 64
        if open_first is not None and (terms > cap or open_terms + terms > cap or cell_start
                                       or over_comb or over_vertices):
            add(open_first, v - open_first, v, start_edge(open_first), start_edge(v) - start_edge(open_first),
                open_terms, grid_end=int(cell_start))
            open_first = None
            open_terms = 0
        if terms > cap:
            edge = start_edge(v)
            left = degree
            first = 1
            while left > 0:
                count = min(cap - 1, left)
                last = int(left == count)
                add(v, 1, v + 1 if last else v, edge, count, count + self_loop, hub=(1, first, last),
                    grid_end=int(last and (v + 1) % vmax == 0))
                edge += count
                left -= count
                first = 0
            continue
        if open_first is None:
            open_first = v
        open_terms += terms
    if open_first is not None:
        add(open_first, nv - open_first, nv, start_edge(open_first), start_edge(nv) - start_edge(open_first),
            open_terms, grid_end=int(nv % vmax == 0))
    units[-1]["layer_last"] = 1
    return units
