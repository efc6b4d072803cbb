"""Reference model of the post-processor epilogue and staging layout."""

import numpy as np
import ml_dtypes

OFMT_INT8, OFMT_E4M3, OFMT_E5M2, OFMT_BF16, OFMT_INT32, OFMT_FP32 = range(6)
OUT_BYTES = {OFMT_INT8: 1, OFMT_E4M3: 1, OFMT_E5M2: 1, OFMT_BF16: 2, OFMT_INT32: 4, OFMT_FP32: 4}


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def shift_round_even(value, shift):
    """Arithmetic right shift with round to nearest even."""
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def int_epilogue(acc, bias, mult, shift, cfg):
    total = to_signed(acc + bias, 32)
    product = total * to_signed(mult, 32)
    value = shift_round_even(product, shift & 63) + to_signed(cfg["zp"], 8)
    value = max(-128, min(127, value))
    if cfg["relu"]:
        value = max(value, to_signed(cfg["zp"], 8))
    if cfg["clip"]:
        value = max(value, to_signed(cfg["clo"], 8))
        value = min(value, to_signed(cfg["chi"], 8))
    return value & 0xFF


def f32(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def bits16(value, dtype):
    return int(np.array([value], dtype=np.float32).astype(dtype).view(np.uint16)[0])


def bits8(value, dtype):
    return int(np.array([value], dtype=np.float32).astype(dtype).view(np.uint8)[0])


def fp_epilogue(acc, bias, scale, cfg):
    with np.errstate(all="ignore"):
        value = np.float32(f32(acc) * f32(scale))
        value = np.float32(value + f32(bias))
    if cfg["relu"] and not np.isnan(value) and np.signbit(value):
        value = np.float32(0.0)
    sign = 1 if np.signbit(value) else 0
    fmt = cfg["ofmt"]
    if fmt == OFMT_BF16:
        if np.isnan(value):
            return 0x7FC0
        if np.isinf(value):
            return (sign << 15) | 0x7F80
        out = bits16(value, ml_dtypes.bfloat16)
        if (out & 0x7FFF) == 0x7F80:
            out = (sign << 15) | 0x7F7F
        return out
    if fmt == OFMT_E4M3:
        if np.isnan(value):
            return 0x7F
        if np.isinf(value) or abs(float(value)) >= 464.0:
            return (sign << 7) | 0x7E
        return bits8(value, ml_dtypes.float8_e4m3fn)
    if np.isnan(value):
        return 0x7E
    if np.isinf(value):
        return (sign << 7) | 0x7C
    out = bits8(value, ml_dtypes.float8_e5m2)
    if (out & 0x7F) == 0x7C:
        out = (sign << 7) | 0x7B
    return out


def lane_result(acc, bias, mult, shift, cfg, intm):
    fmt = cfg["ofmt"]
    if intm and fmt == OFMT_INT8:
        return int_epilogue(acc, bias, mult, shift, cfg)
    if not intm and fmt in (OFMT_E4M3, OFMT_E5M2, OFMT_BF16):
        return fp_epilogue(acc, bias, mult, cfg)
    return acc & 0xFFFFFFFF


REC_WORDS = 1024


def dump_words(tile):
    """Words the checker sends for a tile, in its index order."""
    if tile["dump"] and tile["chken"]:
        return 2 * tile["mrows"] + 2 * tile["ncols"] + 3
    return 0


def dump_record(words, mrows, ncols, dcols):
    """Place the checker's words into the 1024-word record, zero elsewhere."""
    record = [0] * REC_WORDS
    csum_col = words[:mrows]
    mag_col = words[mrows:2 * mrows]
    csum_row = words[2 * mrows:2 * mrows + ncols + 1]
    mag_row = words[2 * mrows + ncols + 1:]
    assert len(mag_row) == ncols + 2
    for i, word in enumerate(csum_col):
        record[i] = word
    for i, word in enumerate(mag_col):
        record[256 + i] = word
    for column, word in enumerate(csum_row[:ncols]):
        record[512 + column] = word
    record[512 + dcols] = csum_row[ncols]
    for column, word in enumerate(mag_row[:ncols]):
        record[576 + column] = word
    record[576 + dcols] = mag_row[ncols]
    record[576 + dcols + 1] = mag_row[ncols + 1]
    return record


def expected_writes(tile, cfg):
    blocks = 2 if (tile["n0"] % 32) + tile["ncols"] > 32 else 1
    halves = 2 if cfg["ofmt"] in (OFMT_INT32, OFMT_FP32) else 1
    return tile["mrows"] * blocks * halves + (64 if dump_words(tile) else 0)
