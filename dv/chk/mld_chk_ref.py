"""Checker reference arithmetic: FP32 adds and the exact threshold rule"""
import struct
from fractions import Fraction
import softfloatpy as sf

QNAN = 0x7FC00000


def f32(bits):
    return sf.Float32.from_bytes(struct.pack('>I', bits & 0xFFFFFFFF))


def bits32(value):
    return struct.unpack('>I', value.to_bytes())[0]


def is_nonfinite(bits):
    return ((bits >> 23) & 0xFF) == 0xFF


def fadd(a, b):
    """FP32 add, round to nearest even, canonical NaN"""
    result = bits32(sf.f32_add(f32(a), f32(b)))
    if is_nonfinite(result) and (result & 0x7FFFFF):
        return QNAN
    return result


def exact(bits):
    """Exact rational value of a finite FP32"""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0:
        value = Fraction(fraction, 1 << 149)
    else:
        value = Fraction(fraction | 0x800000, 1) * Fraction(2) ** (exponent - 150)
    return -value if bits >> 31 else value


def threshold(kappa, nterm, mag):
    return kappa * Fraction(1, 1 << 24) * abs(exact(mag)) + nterm * Fraction(1, 1 << 149)


def fp_check(x, y, mag, kappa, nterm, onesided=False):
    """Return (evaluable, passed) for one FP check"""
    if is_nonfinite(x) or is_nonfinite(y) or is_nonfinite(mag):
        return False, False
    difference = exact(x) - exact(y)
    if onesided and difference <= 0:
        return True, True
    return True, abs(difference) <= threshold(kappa, nterm, mag)


def interleaved_sum(values):
    """Four partial sums by index mod 4, combined as (S0+S1)+(S2+S3)"""
    partial = [0, 0, 0, 0]
    for index, value in enumerate(values):
        partial[index % 4] = fadd(partial[index % 4], value)
    return fadd(fadd(partial[0], partial[1]), fadd(partial[2], partial[3]))


def kappa_nterm(klen, mrows, rows, old_rule=False):
    """Kappa and n of a tile, or n = b with old_rule"""
    passes = -(-klen // rows)
    depth = max(mrows, 32)
    base = 4 * (klen + passes) + 2 * -(-depth // 4) + 8
    subnormal = 0 if old_rule else -(-klen * (depth + 3) // 2)
    return base + (base >> 4) + 1, base + subnormal


def fadd_up(a, b):
    """FP32 add rounded toward +infinity"""
    sf.set_rounding_mode(sf.RoundingMode.MAX)
    try:
        result = bits32(sf.f32_add(f32(a), f32(b)))
    finally:
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return result


def fma(a, b, c):
    """a * b + c rounded once to FP32"""
    result = bits32(sf.f32_mul_add(f32(a), f32(b), f32(c)))
    if is_nonfinite(result) and (result & 0x7FFFFF):
        return QNAN
    return result


def interleaved_sum_up(values):
    """Magnitude sum, four partial sums rounded up"""
    partial = [0, 0, 0, 0]
    for index, value in enumerate(values):
        partial[index % 4] = fadd_up(partial[index % 4], value)
    return fadd_up(fadd_up(partial[0], partial[1]), fadd_up(partial[2], partial[3]))


def from_fraction(value):
    """Exact FP32 bits of a rational that must be representable"""
    if value == 0:
        return 0
    sign = 0x80000000 if value < 0 else 0
    value = abs(value)
    exponent = 127
    while value >= 2:
        value /= 2
        exponent += 1
    while value < 1 and exponent > 1:
        value *= 2
        exponent -= 1
    if value < 1:
        significand = value * (1 << 23)
        assert significand.denominator == 1
        return sign | int(significand)
    significand = value * (1 << 23)
    assert significand.denominator == 1, 'not representable'
    return sign | (exponent << 23) | (int(significand) - (1 << 23))


def keep_bits(bits, width, round_up=False):
    """Cut an FP32 value to its top significand bits, toward zero or up in magnitude"""
    if bits & 0x7FFFFFFF == 0:
        return bits
    value = exact(bits)
    magnitude = abs(value)
    scale = Fraction(1)
    while magnitude * scale >= (1 << width):
        scale /= 2
    while magnitude * scale < (1 << (width - 1)):
        scale *= 2
    scaled = magnitude * scale
    kept = Fraction(scaled.numerator // scaled.denominator)
    if round_up and kept != scaled:
        kept += 1
    kept = kept / scale
    return from_fraction(-kept if value < 0 else kept)


def to_s32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value
