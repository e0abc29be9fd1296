# Transaction-level layer model

from dataclasses import dataclass, field

import numpy as np

from . import arith, regs
from .arith import rshift_away, sat


@dataclass
class Graph:
    """CSC edges of one layer and the order in which each destination applies them."""

    nv: int
    colptr: np.ndarray
    rowidx: np.ndarray
    coef: np.ndarray = None
    selfcoef: np.ndarray = None
    sidx: np.ndarray = None


@dataclass
class LayerResult:
    fault: int = regs.FAULT_NONE
    fault_offset: int = 0
    fault_window: int = regs.WIN_GRAPH
    # (window offset, bytes) of every write, in the feat_out window
    writes: list = field(default_factory=list)
    outputs: np.ndarray = None
    readout: np.ndarray = None


# Term order per destination

def destination_terms(desc, graph, vertex):
    """Ordered (source row, is_self, coefficient index) terms of one destination."""
    terms = []
    if desc.sampled:
        base = desc.samples * vertex
        slots = graph.sidx[base:base + desc.samples]
        rows = sorted((int(row), slot) for slot, row in enumerate(slots)
                      if int(row) != regs.SIDX_EMPTY)
        terms = [(row, False, base + slot) for row, slot in rows]
    else:
        first = int(graph.colptr[vertex]) - int(graph.colptr[0])
        last = int(graph.colptr[vertex + 1]) - int(graph.colptr[0])
        terms = [(int(graph.rowidx[edge]), False, edge) for edge in range(first, last)]
    if desc.self_loop:
        position = 0
        while position < len(terms) and terms[position][0] < vertex:
            position += 1
        terms.insert(position, (vertex, True, vertex))
    return terms


# INT8 aggregation

def _saturating_sum(terms):
    partial = np.cumsum(terms, axis=0)
    if partial.min() >= arith.INT32_MIN and partial.max() <= arith.INT32_MAX:
        return partial[-1]
    acc = terms[0].copy()
    for term in terms[1:]:
        acc = sat(acc + term, 32)
    return acc


def aggregate_int8(desc, graph, features):
    """Return the INT8 activations h (nv x flen_in) that enter the array."""
    x = features.astype(np.int64)
    coef = None if graph.coef is None else graph.coef.astype(np.int16).astype(np.int64)
    selfcoef = None if graph.selfcoef is None else graph.selfcoef.astype(np.int16).astype(np.int64)
    self_weight = int(np.int16(np.uint16(desc.self_weight)))
    h = np.zeros((desc.nv, desc.flen_in), dtype=np.int64)

    for vertex in range(desc.nv):
        terms = destination_terms(desc, graph, vertex)
        if not terms:
            continue
        rows = x[[row for row, _, _ in terms]]

        # Scale each term into Q16.15
        if desc.agg == regs.AGG_SUM:
            scale = np.array([self_weight * 2 if is_self else 1 << 15
                              for _, is_self, _ in terms], dtype=np.int64)
        elif desc.agg == regs.AGG_SUM_COEF:
            scale = np.array([selfcoef[index] if is_self else coef[index]
                              for _, is_self, index in terms], dtype=np.int64)
        elif desc.agg == regs.AGG_MEAN:
            scale = np.ones(len(terms), dtype=np.int64)
        else:
            scale = np.full(len(terms), 1 << 15, dtype=np.int64)
        values = rows * scale[:, None]

        # Reduce the terms
        if desc.agg == regs.AGG_MAX:
            acc = values.max(axis=0)
        elif desc.agg == regs.AGG_MIN:
            acc = values.min(axis=0)
        else:
            acc = _saturating_sum(values)
        if desc.agg == regs.AGG_MEAN:
            acc = rshift_away(acc * arith.recip(len(terms)), 17)
        h[vertex] = acc

    h = sat(rshift_away(h * desc.agg_mult, desc.agg_shift), 8)
    return h


# BF16 aggregation

