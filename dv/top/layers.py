# Layer recipes for the top-level tests

import ml_dtypes
import numpy as np

from graphs import batch_of_small, citation_like, power_law
from model import regs
from model.desc import Descriptor
from model.layer import Graph, aggregate_int8


def gcn_coefficients(colptr, rowidx, nv):
    """Symmetric GCN normalization 1 / sqrt(d_i d_j) in Q1.15, self loop included."""
    degree = np.diff(colptr.astype(np.int64)) + 1
    destinations = np.repeat(np.arange(nv), np.diff(colptr.astype(np.int64)))
    scale = 1.0 / np.sqrt(degree[rowidx.astype(np.int64)] * degree[destinations])
    coef = np.round(scale * 32767).astype(np.int16)
    selfcoef = np.round(32767.0 / degree).astype(np.int16)
    return coef.view(np.uint16), selfcoef.view(np.uint16)


def out_scale(h, weights, target=40.0):
    """Multiplier and shift that bring the layer's outputs to about +-target."""
    y = h.astype(np.int64) @ weights.astype(np.int64)
    spread = max(float(np.std(y)), 1.0)
    shift = 20
    mult = int(round(target / spread * (1 << shift)))
    while mult >= 1 << 16:
        shift -= 1
        mult = int(round(target / spread * (1 << shift)))
    return max(mult, 1), shift


def gcn_int8(env, context, nv, flen_in, flen_out, seed, graph=None, agg=regs.AGG_SUM_COEF,
             self_loop=1, act=regs.ACT_RELU, readout=regs.RO_NONE, graph_align=None,
             negative=False):
    """Place one INT8 GCN layer on a citation-like graph and return its descriptor."""
    rng = np.random.default_rng(seed)
    colptr, rowidx = citation_like(nv, 4.0, seed) if graph is None else graph
    coef, selfcoef = gcn_coefficients(colptr, rowidx, nv)
    low, high = (-128, 0) if negative else (-128, 128)
    features = rng.integers(low, high, size=(nv, flen_in)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(flen_in, flen_out)).astype(np.int8)
    bias = rng.integers(-20000, 20000, size=flen_out).astype(np.int32)
    desc = Descriptor(agg=agg, self_loop=self_loop, nv=nv, flen_in=flen_in, flen_out=flen_out,
                      agg_mult=3, agg_shift=16, act=act, readout=readout,
                      ro_first=0 if readout else 0, ro_last=nv - 1 if readout else 0,
                      self_weight=int(1.0 * (1 << 14)))
    graph_obj = Graph(nv, colptr, rowidx, coef=coef, selfcoef=selfcoef)
    h = aggregate_int8(desc, graph_obj, features)
    desc.out_mult, desc.out_shift = out_scale(h, weights)
    if agg != regs.AGG_SUM_COEF:
        coef = None
    if not (agg == regs.AGG_SUM_COEF and self_loop):
        selfcoef = None
    return env.layer(context, desc, colptr=colptr, rowidx=rowidx, coef=coef,
                     selfcoef=selfcoef, features=features, weights=weights,
                     bias=bias.astype("<i4"), graph_align=graph_align)


def powerlaw_int8(env, context, nv, flen_in, flen_out, seed, hubs=2, hub_degree=3000):
    colptr, rowidx, _ = power_law(nv, 6.0, hubs=hubs, hub_degree=hub_degree, seed=seed)
    return gcn_int8(env, context, nv, flen_in, flen_out, seed, graph=(colptr, rowidx))


NEGATIVE_ZERO_BF16 = 0x8000
NEGATIVE_ZERO_FP32 = 0x80000000


