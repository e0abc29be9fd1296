# Reference model unit tests

import struct
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest
import scipy.sparse as sp

from model import arith, regs
from model.desc import Descriptor, decode, validate, validate_pair
from model.layer import (Graph, aggregate_bf16, aggregate_int8, combine_post_bf16,
                         combine_post_int8, compute_layer, completion_record, readout_bf16,
                         readout_int8, run_layer)
from graphs import batch_of_small, citation_like, power_law, uniform_degree


def bf16(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def f32(bits):
    return np.uint32(bits).view(np.float32)


# Rounding functions

@pytest.mark.parametrize("value, shift, expected", [
    (5, 1, 3), (-5, 1, -3), (3, 1, 2), (-3, 1, -2), (1, 2, 0), (2, 2, 1), (-2, 2, -1),
    (6, 2, 2), (-6, 2, -2), (7, 0, 7), ((1 << 46) + (1 << 45), 46, 2), (-(3 << 14), 15, -2),
])
def test_rshift_away_hand_cases(value, shift, expected):
    assert arith.rshift_away(value, shift) == expected
    assert arith.rshift_away(np.array([value]), shift)[0] == expected


def test_sat_and_recip():
    assert arith.sat(200, 8) == 127
    assert arith.sat(-200, 8) == -128
    assert arith.sat(1 << 40, 32) == (1 << 31) - 1
    assert arith.recip(1) == 1 << 32
    assert arith.recip(3) == 1431655765
    assert arith.recip(7) == 613566756


def test_bf16_rounding_hand_cases():
    # A tie rounds to the even mantissa, either way
    assert arith.f32_to_bf16(f32(0x3F808000)) == 0x3F80
    assert arith.f32_to_bf16(f32(0x3F818000)) == 0x3F82
    assert arith.f32_to_bf16(f32(0x3F808001)) == 0x3F81
    # Overflow past the largest finite BF16 gives infinity
    assert arith.f32_to_bf16(f32(0x7F7FFFFF)) == 0x7F80
    # NaN of any payload becomes the canonical one
    assert arith.f32_to_bf16(f32(0xFFC12345)) == 0x7FC0
    # Subnormal binary32 flushes to zero of its sign
    assert arith.f32_to_bf16(f32(0x80000100)) == 0x8000
    assert arith.bf16_to_f32(np.uint16(0x0001)).view(np.uint32) == 0


def test_bf16_rounding_matches_ml_dtypes():
    rng = np.random.default_rng(10)
    bits = rng.integers(0x00800000, 0x7F000000, size=20000, dtype=np.uint32)
    bits |= rng.integers(0, 2, size=bits.size, dtype=np.uint32) << 31
    values = bits.view(np.float32)
    expected = values.astype(ml_dtypes.bfloat16).view(np.uint16)
    assert np.array_equal(arith.f32_to_bf16(values), expected)


@pytest.mark.parametrize("n", [1, 2, 3, 5, 7, 10, 100, 1000, 4095, 65537, 16777215])
def test_fp32_recip_is_nearest(n):
    value = arith.fp32_recip(n)
    exact = Fraction(1, n)
    below = np.nextafter(value, np.float32(0))
    above = np.nextafter(value, np.float32(1))
    error = abs(Fraction(float(value)) - exact)
    assert error <= abs(Fraction(float(below)) - exact)
    assert error <= abs(Fraction(float(above)) - exact)


def test_fp32_ops_flush_and_canonical_nan():
    tiny = f32(0x00800000)
    assert arith.fmul(tiny, np.float32(0.5)).view(np.uint32) == 0
    assert arith.fmul(-tiny, np.float32(0.5)).view(np.uint32) == 0x80000000
    inf = np.float32(np.inf)
    assert arith.fadd(inf, -inf).view(np.uint32) == arith.FP32_CANON_NAN
    assert arith.fmax(np.float32(-0.0), np.float32(0.0)).view(np.uint32) == 0
    assert arith.fmin(np.float32(0.0), np.float32(-0.0)).view(np.uint32) == 0x80000000
    assert arith.fmax(np.float32(np.nan), np.float32(1.0)).view(np.uint32) == arith.FP32_CANON_NAN


# Descriptor

def _legal_descriptor():
    return Descriptor(agg=regs.AGG_SUM_COEF, self_loop=1, nv=300, flen_in=128, flen_out=128,
                      agg_mult=3, agg_shift=20, out_mult=5, out_shift=12, act=regs.ACT_RELU,
                      colptr=0x100, rowidx=0x2000, coef=0x8000, selfcoef=0xA002, x_in=0,
                      w=0, bias=0x4000, x_out=0x80, ro_ptr=0x40)


def test_descriptor_round_trip():
    desc = _legal_descriptor()
    raw = desc.encode()
    assert len(raw) == 64
    words = struct.unpack("<16I", raw)
    assert words[0] == 0x421  # SUM_COEF, self loop, ReLU
    assert words[1] == 300 | 20 << 24
    assert words[2] == 128 | 12 << 11 | 128 << 16
    assert decode(raw) == desc


@pytest.mark.parametrize("change, code", [
    ({"extra_bits": {0: 1 << 3}}, regs.FAULT_DESC_RSV),
    ({"extra_bits": {2: 1 << 31}}, regs.FAULT_DESC_RSV),
    ({"extra_bits": {6: 1 << 24}}, regs.FAULT_DESC_RSV),
    ({"agg": 5}, regs.FAULT_DESC_CODE),
    ({"sampled": 1, "samples": 4}, regs.FAULT_DESC_CODE),
    ({"chained": 1}, regs.FAULT_DESC_CODE),
    ({"x_in": 64}, regs.FAULT_DESC_ALIGN),
    ({"rowidx": 0x2002}, regs.FAULT_DESC_ALIGN),
    ({"selfcoef": 0xA001}, regs.FAULT_DESC_ALIGN),
    ({"flen_in": 1025}, regs.FAULT_DESC_RANGE),
    ({"flen_out": 0}, regs.FAULT_DESC_RANGE),
    ({"agg_shift": 48}, regs.FAULT_DESC_RANGE),
    ({"samples": 3}, regs.FAULT_DESC_RANGE),
    ({"readout": regs.RO_SUM, "ro_first": 10, "ro_last": 300}, regs.FAULT_DESC_RANGE),
    ({"mlp_next": 1, "hidden": 128}, regs.FAULT_DESC_CHAIN),
])
def test_validation_codes(change, code):
    assert validate(_legal_descriptor()) == regs.FAULT_NONE
    assert validate(_legal_descriptor().copy(**change)) == code


def test_validation_order_takes_first_row():
    desc = _legal_descriptor().copy(extra_bits={0: 1 << 3}, agg=6, x_in=3, flen_in=0)
    assert validate(desc) == regs.FAULT_DESC_RSV
    assert validate(desc.copy(extra_bits={})) == regs.FAULT_DESC_CODE


def test_chain_validation():
    first = _legal_descriptor().copy(mlp_next=1, hidden=64, flen_out=64)
    second = Descriptor(chained=1, nv=300, flen_in=64, flen_out=32)
    assert validate(first, second) == regs.FAULT_NONE
    assert validate(first, second.copy(flen_in=32)) == regs.FAULT_DESC_CHAIN
    assert validate(first, second.copy(chained=0)) == regs.FAULT_DESC_CHAIN
    assert validate(first, None) == regs.FAULT_DESC_CHAIN
    assert validate(first.copy(flen_out=32), second) == regs.FAULT_DESC_CHAIN
    assert validate_pair(first, second.copy(flen_in=2000)) == (regs.FAULT_DESC_RANGE, 1)
    assert validate_pair(first, second.copy(chained=0, agg=7)) == (regs.FAULT_DESC_CODE, 1)


def test_completion_record_layout():
    raw = completion_record(5, 17, 3)
    words = struct.unpack("<16I", raw)
    assert words[0] == 5 | 0x4357 << 16
    assert words[1] == 17 and words[2] == 3
    assert not any(words[3:])


# INT8 aggregation against sparse products

def _coef_graph(nv, seed):
    colptr, rowidx = citation_like(nv, 5.0, seed)
    rng = np.random.default_rng(seed)
    coef = rng.integers(-(1 << 15), 1 << 15, size=len(rowidx)).astype(np.int16)
    selfcoef = rng.integers(-(1 << 15), 1 << 15, size=nv).astype(np.int16)
    return Graph(nv, colptr, rowidx, coef=coef.view(np.uint16), selfcoef=selfcoef.view(np.uint16))


def _independent_h(acc, mult, shift):
    out = np.empty(acc.shape, dtype=np.int64)
    for index, value in np.ndenumerate(acc):
        scaled = int(value) * mult
        if shift:
            magnitude = (abs(scaled) + (1 << (shift - 1))) >> shift
            scaled = -magnitude if scaled < 0 else magnitude
        out[index] = max(-128, min(127, scaled))
    return out


def test_int8_sum_coef_matches_scipy():
    nv, flen = 300, 24
    graph = _coef_graph(nv, 7)
    rng = np.random.default_rng(8)
    x = rng.integers(-128, 128, size=(nv, flen)).astype(np.int8)
    desc = Descriptor(agg=regs.AGG_SUM_COEF, self_loop=1, nv=nv, flen_in=flen, agg_mult=3,
                      agg_shift=17)
    matrix = sp.csc_matrix((graph.coef.view(np.int16).astype(np.int64), graph.rowidx,
                            graph.colptr), shape=(nv, nv))
    matrix = matrix + sp.diags(graph.selfcoef.view(np.int16).astype(np.int64), dtype=np.int64)
    acc = matrix.T @ x.astype(np.int64)
    assert np.abs(acc).max() < 1 << 31
    assert np.array_equal(aggregate_int8(desc, graph, x), _independent_h(acc, 3, 17))


def test_int8_sum_and_mean_match_scipy():
    nv, flen = 200, 16
    colptr, rowidx = citation_like(nv, 4.0, 21)
    graph = Graph(nv, colptr, rowidx)
    rng = np.random.default_rng(22)
    x = rng.integers(-128, 128, size=(nv, flen)).astype(np.int8)
    ones = sp.csc_matrix((np.ones(len(rowidx), np.int64), rowidx, colptr), shape=(nv, nv))
    plain = (ones.T @ x.astype(np.int64))

    # SUM with a Q2.14 self weight of 1.25
    desc = Descriptor(agg=regs.AGG_SUM, self_loop=1, self_weight=int(1.25 * (1 << 14)), nv=nv,
                      flen_in=flen, agg_mult=1, agg_shift=15)
    acc = plain * (1 << 15) + x.astype(np.int64) * int(1.25 * (1 << 14)) * 2
    assert np.array_equal(aggregate_int8(desc, graph, x), _independent_h(acc, 1, 15))

    # MEAN without self loop, counting exactly the in-edges
    desc = Descriptor(agg=regs.AGG_MEAN, nv=nv, flen_in=flen, agg_mult=1, agg_shift=15)
    counts = np.diff(colptr.astype(np.int64))
    expected = np.zeros((nv, flen), dtype=np.int64)
    for vertex in range(nv):
        if counts[vertex]:
            for k in range(flen):
                numerator = int(plain[vertex, k]) * arith.recip(int(counts[vertex]))
                expected[vertex, k] = arith.rshift_away(numerator, 17)
    assert np.array_equal(aggregate_int8(desc, graph, x), _independent_h(expected, 1, 15))


def test_int8_mean_hand_case_and_empty_vertex():
    # Vertex 0 has in-edges from rows 1 and 2 (features 1 and 2), vertex 1 none
    graph = Graph(3, np.array([0, 2, 2, 2], np.uint32), np.array([1, 2], np.uint32))
    x = np.array([[0], [1], [2]], dtype=np.int8)
    desc = Descriptor(agg=regs.AGG_MEAN, nv=3, flen_in=1, agg_mult=1, agg_shift=15)
    # 3 / 2 = 1.5 rounds away from zero to 2
    assert aggregate_int8(desc, graph, x)[:, 0].tolist() == [2, 0, 0]


def test_int8_saturation_is_applied_per_term():
    # 600 terms of 127 saturate, then ten terms of -128 pull back from the limit
    sources = [1] * 600 + [2] * 10
    graph = Graph(3, np.array([0, 610, 610, 610], np.uint32), np.array(sources, np.uint32))
    x = np.array([[0], [127], [-128]], dtype=np.int8)
    desc = Descriptor(agg=regs.AGG_SUM, nv=3, flen_in=1, agg_mult=1, agg_shift=0)
    graph_h = aggregate_int8(desc.copy(agg_shift=24), graph, x)
    expected = ((1 << 31) - 1 - 10 * 128 * (1 << 15))
    assert graph_h[0, 0] == arith.sat(arith.rshift_away(expected, 24), 8)
    assert arith.rshift_away(expected, 24) == 125


def test_int8_max_min_all_negative():
    graph = Graph(2, np.array([0, 2, 2], np.uint32), np.array([0, 1], np.uint32))
    x = np.array([[-5, -100], [-7, -3]], dtype=np.int8)
    desc = Descriptor(agg=regs.AGG_MAX, nv=2, flen_in=2, agg_mult=1, agg_shift=15)
    assert aggregate_int8(desc, graph, x)[0].tolist() == [-5, -3]
    assert aggregate_int8(desc.copy(agg=regs.AGG_MIN), graph, x)[0].tolist() == [-7, -100]


# Combination and post processing against matmul

def test_int8_combination_matches_matmul():
    rng = np.random.default_rng(30)
    h = rng.integers(-128, 128, size=(40, 500)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(500, 96)).astype(np.int8)
    bias = rng.integers(-(1 << 20), 1 << 20, size=96).astype(np.int32)
    y = np.matmul(h.astype(np.float64), weights.astype(np.float64)).astype(np.int64)
    z = np.clip(y + bias, -(1 << 31), (1 << 31) - 1)
    expected = _independent_h(z, 7, 16)
    expected = np.maximum(expected, 0)
    assert np.array_equal(combine_post_int8(h, weights, bias, 7, 16, regs.ACT_RELU), expected)


def test_bf16_combination_matches_matmul_on_exact_values():
    # Small integers keep every binary32 sum exact, so the order cannot matter
    rng = np.random.default_rng(31)
    h = rng.integers(-8, 9, size=(20, 64)).astype(np.float32)
    weights = rng.integers(-8, 9, size=(64, 32)).astype(np.float32)
    bias = rng.integers(-100, 100, size=32).astype(np.float32)
    expected = np.matmul(h.astype(np.float64), weights.astype(np.float64)) + bias
    result = combine_post_bf16(bf16(h), bf16(weights), bias.view(np.uint32), regs.ACT_NONE)
    assert np.array_equal(result, bf16(expected.astype(np.float32)))


def test_bf16_relu_and_order_of_summation():
    # 2^24 + 1 - 2^24 depends on order in binary32
    h = bf16([[16777216.0, 1.0, -16777216.0]])
    weights = bf16([[1.0], [1.0], [1.0]])
    result = combine_post_bf16(h, weights, np.zeros(1, np.uint32), regs.ACT_NONE)
    assert result[0, 0] == 0
    negative = combine_post_bf16(bf16([[-3.0]]), bf16([[1.0]]), np.zeros(1, np.uint32),
                                 regs.ACT_RELU)
    assert negative[0, 0] == 0


def test_bf16_sum_matches_scipy_on_exact_values():
    nv, flen = 150, 8
    colptr, rowidx = citation_like(nv, 4.0, 40)
    graph = Graph(nv, colptr, rowidx)
    rng = np.random.default_rng(41)
    x = rng.integers(-16, 17, size=(nv, flen)).astype(np.float32)
    desc = Descriptor(agg=regs.AGG_SUM, fmt=regs.FMT_BF16, self_loop=1,
                      self_weight=int(bf16([2.0])[0]), nv=nv, flen_in=flen)
    ones = sp.csc_matrix((np.ones(len(rowidx)), rowidx, colptr), shape=(nv, nv))
    expected = ones.T @ x.astype(np.float64) + 2.0 * x
    assert np.array_equal(aggregate_bf16(desc, graph, bf16(x)),
                          bf16(np.asarray(expected, np.float32)))


def test_bf16_max_nan_infinity_and_signed_zero():
    graph = Graph(1, np.array([0, 3], np.uint32), np.array([0, 0, 0], np.uint32))
    desc = Descriptor(agg=regs.AGG_MAX, fmt=regs.FMT_BF16, nv=1, flen_in=1)
    cases = [
        ([-3.0, -1.0, -2.0], 0xBF80),
        ([-0.0, 0.0, -0.0], 0x0000),
        ([1.0, np.inf, 2.0], 0x7F80),
        ([1.0, np.nan, 2.0], 0x7FC0),
    ]
    for values, expected in cases:
        rows = bf16(values)
        graph3 = Graph(3, np.array([0, 3, 3, 3], np.uint32), np.array([0, 1, 2], np.uint32))
        x = rows.reshape(3, 1)
        assert aggregate_bf16(desc.copy(nv=3), graph3, x)[0, 0] == expected
    assert graph.nv == 1


def test_bf16_mean_uses_rounded_reciprocal():
    graph = Graph(4, np.array([0, 3, 3, 3, 3], np.uint32), np.array([1, 2, 3], np.uint32))
    x = bf16([[0.0], [1.0], [1.0], [2.0]])
    desc = Descriptor(agg=regs.AGG_MEAN, fmt=regs.FMT_BF16, nv=4, flen_in=1)
    expected = np.float32(4.0) * np.float32(Fraction(1, 3).__float__())
    assert aggregate_bf16(desc, graph, x)[0, 0] == bf16([expected])[0]
    assert aggregate_bf16(desc, graph, x)[1, 0] == 0


# Readout

def test_readout_hand_cases():
    o = np.array([[1, -128], [2, -128], [0, 5]], dtype=np.int8)
    assert readout_int8(o, regs.RO_SUM, 0, 1).tolist() == [3, -256]
    assert readout_int8(o, regs.RO_MEAN, 0, 1).tolist() == [2, -128]
    assert readout_int8(o, regs.RO_MAX, 0, 2).tolist() == [2, 5]
    values = bf16([[1.0], [2.0], [4.0]])
    assert readout_bf16(values, regs.RO_SUM, 0, 2)[0] == np.float32(7.0).view(np.uint32)
    assert readout_bf16(values, regs.RO_MAX, 1, 2)[0] == np.float32(4.0).view(np.uint32)


# Whole layer through a memory image

class _Image:
    def __init__(self):
        self.windows = [bytearray(1 << 20) for _ in range(4)]

    def put(self, window, offset, raw):
        self.windows[window][offset:offset + len(raw)] = raw

    def read(self, window, offset, length):
        return bytes(self.windows[window][offset:offset + length])


def test_run_layer_matches_compute_layer():
    nv, flen_in, flen_out = 120, 40, 24
    graph = _coef_graph(nv, 50)
    rng = np.random.default_rng(51)
    x = rng.integers(-128, 128, size=(nv, flen_in)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(flen_in, flen_out)).astype(np.int8)
    bias = rng.integers(-5000, 5000, size=flen_out).astype(np.int32)
    desc = Descriptor(agg=regs.AGG_SUM_COEF, self_loop=1, nv=nv, flen_in=flen_in,
                      flen_out=flen_out, agg_mult=200, agg_shift=22, out_mult=300,
                      out_shift=14, act=regs.ACT_RELU, readout=regs.RO_SUM, ro_first=3,
                      ro_last=90, colptr=0x100, rowidx=0x1000, coef=0x8000, selfcoef=0xC000,
                      x_in=0x80, w=0x100, bias=0x4000, x_out=0x200, ro_ptr=0x40)
    assert validate(desc) == regs.FAULT_NONE
    image = _Image()
    image.put(regs.WIN_GRAPH, desc.colptr, graph.colptr.astype("<u4").tobytes())
    image.put(regs.WIN_GRAPH, desc.rowidx, graph.rowidx.astype("<u4").tobytes())
    image.put(regs.WIN_GRAPH, desc.coef, graph.coef.astype("<u2").tobytes())
    image.put(regs.WIN_GRAPH, desc.selfcoef, graph.selfcoef.astype("<u2").tobytes())
    image.put(regs.WIN_FEAT_IN, desc.x_in, x.tobytes())
    image.put(regs.WIN_WEIGHTS, desc.w, weights.tobytes())
    image.put(regs.WIN_WEIGHTS, desc.bias, bias.astype("<i4").tobytes())
    result = run_layer(desc, image.read)
    outputs, readout = compute_layer(desc, graph, x, weights, bias)
    assert result.fault == regs.FAULT_NONE
    assert result.writes[0] == (desc.x_out, outputs.tobytes())
    assert result.writes[1] == (desc.ro_ptr, readout.astype("<i4").tobytes())
    assert outputs.max() > 0 and (outputs == 0).any()


@pytest.mark.parametrize("kind", ["colptr", "range", "order"])
def test_streaming_faults(kind):
    colptr = np.array([0, 2, 4, 5], np.uint32)
    rowidx = np.array([0, 2, 1, 2, 0], np.uint32)
    desc = Descriptor(agg=regs.AGG_SUM, nv=3, flen_in=1, flen_out=1, colptr=0x40, rowidx=0x80)
    if kind == "colptr":
        colptr[2] = 1
        expected = (regs.FAULT_COLPTR, 0x40 + 8)
    elif kind == "range":
        rowidx[3] = 3
        expected = (regs.FAULT_ROW_RANGE, 0x80 + 12)
    else:
        rowidx[3] = 0
        expected = (regs.FAULT_ROW_ORDER, 0x80 + 12)
    image = _Image()
    image.put(regs.WIN_GRAPH, 0x40, colptr.tobytes())
    image.put(regs.WIN_GRAPH, 0x80, rowidx.tobytes())
    result = run_layer(desc, image.read)
    assert (result.fault, result.fault_offset) == expected


# Generators

def test_generators_are_seeded_and_sorted():
    for colptr, rowidx in (citation_like(500, 4.0, 1), uniform_degree(256, 8, 3),
                           power_law(400, 6.0, hubs=1, hub_degree=900, seed=2)[:2],
                           batch_of_small(8, seed=4)[:2]):
        assert np.all(np.diff(colptr.astype(np.int64)) >= 0)
        for vertex in range(len(colptr) - 1):
            column = rowidx[colptr[vertex]:colptr[vertex + 1]]
            assert np.all(np.diff(column.astype(np.int64)) >= 0)
    assert np.array_equal(citation_like(300, 4.0, 9)[1], citation_like(300, 4.0, 9)[1])
    _, _, hubs = power_law(400, 6.0, hubs=2, hub_degree=900, seed=2)
    assert len(hubs) == 2


# Sampled layers and chains

def test_sampled_mean_matches_independent_count():
    nv, samples, flen = 60, 5, 8
    rng = np.random.default_rng(60)
    sidx = rng.integers(0, nv, size=nv * samples).astype(np.uint32)
    sidx[rng.random(nv * samples) < 0.3] = regs.SIDX_EMPTY
    sidx[:samples] = regs.SIDX_EMPTY
    x = rng.integers(-128, 128, size=(nv, flen)).astype(np.int8)
    desc = Descriptor(agg=regs.AGG_MEAN, sampled=1, samples=samples, nv=nv, flen_in=flen,
                      agg_mult=1, agg_shift=15)
    # A row that fills several slots counts once per slot
    matrix = np.zeros((nv, nv), dtype=np.int64)
    for slot, row in enumerate(sidx):
        if row != regs.SIDX_EMPTY:
            matrix[slot // samples, row] += 1
    sums = matrix @ x.astype(np.int64)
    counts = matrix.sum(axis=1)
    expected = np.zeros_like(sums)
    for vertex in range(nv):
        if counts[vertex]:
            for k in range(flen):
                expected[vertex, k] = arith.rshift_away(
                    int(sums[vertex, k]) * arith.recip(int(counts[vertex])), 17)
    graph = Graph(nv, None, None, sidx=sidx)
    assert np.array_equal(aggregate_int8(desc, graph, x), _independent_h(expected, 1, 15))
    assert not aggregate_int8(desc, graph, x)[0].any()


def test_chain_is_two_dense_layers():
    nv, flen_in, hidden, flen_out = 30, 20, 16, 8
    colptr, rowidx = citation_like(nv, 3.0, 70)
    rng = np.random.default_rng(71)
    x = rng.integers(-128, 128, size=(nv, flen_in)).astype(np.int8)
    weights = rng.integers(-128, 128, size=(flen_in, hidden)).astype(np.int8)
    weights2 = rng.integers(-128, 128, size=(hidden, flen_out)).astype(np.int8)
    bias = rng.integers(-1000, 1000, size=hidden).astype(np.int32)
    bias2 = rng.integers(-1000, 1000, size=flen_out).astype(np.int32)
    first = Descriptor(agg=regs.AGG_SUM, self_loop=1, self_weight=18022, nv=nv, flen_in=flen_in,
                       flen_out=hidden, hidden=hidden, mlp_next=1, agg_mult=1, agg_shift=18,
                       out_mult=3, out_shift=12, act=regs.ACT_RELU)
    second = Descriptor(chained=1, nv=nv, flen_in=hidden, flen_out=flen_out, out_mult=5,
                        out_shift=10)
    graph = Graph(nv, colptr, rowidx)
    outputs, readout = compute_layer(first, graph, x, weights, bias, second, weights2, bias2)
    hidden_rows = combine_post_int8(aggregate_int8(first, graph, x), weights, bias, 3, 12,
                                    regs.ACT_RELU)
    z = np.clip(hidden_rows.astype(np.float64) @ weights2.astype(np.float64) + bias2,
                -(1 << 31), (1 << 31) - 1).astype(np.int64)
    assert readout is None
    assert np.array_equal(outputs, _independent_h(z, 5, 10))


# BF16 post processing, chains, sampling and readout

def test_bf16_post_flushes_subnormal_bias_and_keeps_specials():
    # A subnormal bias is an operand of zero, so it leaves the smallest normal sum unchanged
    h = bf16([[1.0], [np.inf], [np.nan], [-1.0], [0.0]])
    weights = np.array([[0x0080, 0x3F80, 0x0000]], np.uint16)
    bias = np.array([0x00400000, 0x80000000, 0x80000000], np.uint32)
    result = combine_post_bf16(h, weights, bias, regs.ACT_NONE)
    assert result[0].tolist() == [0x0080, 0x3F80, 0x0000]
    # inf * 0 is NaN, and every NaN is the canonical one
    assert result[1].tolist() == [0x7F80, 0x7F80, 0x7FC0]
    assert result[2].tolist() == [0x7FC0] * 3
    # -1 * 0 + -0 stays -0 without ReLU and becomes +0 with it
    assert result[3][2] == 0x8000
    relu = combine_post_bf16(h, weights, bias, regs.ACT_RELU)
    assert relu[3].tolist() == [0, 0, 0]
    assert relu[2].tolist() == [0x7FC0] * 3


def _exact_bf16_chain(seed):
    nv, flen_in, hidden, flen_out = 40, 12, 8, 6
    colptr, rowidx = citation_like(nv, 3.0, seed)
    rng = np.random.default_rng(seed)
    x = rng.integers(-2, 3, size=(nv, flen_in)).astype(np.float32)
    weights = rng.integers(-1, 2, size=(flen_in, hidden)).astype(np.float32)
    weights2 = rng.integers(-1, 2, size=(hidden, flen_out)).astype(np.float32)
    bias = rng.integers(-8, 9, size=hidden).astype(np.float32)
    bias2 = rng.integers(-8, 9, size=flen_out).astype(np.float32)
    return nv, colptr, rowidx, x, weights, weights2, bias, bias2


def test_bf16_gin_chain_matches_float64():
    # Small integers and a self weight of 2 keep every step exact in BF16 and binary32
    nv, colptr, rowidx, x, weights, weights2, bias, bias2 = _exact_bf16_chain(80)
    first = Descriptor(agg=regs.AGG_SUM, fmt=regs.FMT_BF16, self_loop=1,
                       self_weight=int(bf16([2.0])[0]), nv=nv, flen_in=12, flen_out=8,
                       hidden=8, mlp_next=1, act=regs.ACT_RELU)
    second = Descriptor(chained=1, fmt=regs.FMT_BF16, nv=nv, flen_in=8, flen_out=6)
    assert validate(first, second) == regs.FAULT_NONE
    graph = Graph(nv, colptr, rowidx)
    outputs, readout = compute_layer(first, graph, bf16(x), bf16(weights), bias.view(np.uint32),
                                     second, bf16(weights2), bias2.view(np.uint32))
    ones = sp.csc_matrix((np.ones(len(rowidx)), rowidx, colptr), shape=(nv, nv))
    aggregated = ones.T @ x.astype(np.float64) + 2.0 * x
    hidden_rows = np.maximum(aggregated @ weights + bias, 0.0)
    expected = hidden_rows @ weights2 + bias2
    for stage in (aggregated, hidden_rows, expected):
        assert np.abs(stage).max() < 256
    assert readout is None
    assert np.array_equal(outputs, bf16(expected.astype(np.float32)))


def test_bf16_chain_rounds_hidden_rows_to_bf16():
    # 1 + 2^-9 is not a BF16 value, so the hidden row rounds to 1.0 before the second layer
    graph = Graph(1, np.array([0, 0], np.uint32), np.array([], np.uint32))
    first = Descriptor(agg=regs.AGG_SUM, fmt=regs.FMT_BF16, self_loop=1,
                       self_weight=int(bf16([1.0])[0]), nv=1, flen_in=1, flen_out=1, hidden=1,
                       mlp_next=1)
    second = Descriptor(chained=1, fmt=regs.FMT_BF16, nv=1, flen_in=1, flen_out=1)
    bias = np.array([np.float32(2.0 ** -9)]).view(np.uint32)
    outputs, _ = compute_layer(first, graph, bf16([[1.0]]), bf16([[1.0]]), bias, second,
                               bf16([[256.0]]), np.zeros(1, np.uint32))
    assert outputs[0, 0] == bf16([256.0])[0]


def _sampled_matrix(sidx, nv, samples, self_loop):
    rows = [slot // samples for slot, row in enumerate(sidx) if row != regs.SIDX_EMPTY]
    cols = [int(row) for row in sidx if row != regs.SIDX_EMPTY]
    matrix = sp.csr_matrix((np.ones(len(rows)), (rows, cols)), shape=(nv, nv))
    if self_loop:
        matrix = matrix + sp.identity(nv, format="csr")
    return matrix


def test_bf16_sampled_mean_matches_scipy():
    # Sums of small integers are exact, so only the one rounding of the mean remains
    nv, samples, flen = 50, 6, 5
    rng = np.random.default_rng(90)
    sidx = rng.integers(0, nv, size=nv * samples).astype(np.uint32)
    sidx[rng.random(nv * samples) < 0.3] = regs.SIDX_EMPTY
    sidx[samples:2 * samples] = regs.SIDX_EMPTY
    x = rng.integers(-20, 21, size=(nv, flen)).astype(np.float32)
    graph = Graph(nv, None, None, sidx=sidx)
    for self_loop in (0, 1):
        desc = Descriptor(agg=regs.AGG_MEAN, fmt=regs.FMT_BF16, sampled=1, samples=samples,
                          self_loop=self_loop, nv=nv, flen_in=flen)
        matrix = _sampled_matrix(sidx, nv, samples, self_loop)
        sums = matrix @ x.astype(np.float64)
        counts = np.asarray(matrix.sum(axis=1)).ravel().astype(int)
        expected = np.zeros((nv, flen), np.float32)
        for vertex in range(nv):
            if counts[vertex]:
                # A product of two binary32 values is exact in float64
                scale = float(arith.fp32_recip(int(counts[vertex])))
                expected[vertex] = (sums[vertex] * scale).astype(np.float32)
        result = aggregate_bf16(desc, graph, bf16(x))
        assert np.array_equal(result, bf16(expected))
        if not self_loop:
            assert not result[1].any()


def test_int8_sampled_sum_with_self_weight_matches_scipy():
    nv, samples, flen = 70, 4, 6
    rng = np.random.default_rng(91)
    sidx = rng.integers(0, nv, size=nv * samples).astype(np.uint32)
    sidx[rng.random(nv * samples) < 0.4] = regs.SIDX_EMPTY
    x = rng.integers(-128, 128, size=(nv, flen)).astype(np.int8)
    weight = int(round(1.1 * (1 << 14)))
    desc = Descriptor(agg=regs.AGG_SUM, sampled=1, samples=samples, self_loop=1,
                      self_weight=weight, nv=nv, flen_in=flen, agg_mult=1, agg_shift=15)
    matrix = _sampled_matrix(sidx, nv, samples, 0).astype(np.int64)
    acc = (matrix @ x.astype(np.int64)) * (1 << 15) + x.astype(np.int64) * weight * 2
    graph = Graph(nv, None, None, sidx=sidx)
    assert np.array_equal(aggregate_int8(desc, graph, x), _independent_h(acc, 1, 15))


def test_int8_mean_hub_of_2048_terms():
    # 2,048 terms of 100 must average to exactly 100, far past where Q16.15 sums would saturate
    nv = 2049
    for self_loop, count in ((0, 2048), (1, 2049)):
        colptr = np.zeros(nv + 1, np.uint32)
        colptr[nv] = 2048
        graph = Graph(nv, colptr, np.arange(2048, dtype=np.uint32))
        x = np.full((nv, 2), 100, np.int8)
        x[:, 1] = 127
        desc = Descriptor(agg=regs.AGG_MEAN, self_loop=self_loop, nv=nv, flen_in=2,
                          agg_mult=1, agg_shift=15)
        h = aggregate_int8(desc, graph, x)
        assert h[nv - 1].tolist() == [100, 127], count
        assert h[0].tolist() == ([100, 127] if self_loop else [0, 0])


def test_readouts_match_numpy():
    rng = np.random.default_rng(92)
    o = rng.integers(-128, 128, size=(40, 7)).astype(np.int8)
    rows = o[5:31].astype(np.int64)
    assert np.array_equal(readout_int8(o, regs.RO_SUM, 5, 30), rows.sum(axis=0))
    assert np.array_equal(readout_int8(o, regs.RO_MAX, 5, 30), rows.max(axis=0))
    mean = readout_int8(o, regs.RO_MEAN, 5, 30)
    for column, value in enumerate(mean):
        exact = Fraction(int(rows[:, column].sum()) * arith.recip(26), 1 << 32)
        assert abs(Fraction(int(value)) - exact) <= Fraction(1, 2)

    # BF16 readout of small integers is exact except for the mean's one rounding
    values = rng.integers(-50, 51, size=(40, 7)).astype(np.float32)
    raw = bf16(values)
    chosen = values[5:31].astype(np.float64)
    assert np.array_equal(readout_bf16(raw, regs.RO_SUM, 5, 30),
                          chosen.sum(axis=0).astype(np.float32).view(np.uint32))
    assert np.array_equal(readout_bf16(raw, regs.RO_MAX, 5, 30),
                          chosen.max(axis=0).astype(np.float32).view(np.uint32))
    expected_mean = (chosen.sum(axis=0) * float(arith.fp32_recip(26))).astype(np.float32)
    assert np.array_equal(readout_bf16(raw, regs.RO_MEAN, 5, 30), expected_mean.view(np.uint32))


def test_bf16_readout_max_specials():
    raw = bf16([[1.0, -0.0, -np.inf, 3.0], [np.inf, 0.0, -np.inf, np.nan], [2.0, -0.0, -5.0, 4.0]])
    assert readout_bf16(raw, regs.RO_MAX, 0, 2).tolist() == [0x7F800000, 0, 0xC0A00000,
                                                              arith.FP32_CANON_NAN]
    assert readout_bf16(raw, regs.RO_SUM, 0, 0).tolist() == [0x3F800000, 0x80000000,
                                                              0xFF800000, 0x40400000]
    assert readout_bf16(raw, regs.RO_SUM, 0, 1)[2] == 0xFF800000
    assert readout_bf16(raw, regs.RO_SUM, 0, 1)[3] == arith.FP32_CANON_NAN


def test_bf16_combination_matches_plain_binary32_loop():
    # Normal values only, so plain binary32 arithmetic and ml-dtypes rounding are an independent check
    rng = np.random.default_rng(93)
    h = bf16(rng.standard_normal((24, 70)))
    weights = bf16(rng.standard_normal((70, 40)) / 8.0)
    bias = (rng.standard_normal(40) * 0.1).astype(np.float32)
    h32 = (h.astype(np.uint32) << 16).view(np.float32)
    w32 = (weights.astype(np.uint32) << 16).view(np.float32)
    acc = h32[:, 0:1] * w32[0][None, :]
    for k in range(1, 70):
        acc = (acc + h32[:, k:k + 1] * w32[k][None, :]).astype(np.float32)
    z = (acc + bias[None, :]).astype(np.float32)
    for act in (regs.ACT_NONE, regs.ACT_RELU):
        expected = np.maximum(z, np.float32(0.0)) if act == regs.ACT_RELU else z
        expected = expected.astype(ml_dtypes.bfloat16).view(np.uint16)
        assert np.array_equal(combine_post_bf16(h, weights, bias.view(np.uint32), act), expected)