def aggregate_bf16(desc, graph, features):
    """Return the BF16 activations h as raw uint16 (nv x flen_in)."""
    x = arith.bf16_to_f32(features)
    coef = None if graph.coef is None else arith.bf16_to_f32(graph.coef)
    selfcoef = None if graph.selfcoef is None else arith.bf16_to_f32(graph.selfcoef)
    self_weight = arith.bf16_to_f32(np.uint16(desc.self_weight))
    result = np.zeros((desc.nv, desc.flen_in), dtype=np.float32)

    for vertex in range(desc.nv):
        terms = destination_terms(desc, graph, vertex)
        if not terms:
            continue
        acc = None
        for row, is_self, index in terms:
            term = x[row]
            if desc.agg == regs.AGG_SUM and is_self:
                term = arith.fmul(term, self_weight)
            elif desc.agg == regs.AGG_SUM_COEF:
                term = arith.fmul(term, selfcoef[index] if is_self else coef[index])
            if acc is None:
                acc = term
            elif desc.agg == regs.AGG_MAX:
                acc = arith.fmax(acc, term)
            elif desc.agg == regs.AGG_MIN:
                acc = arith.fmin(acc, term)
            else:
                acc = arith.fadd(acc, term)
        if desc.agg == regs.AGG_MEAN:
            acc = arith.fmul(acc, arith.fp32_recip(len(terms)))
        result[vertex] = acc

    return arith.f32_to_bf16(result)


# Combination and post processing

def combine_post_int8(h, weights, bias, out_mult, out_shift, act):
    y = h.astype(np.int64) @ weights.astype(np.int64)
    z = sat(y + bias.astype(np.int64)[None, :], 32)
    o = sat(rshift_away(z * out_mult, out_shift), 8)
    if act == regs.ACT_RELU:
        o = np.maximum(o, 0)
    return o.astype(np.int8)


def combine_post_bf16(h, weights, bias, act):
    h32 = arith.bf16_to_f32(h)
    w32 = arith.bf16_to_f32(weights)
    y = arith.fmul(h32[:, 0:1], w32[0][None, :])
    for k in range(1, h.shape[1]):
        y = arith.fadd(y, arith.fmul(h32[:, k:k + 1], w32[k][None, :]))
    z = arith.fadd(y, arith.bits_f32(np.asarray(bias, np.uint32))[None, :])
    if act == regs.ACT_RELU:
        negative = (z < 0) | ((z == 0) & np.signbit(z))
        z = np.where(negative & ~np.isnan(z), np.float32(0.0), z).astype(np.float32)
    return arith.f32_to_bf16(z)


# Readout

def readout_int8(o, mode, first, last):
    rows = o[first:last + 1].astype(np.int64)
    if mode == regs.RO_MAX:
        return rows.max(axis=0)
    acc = np.zeros(rows.shape[1], dtype=np.int64)
    for row in rows:
        acc = sat(acc + row, 32)
    if mode == regs.RO_MEAN:
        count = last - first + 1
        acc = np.array([rshift_away(int(value) * arith.recip(count), 32) for value in acc],
                       dtype=np.int64)
    return acc


def readout_bf16(o, mode, first, last):
    rows = arith.bf16_to_f32(o[first:last + 1])
    acc = rows[0]
    for row in rows[1:]:
        acc = arith.fmax(acc, row) if mode == regs.RO_MAX else arith.fadd(acc, row)
    if mode == regs.RO_MEAN:
        acc = arith.fmul(acc, arith.fp32_recip(last - first + 1))
    return arith.f32_bits(acc)


# Whole layer from arrays

def compute_layer(desc, graph, features, weights, bias, chained=None, weights2=None, bias2=None):
    """Return (outputs, readout row) for a validated descriptor and fault-free graph.

    INT8 arrays are signed integers and BF16 arrays raw uint16 (bias as raw uint32).
    """
    if desc.fmt == regs.FMT_INT8:
        h = aggregate_int8(desc, graph, features)
        o = combine_post_int8(h, weights, bias, desc.out_mult, desc.out_shift, desc.act)
        if chained is not None:
            o = combine_post_int8(o, weights2, bias2, chained.out_mult, chained.out_shift,
                                  chained.act)
        readout = None
        if desc.readout != regs.RO_NONE:
            readout = readout_int8(o, desc.readout, desc.ro_first, desc.ro_last)
        return o, readout
    h = aggregate_bf16(desc, graph, features)
    o = combine_post_bf16(h, weights, bias, desc.act)
    if chained is not None:
        o = combine_post_bf16(o, weights2, bias2, chained.act)
    readout = None
    if desc.readout != regs.RO_NONE:
        readout = readout_bf16(o, desc.readout, desc.ro_first, desc.ro_last)
    return o, readout


# Whole layer from a memory image

def _read_array(read, window, offset, count, dtype):
    itemsize = np.dtype(dtype).itemsize
    return np.frombuffer(read(window, offset, count * itemsize), dtype=dtype).copy()


