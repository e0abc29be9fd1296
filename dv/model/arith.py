# Bit-exact arithmetic

import numpy as np

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
FP32_CANON_NAN = 0x7FC00000
BF16_CANON_NAN = 0x7FC0


# Integer rounding

def sat(x, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, low, high)
    return min(max(int(x), low), high)


def rshift_away(x, shift):
    if shift == 0:
        return x
    half = 1 << (shift - 1)
    if isinstance(x, np.ndarray):
        x = x.astype(np.int64)
        magnitude = (np.abs(x) + half) >> shift
        return np.where(x < 0, -magnitude, magnitude)
    x = int(x)
    magnitude = (abs(x) + half) >> shift
    return -magnitude if x < 0 else magnitude


def recip(n):
    return (1 << 32) // n


# Binary32 helpers

def f32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def bits_f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def canon(values):
    """Flush subnormals to signed zero and make every NaN the canonical one."""
    values = np.array(values, dtype=np.float32, copy=True)
    shape = values.shape
    values = values.reshape(-1)
    bits = values.view(np.uint32)
    exponent = (bits >> 23) & 0xFF
    subnormal = (exponent == 0) & ((bits & 0x7FFFFF) != 0)
    bits[subnormal] &= np.uint32(0x80000000)
    bits[np.isnan(values)] = FP32_CANON_NAN
    return values.reshape(shape)


def bf16_to_f32(raw):
    """Widen raw BF16 bit patterns (uint16) to binary32, flushing subnormal inputs."""
    raw = np.asarray(raw, dtype=np.uint32)
    return canon((raw << 16).view(np.float32))


def f32_to_bf16(values):
    """Round binary32 to BF16 bit patterns with round to nearest even."""
    values = canon(values)
    shape = values.shape
    values = values.reshape(-1)
    bits = values.view(np.uint32).astype(np.uint64)
    lsb = (bits >> 16) & 1
    rounded = ((bits + 0x7FFF + lsb) >> 16).astype(np.uint32)
    rounded[np.isnan(values)] = BF16_CANON_NAN
    exponent = (rounded >> 7) & 0xFF
    subnormal = (exponent == 0) & ((rounded & 0x7F) != 0)
    rounded[subnormal] &= np.uint32(0x8000)
    return rounded.astype(np.uint16).reshape(shape)


# Operands are flushed as well as results, because a raw FP32 bias can be subnormal
def fmul(a, b):
    with np.errstate(all="ignore"):
        return canon(canon(a) * canon(b))


def fadd(a, b):
    with np.errstate(all="ignore"):
        return canon(canon(a) + canon(b))


def fp32_recip(n):
    """fp32(1/n) rounded to nearest even, computed exactly with integers."""
    if n & (n - 1) == 0:
        return np.float32(1.0 / n)
    shift = 24 + n.bit_length() - 1
    quotient, remainder = divmod(1 << shift, n)
    if 2 * remainder > n or (2 * remainder == n and quotient & 1):
        quotient += 1
    return np.float32(quotient / (1 << shift))


# Ordered comparison for BF16 MAX and MIN

def _order_key(values):
    """Integer key that orders binary32 values with -0 below +0."""
    bits = f32_bits(values).astype(np.int64)
    return np.where(bits & 0x80000000, -(bits & 0x7FFFFFFF) - 1, bits)


def fmax(a, b):
    a = np.asarray(a, np.float32)
    b = np.asarray(b, np.float32)
    result = np.where(_order_key(b) > _order_key(a), b, a)
    result = np.where(np.isnan(a) | np.isnan(b), bits_f32(np.uint32(FP32_CANON_NAN)), result)
    return canon(result)


def fmin(a, b):
    a = np.asarray(a, np.float32)
    b = np.asarray(b, np.float32)
    result = np.where(_order_key(b) < _order_key(a), b, a)
    result = np.where(np.isnan(a) | np.isnan(b), bits_f32(np.uint32(FP32_CANON_NAN)), result)
    return canon(result)