def _bf16(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def bf16_layer(env, context, nv, flen_in, flen_out, seed, agg=regs.AGG_SUM_COEF, specials=False,
               graph=None, self_loop=1, act=regs.ACT_RELU, readout=regs.RO_NONE):
    """Place one BF16 layer; with specials, some features are NaN, infinite or negative zero."""
    rng = np.random.default_rng(seed)
    colptr, rowidx = citation_like(nv, 4.0, seed) if graph is None else graph
    coef, selfcoef = gcn_coefficients(colptr, rowidx, nv)
    coef = _bf16(coef.view(np.int16) / 32768.0)
    selfcoef = _bf16(selfcoef.view(np.int16) / 32768.0)
    features = rng.standard_normal((nv, flen_in)).astype(np.float32)
    if specials:
        features[rng.integers(0, nv, 6), rng.integers(0, flen_in, 6)] = np.nan
        features[rng.integers(0, nv, 6), rng.integers(0, flen_in, 6)] = np.inf
        features[rng.integers(0, nv, 6), rng.integers(0, flen_in, 6)] = -np.inf
        features[rng.integers(0, nv, 20), rng.integers(0, flen_in, 20)] = -0.0
        features[:, 0] = -np.abs(features[:, 0]) - 1.0
    weights = (rng.standard_normal((flen_in, flen_out)) / np.sqrt(flen_in)).astype(np.float32)
    bias = rng.standard_normal(flen_out).astype(np.float32) * 0.1
    desc = Descriptor(agg=agg, fmt=regs.FMT_BF16, self_loop=self_loop, nv=nv, flen_in=flen_in,
                      flen_out=flen_out, act=act, readout=readout,
                      ro_last=nv - 1 if readout else 0, self_weight=int(_bf16([1.0])[0]))
    with_coef = agg == regs.AGG_SUM_COEF
    return env.layer(context, desc, colptr=colptr, rowidx=rowidx,
                     coef=coef if with_coef else None,
                     selfcoef=selfcoef if with_coef and self_loop else None,
                     features=_bf16(features), weights=_bf16(weights), bias=bias.view(np.uint32))


def gin_chain_int8(env, context, nv, flen_in, hidden, flen_out, seed, eps=0.1):
    """Place a GIN pair: SUM with a (1 + eps) self weight, chained into a second MLP layer."""
    rng = np.random.default_rng(seed)
    colptr, rowidx = citation_like(nv, 4.0, seed)
    features = rng.integers(-128, 128, size=(nv, flen_in)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(flen_in, hidden)).astype(np.int8)
    bias = rng.integers(-20000, 20000, size=hidden).astype("<i4")
    weights2 = rng.integers(-128, 128, size=(hidden, flen_out)).astype(np.int8)
    bias2 = rng.integers(-2000, 2000, size=flen_out).astype("<i4")
    first = Descriptor(agg=regs.AGG_SUM, self_loop=1, self_weight=int(round((1 + eps) * (1 << 14))),
                       nv=nv, flen_in=flen_in, flen_out=hidden, hidden=hidden, mlp_next=1,
                       agg_mult=1, agg_shift=18, act=regs.ACT_RELU)
    h = aggregate_int8(first, Graph(nv, colptr, rowidx), features)
    first.out_mult, first.out_shift = out_scale(h, weights)
    first = env.layer(context, first, colptr=colptr, rowidx=rowidx, features=features,
                      weights=weights, bias=bias)
    second = Descriptor(chained=1, nv=nv, flen_in=hidden, flen_out=flen_out, act=regs.ACT_NONE,
                        out_mult=1, out_shift=12)
    second = env.layer(context, second, weights=weights2, bias=bias2)
    return [first, second]


def gin_chain_bf16(env, context, nv, flen_in, hidden, flen_out, seed, eps=0.1):
    """Place a BF16 GIN pair with a (1 + eps) self weight rounded to BF16."""
    rng = np.random.default_rng(seed)
    colptr, rowidx = citation_like(nv, 4.0, seed)
    features = rng.standard_normal((nv, flen_in)).astype(np.float32)
    weights = (rng.standard_normal((flen_in, hidden)) / np.sqrt(flen_in)).astype(np.float32)
    bias = (rng.standard_normal(hidden) * 0.1).astype(np.float32)
    weights2 = (rng.standard_normal((hidden, flen_out)) / np.sqrt(hidden)).astype(np.float32)
    bias2 = (rng.standard_normal(flen_out) * 0.1).astype(np.float32)
    first = Descriptor(agg=regs.AGG_SUM, fmt=regs.FMT_BF16, self_loop=1,
                       self_weight=int(_bf16([1.0 + eps])[0]), nv=nv, flen_in=flen_in,
                       flen_out=hidden, hidden=hidden, mlp_next=1, act=regs.ACT_RELU)
    first = env.layer(context, first, colptr=colptr, rowidx=rowidx, features=_bf16(features),
                      weights=_bf16(weights), bias=bias.view(np.uint32))
    second = Descriptor(chained=1, fmt=regs.FMT_BF16, nv=nv, flen_in=hidden, flen_out=flen_out,
                        act=regs.ACT_NONE)
    second = env.layer(context, second, weights=_bf16(weights2), bias=bias2.view(np.uint32))
    return [first, second]


def gin_chain(env, context, nv, flen_in, hidden, flen_out, seed, fmt=regs.FMT_INT8, eps=0.1):
    build = gin_chain_bf16 if fmt == regs.FMT_BF16 else gin_chain_int8
    return build(env, context, nv, flen_in, hidden, flen_out, seed, eps)


def readout_bf16(env, context, seed, mode=regs.RO_SUM, graph_index=None):
    """Place a BF16 layer over a batch of small graphs with a readout over one graph."""
    colptr, rowidx, ranges = batch_of_small(12, seed=seed)
    nv = len(colptr) - 1
    desc = bf16_layer(env, context, nv, 64, 32, seed, graph=(colptr, rowidx), agg=regs.AGG_SUM,
                      act=regs.ACT_NONE, readout=mode)
    first, last = ranges[len(ranges) // 2 if graph_index is None else graph_index]
    return desc.copy(ro_first=first, ro_last=last)


def negative_zero_readouts(env, context, seed, flen_in=64, flen_out=32, graphs=6):
    """Place a BF16 layer whose middle graph of a batch has only -0 output rows, and read it out.

    Features of that graph are -0, weights are positive and the bias is -0, so every
    product, sum and output of its vertices is -0 while the other graphs give other values.
    Returns the descriptors (SUM over the graph, SUM over its first vertex alone, MEAN over
    the graph), each with its own output rows and readout row, and the graph's range.
    """
    rng = np.random.default_rng(seed)
    colptr, rowidx, ranges = batch_of_small(graphs, seed=seed)
    nv = len(colptr) - 1
    first, last = ranges[len(ranges) // 2]
    features = _bf16(rng.standard_normal((nv, flen_in)))
    features[first:last + 1] = NEGATIVE_ZERO_BF16
    weights = _bf16(np.abs(rng.standard_normal((flen_in, flen_out))) / 8 + 1 / 64)
    bias = np.full(flen_out, NEGATIVE_ZERO_FP32, dtype=np.uint32)
    desc = Descriptor(agg=regs.AGG_SUM, fmt=regs.FMT_BF16, self_loop=1, nv=nv, flen_in=flen_in,
                      flen_out=flen_out, act=regs.ACT_NONE, readout=regs.RO_SUM, ro_first=first,
                      ro_last=last, self_weight=int(_bf16([1.0])[0]))
    desc = env.layer(context, desc, colptr=colptr, rowidx=rowidx, features=features,
                     weights=weights, bias=bias)
    descs = [desc]
    for mode, low, high in ((regs.RO_SUM, first, first), (regs.RO_MEAN, first, last)):
        descs.append(desc.copy(
            readout=mode, ro_first=low, ro_last=high,
            x_out=env.alloc(context, regs.WIN_FEAT_OUT, nv * flen_out * desc.esize),
            ro_ptr=env.alloc(context, regs.WIN_FEAT_OUT, 4 * flen_out)))
    return descs, (first, last)


def readout_int8(env, context, seed, mode=regs.RO_SUM):
    """Place a layer over a batch of small graphs with a readout over one graph's vertices."""
    colptr, rowidx, ranges = batch_of_small(12, seed=seed)
    nv = len(colptr) - 1
    desc = gcn_int8(env, context, nv, 64, 32, seed, graph=(colptr, rowidx), agg=regs.AGG_SUM,
                    readout=mode)
    first, last = ranges[len(ranges) // 2]
    return desc.copy(ro_first=first, ro_last=last)


def sample_index(rng, nv, samples):
    """Sample slots with about a quarter empty, vertex 0 with none and vertex 1 with all."""
    sidx = rng.integers(0, nv, size=nv * samples).astype(np.uint32)
    sidx[rng.random(nv * samples) < 0.25] = regs.SIDX_EMPTY
    sidx[:samples] = regs.SIDX_EMPTY
    sidx[samples:2 * samples] = rng.integers(0, nv, size=samples)
    return sidx


def sampled_bf16(env, context, nv, samples, flen_in, flen_out, seed, agg=regs.AGG_MEAN):
    """Place a BF16 GraphSage layer over sampled neighbors, with empty slots."""
    rng = np.random.default_rng(seed)
    sidx = sample_index(rng, nv, samples)
    features = rng.standard_normal((nv, flen_in)).astype(np.float32)
    weights = (rng.standard_normal((flen_in, flen_out)) / np.sqrt(flen_in)).astype(np.float32)
    bias = (rng.standard_normal(flen_out) * 0.1).astype(np.float32)
    desc = Descriptor(agg=agg, fmt=regs.FMT_BF16, sampled=1, samples=samples, self_loop=1,
                      nv=nv, flen_in=flen_in, flen_out=flen_out, act=regs.ACT_RELU,
                      self_weight=int(_bf16([1.0])[0]))
    return env.layer(context, desc, sidx=sidx, features=_bf16(features), weights=_bf16(weights),
                     bias=bias.view(np.uint32))


def sampled_layer(env, context, nv, samples, flen_in, flen_out, seed, fmt=regs.FMT_INT8,
                  agg=regs.AGG_MEAN):
    if fmt == regs.FMT_BF16:
        return sampled_bf16(env, context, nv, samples, flen_in, flen_out, seed, agg)
    return sampled_mean_int8(env, context, nv, samples, flen_in, flen_out, seed, agg)


def sampled_mean_int8(env, context, nv, samples, flen_in, flen_out, seed, agg=regs.AGG_MEAN):
    """Place a GraphSage layer: MEAN over sampled neighbors, with empty slots."""
    rng = np.random.default_rng(seed)
    sidx = sample_index(rng, nv, samples)
    features = rng.integers(-128, 128, size=(nv, flen_in)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(flen_in, flen_out)).astype(np.int8)
    bias = rng.integers(-20000, 20000, size=flen_out).astype("<i4")
    desc = Descriptor(agg=agg, sampled=1, samples=samples, self_loop=1, nv=nv,
                      flen_in=flen_in, flen_out=flen_out, agg_mult=1, agg_shift=15,
                      act=regs.ACT_RELU, self_weight=1 << 14 if agg == regs.AGG_SUM else 0)
    h = aggregate_int8(desc, Graph(nv, None, None, sidx=sidx), features)
    desc.out_mult, desc.out_shift = out_scale(h, weights)
    return env.layer(context, desc, sidx=sidx, features=features, weights=weights, bias=bias)


def int8_layer_on_rows(env, context, graph, flen_in, flen_out, seed, x_in=None,
                       agg=regs.AGG_SUM_COEF, self_loop=1):
    """Place an INT8 layer with random Q1.15 coefficients of both signs.

    With x_in given, the new feature rows are written over the rows already at that feat_in
    offset, so a later layer reads the same row numbers at the same addresses.
    """
    rng = np.random.default_rng(seed)
    colptr, rowidx = graph
    nv = len(colptr) - 1
    coef = rng.integers(-32768, 32768, len(rowidx)).astype(np.int16).view(np.uint16)
    selfcoef = rng.integers(-32768, 32768, nv).astype(np.int16).view(np.uint16)
    features = rng.integers(-128, 128, size=(nv, flen_in)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(flen_in, flen_out)).astype(np.int8)
    bias = rng.integers(-20000, 20000, size=flen_out).astype("<i4")
    shift = 16 if agg in (regs.AGG_SUM, regs.AGG_SUM_COEF) else 15
    desc = Descriptor(agg=agg, self_loop=self_loop, nv=nv, flen_in=flen_in, flen_out=flen_out,
                      agg_mult=1, agg_shift=shift, act=regs.ACT_RELU,
                      self_weight=int(1.25 * (1 << 14)))
    h = aggregate_int8(desc, Graph(nv, colptr, rowidx, coef=coef, selfcoef=selfcoef), features)
    desc.out_mult, desc.out_shift = out_scale(h, weights)
    with_coef = agg == regs.AGG_SUM_COEF
    desc = env.layer(context, desc, colptr=colptr, rowidx=rowidx,
                     coef=coef if with_coef else None,
                     selfcoef=selfcoef if with_coef and self_loop else None,
                     weights=weights, bias=bias)

    # Write the rows at their own offset, or over the rows of an earlier layer
    if x_in is None:
        desc.x_in = env.place(context, regs.WIN_FEAT_IN, features)
    else:
        env.put(context, regs.WIN_FEAT_IN, x_in, features.tobytes())
        desc.x_in = x_in
    return desc