def load_graph(desc, read):
    """Read the edge arrays and apply the streaming checks.

    Returns (graph, None) or (None, (fault, graph offset)). When a graph holds
    several faults the model reports the first in colptr then edge order.
    """
    graph_win = regs.WIN_GRAPH
    if desc.sampled:
        sidx = _read_array(read, graph_win, desc.coef, desc.nv * desc.samples, "<u4")
        for slot, row in enumerate(sidx):
            if row != regs.SIDX_EMPTY and row >= desc.nv:
                return None, (regs.FAULT_ROW_RANGE, desc.coef + 4 * slot)
        graph = Graph(desc.nv, None, None, sidx=sidx)
    else:
        colptr = _read_array(read, graph_win, desc.colptr, desc.nv + 1, "<u4")
        for vertex in range(desc.nv):
            if colptr[vertex + 1] < colptr[vertex]:
                return None, (regs.FAULT_COLPTR, desc.colptr + 4 * (vertex + 1))
        first_edge = int(colptr[0])
        num_edges = int(colptr[desc.nv]) - first_edge
        rowidx = _read_array(read, graph_win, desc.rowidx + 4 * first_edge, num_edges, "<u4")
        for vertex in range(desc.nv):
            previous = -1
            for edge in range(int(colptr[vertex]), int(colptr[vertex + 1])):
                row = int(rowidx[edge - first_edge])
                address = desc.rowidx + 4 * edge
                if row >= desc.nv:
                    return None, (regs.FAULT_ROW_RANGE, address)
                if row < previous:
                    return None, (regs.FAULT_ROW_ORDER, address)
                previous = row
        coef = None
        if desc.agg == regs.AGG_SUM_COEF:
            coef = _read_array(read, graph_win, desc.coef + 2 * first_edge, num_edges, "<u2")
        graph = Graph(desc.nv, colptr, rowidx, coef=coef)
    if desc.agg == regs.AGG_SUM_COEF and desc.self_loop:
        graph.selfcoef = _read_array(read, graph_win, desc.selfcoef, desc.nv, "<u2")
    return graph, None


def _load_dense(desc, read, flen_in, flen_out, w_offset, bias_offset):
    if desc.fmt == regs.FMT_INT8:
        weights = _read_array(read, regs.WIN_WEIGHTS, w_offset, flen_in * flen_out, "i1")
        bias = _read_array(read, regs.WIN_WEIGHTS, bias_offset, flen_out, "<i4")
    else:
        weights = _read_array(read, regs.WIN_WEIGHTS, w_offset, flen_in * flen_out, "<u2")
        bias = _read_array(read, regs.WIN_WEIGHTS, bias_offset, flen_out, "<u4")
    return weights.reshape(flen_in, flen_out), bias


def run_layer(desc, read, chained=None):
    """Run one validated layer (or chain) against a memory image.

    read(window, offset, length) returns the bytes at a window offset.
    """
    graph, fault = load_graph(desc, read)
    if fault is not None:
        return LayerResult(fault=fault[0], fault_offset=fault[1], fault_window=regs.WIN_GRAPH)

    feature_type = "i1" if desc.fmt == regs.FMT_INT8 else "<u2"
    features = _read_array(read, regs.WIN_FEAT_IN, desc.x_in, desc.nv * desc.flen_in,
                           feature_type).reshape(desc.nv, desc.flen_in)
    weights, bias = _load_dense(desc, read, desc.flen_in, desc.flen_out, desc.w, desc.bias)
    weights2 = bias2 = None
    final = desc
    if chained is not None:
        weights2, bias2 = _load_dense(desc, read, chained.flen_in, chained.flen_out,
                                      chained.w, chained.bias)
        final = chained

    outputs, readout = compute_layer(desc, graph, features, weights, bias, chained,
                                     weights2, bias2)
    result = LayerResult(outputs=outputs, readout=readout)
    result.writes.append((final.x_out, outputs.tobytes() if desc.fmt == regs.FMT_INT8
                          else outputs.astype("<u2").tobytes()))
    if readout is not None:
        raw = (readout.astype("<i4").tobytes() if desc.fmt == regs.FMT_INT8
               else readout.astype("<u4").tobytes())
        result.writes.append((desc.ro_ptr, raw))
    return result


# Completion record

def completion_record(ctx, ring_index, done_count, status=0):
    words = [0] * 16
    words[0] = (ctx & 7) | (status & 0xFF) << 8 | regs.CQ_MAGIC << 16
    words[1] = ring_index & 0xFFFF
    words[2] = done_count & 0xFFFFFFFF
    return np.array(words, dtype="<u4").tobytes()
