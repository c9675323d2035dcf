"""FP32 reference arithmetic for the unit tests, built on numpy.float32.

Results follow the library rules: round to nearest even (numpy), subnormal
operands and results flushed to zero of their sign, overflow saturated to the
largest finite magnitude.
"""
import numpy as np

F32 = np.float32
MIN_NORMAL = np.float32(2.0 ** -126)
MAX_FINITE = np.finfo(np.float32).max


def bits(value):
    return int(np.float32(value).view(np.uint32))


def from_bits(word):
    return np.uint32(word).view(np.float32)


def flush(value):
    value = np.float32(value)
    if np.isinf(value):
        return np.float32(np.copysign(MAX_FINITE, value))
    if value != 0 and abs(value) < MIN_NORMAL:
        return np.float32(np.copysign(0.0, value))
    return value


def add(a, b):
    with np.errstate(over="ignore", under="ignore"):
        return flush(flush(a) + flush(b))


def mul(a, b):
    with np.errstate(over="ignore", under="ignore"):
        return flush(flush(a) * flush(b))


def ldexp(a, shift):
    a = flush(a)
    if a == 0:
        return a
    with np.errstate(over="ignore", under="ignore"):
        return flush(np.float32(np.ldexp(np.float64(a), int(shift))))


def cmac(a, b, c, conj_a=False, conj_b=False, negate=False):
    """c +- a' * b' on complex64 values with the unit's operation order."""
    ar, ai = F32(a.real), F32(a.imag)
    br, bi = F32(b.real), F32(b.imag)
    if conj_a:
        ai = -ai
    if conj_b:
        bi = -bi
    m0 = mul(ar, br)
    m1 = mul(ai, -bi)
    m2 = mul(ar, bi)
    m3 = mul(ai, br)
    pr = add(m0, m1)
    pi = add(m2, m3)
    if negate:
        pr, pi = -pr, -pi
    return complex_f32(add(F32(c.real), pr), add(F32(c.imag), pi))


def complex_f32(re, im):
    out = np.empty(1, dtype=np.complex64)
    out.real[0] = re
    out.imag[0] = im
    return out[0]


def cbits(value):
    return (bits(np.float32(value.real)) << 32) | bits(np.float32(value.imag))


def from_cbits(word):
    return complex_f32(from_bits(word >> 32), from_bits(word & 0xFFFFFFFF))


def rsqrt_seed(x):
    """Seed as described for the unit: 1/sqrt(v) at the bin centre, 8 fraction bits."""
    word = bits(x)
    exponent = (word >> 23) & 0xFF
    fraction = (word >> 16) & 0x7F
    centre = 1.0 + (fraction + 0.5) / 128.0
    if exponent % 2 == 0:
        centre *= 2.0
    seed = min(round((2.0 / np.sqrt(centre) - 1.0) * 256.0), 255)
    seed_exponent = (380 - exponent) >> 1
    return from_bits((seed_exponent << 23) | (seed << 15))


def rsqrt(x, steps=2):
    x = flush(x)
    y = rsqrt_seed(x)
    half = ldexp(x, -1)
    for _ in range(steps):
        t = mul(y, y)
        t = mul(half, t)
        u = add(F32(1.5), -t)
        y = mul(y, u)
    return y


def to_fixed(x, width, frac):
    """Round to nearest even, saturate; returns (value, saturated)."""
    x = flush(x)
    scaled = np.round(np.float64(x) * 2.0 ** frac)
    low, high = -(2 ** (width - 1)), 2 ** (width - 1) - 1
    if scaled > high:
        return high, True
    if scaled < low:
        return low, True
    return int(scaled), False


def from_fixed(value, frac, scale=0):
    with np.errstate(over="ignore", under="ignore"):
        return flush(np.float32(np.ldexp(np.float64(value), scale - frac)))
