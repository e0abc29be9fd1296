# Graph generators

import numpy as np


def to_csc(sources, destinations, nv, keep_multi=False):
    """Return (colptr, rowidx) as uint32 with rows ascending within each column."""
    sources = np.asarray(sources, dtype=np.int64)
    destinations = np.asarray(destinations, dtype=np.int64)
    order = np.lexsort((sources, destinations))
    sources = sources[order]
    destinations = destinations[order]
    if not keep_multi and len(sources):
        distinct = np.ones(len(sources), dtype=bool)
        distinct[1:] = (sources[1:] != sources[:-1]) | (destinations[1:] != destinations[:-1])
        sources = sources[distinct]
        destinations = destinations[distinct]
    counts = np.bincount(destinations, minlength=nv)
    colptr = np.zeros(nv + 1, dtype=np.uint32)
    colptr[1:] = np.cumsum(counts)
    return colptr, sources.astype(np.uint32)


def citation_like(nv, avg_degree=4.0, seed=1):
    """Undirected citation-style graph: each paper cites a few earlier, mostly nearby, papers."""
    rng = np.random.default_rng(seed)
    sources = []
    destinations = []
    degree = np.ones(nv)
    for paper in range(1, nv):
        count = min(paper, rng.geometric(2.0 / avg_degree))
        # Mix recent papers with popular ones
        recent = rng.integers(max(0, paper - 64), paper, size=count)
        weights = degree[:paper] / degree[:paper].sum()
        popular = rng.choice(paper, size=count, p=weights)
        cited = np.where(rng.random(count) < 0.5, recent, popular)
        for target in np.unique(cited):
            sources += [paper, target]
            destinations += [target, paper]
            degree[target] += 1
            degree[paper] += 1
    return to_csc(sources, destinations, nv)


def power_law(nv, avg_degree=8.0, exponent=2.1, hubs=2, hub_degree=6000, seed=2):
    """Directed graph with Zipf in-degrees and a few hub destinations."""
    rng = np.random.default_rng(seed)
    raw = rng.zipf(exponent, size=nv).astype(np.float64)
    in_degree = np.minimum(np.round(raw * avg_degree / raw.mean()), nv - 1).astype(np.int64)
    hub_vertices = rng.choice(nv, size=hubs, replace=False) if hubs else np.array([], np.int64)
    in_degree[hub_vertices] = hub_degree
    sources = []
    destinations = []
    for vertex in range(nv):
        count = int(in_degree[vertex])
        if count == 0:
            continue
        rows = rng.integers(0, nv, size=count)
        sources.append(rows)
        destinations.append(np.full(count, vertex))
    sources = np.concatenate(sources) if sources else np.array([], np.int64)
    destinations = np.concatenate(destinations) if destinations else np.array([], np.int64)
    colptr, rowidx = to_csc(sources, destinations, nv, keep_multi=True)
    return colptr, rowidx, np.sort(hub_vertices)


def uniform_degree(nv, degree=8, seed=3):
    """Every vertex has the same in-degree from uniformly drawn distinct sources."""
    rng = np.random.default_rng(seed)
    sources = np.concatenate([rng.choice(nv, size=degree, replace=False) for _ in range(nv)])
    destinations = np.repeat(np.arange(nv), degree)
    return to_csc(sources, destinations, nv)


def varied_degree(nv, most=16, seed=7):
    """Every vertex has 0 to most in-edges, drawn uniformly, from distinct uniform sources."""
    rng = np.random.default_rng(seed)
    degrees = rng.integers(0, most + 1, size=nv)
    sources = [rng.choice(nv, size=int(degree), replace=False) for degree in degrees]
    destinations = np.repeat(np.arange(nv), degrees)
    return to_csc(np.concatenate(sources), destinations, nv)


def batch_of_small(num_graphs=16, min_size=4, max_size=24, edge_probability=0.3, seed=4):
    """Block-diagonal batch of small undirected graphs, with each graph's vertex range."""
    rng = np.random.default_rng(seed)
    sources = []
    destinations = []
    ranges = []
    base = 0
    for _ in range(num_graphs):
        size = int(rng.integers(min_size, max_size + 1))
        upper = np.triu(rng.random((size, size)) < edge_probability, 1)
        # Chain every graph so none is disconnected
        upper[np.arange(size - 1), np.arange(1, size)] = True
        rows, cols = np.nonzero(upper)
        sources += list(rows + base) + list(cols + base)
        destinations += list(cols + base) + list(rows + base)
        ranges.append((base, base + size - 1))
        base += size
    colptr, rowidx = to_csc(sources, destinations, base)
    return colptr, rowidx, ranges


def growing_reach(nv, degree=4, lead=256, seed=5):
    """Vertex v takes degree distinct in-edges from rows below min(nv, v + lead).

    A row r is first used by destination r - lead + 1, so the rows a layer reads late are
    known from the vertex order.
    """
    rng = np.random.default_rng(seed)
    sources = []
    destinations = []
    for vertex in range(nv):
        reach = min(nv, vertex + lead)
        count = min(degree, reach)
        sources.append(rng.choice(reach, size=count, replace=False))
        destinations.append(np.full(count, vertex))
    return to_csc(np.concatenate(sources), np.concatenate(destinations), nv)


def spread_columns(nv, groups, degree=10, rows=None, seed=6):
    """Columns in each (first, count) of groups take degree distinct rows drawn over rows.

    rows is (low, high) and defaults to the whole layer. Every other column is empty.
    """
    rng = np.random.default_rng(seed)
    low, high = (0, nv) if rows is None else rows
    sources = []
    destinations = []
    for first, count in groups:
        for vertex in range(first, first + count):
            sources.append(low + rng.choice(high - low, size=degree, replace=False))
            destinations.append(np.full(degree, vertex))
    return to_csc(np.concatenate(sources), np.concatenate(destinations), nv)
