"""Reference numerics for the array tests."""

import ml_dtypes
import numpy as np
import softfloatpy as sf

INT8, E4M3, E5M2, BF16, FP32, INT16 = 0, 1, 2, 3, 4, 5
FORMAT_NAMES = {INT8: "int8", E4M3: "e4m3", E5M2: "e5m2", BF16: "bf16", FP32: "fp32", INT16: "int16"}
STORAGE_BITS = {INT8: 8, E4M3: 8, E5M2: 8, BF16: 16, FP32: 32, INT16: 16}
QNAN = 0x7FC00000


def to_f32_bits(fmt, bits):
    """Widen one stored FP element to FP32 bits with ml_dtypes."""
    if fmt == E4M3:
        value = np.array([bits], dtype=np.uint8).view(ml_dtypes.float8_e4m3fn)
    elif fmt == E5M2:
        value = np.array([bits], dtype=np.uint8).view(ml_dtypes.float8_e5m2)
    elif fmt == BF16:
        value = np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16)
    elif fmt == FP32:
        return bits & 0xFFFFFFFF
    else:
        raise ValueError(fmt)
    return int(value.astype(np.float32).view(np.uint32)[0])


def to_int(fmt, bits):
    width = STORAGE_BITS[fmt]
    bits &= (1 << width) - 1
    return bits - (1 << width) if bits >> (width - 1) else bits


def f32(bits):
    return sf.Float32.from_bytes((bits & 0xFFFFFFFF).to_bytes(4, "big"))


def f32_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def mac(int_mode, fa, abits, fb, bbits, absa, absb, skip, acc):
    """One multiply-accumulate step of a PE, acc is the 32-bit partial sum."""
    if skip:
        return acc
    if int_mode:
        a = to_int(fa, abits)
        b = to_int(fb, bbits)
        if absa:
            a = abs(a)
        if absb:
            b = abs(b)
        return (acc + a * b) & 0xFFFFFFFF
    a = to_f32_bits(fa, abits)
    b = to_f32_bits(fb, bbits)
    if absa:
        a &= 0x7FFFFFFF
    if absb:
        b &= 0x7FFFFFFF
    return f32_bits(sf.f32_mul_add(f32(a), f32(b), f32(acc)))


def is_nan_f32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0
