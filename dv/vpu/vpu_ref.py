"""Reference model of the post-processor epilogue and staging layout."""

import numpy as np
import ml_dtypes

OFMT_INT8, OFMT_E4M3, OFMT_E5M2, OFMT_BF16, OFMT_INT32, OFMT_FP32 = range(6)
FMT_INT8, FMT_E4M3, FMT_E5M2, FMT_BF16 = range(4)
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


# Residual add, as the epilogue applies it for each output format

def widen_bits(value, ofmt):
    """FP32 bit pattern of an output-format element."""
    if ofmt == OFMT_BF16:
        return (value & 0xFFFF) << 16
    dtype = ml_dtypes.float8_e4m3fn if ofmt == OFMT_E4M3 else ml_dtypes.float8_e5m2
    number = np.array([value & 0xFF], dtype=np.uint8).view(dtype).astype(np.float32)[0]
    if np.isnan(number):
        return 0x7FC00000
    return int(np.array([number], dtype=np.float32).view(np.uint32)[0])


def f32_bits(value):
    value = np.float32(value)
    if np.isnan(value):
        return 0x7FC00000
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def int_epilogue_res(acc, bias, mult, shift, cfg, res):
    total = to_signed(acc + bias, 32)
    product = total * to_signed(mult, 32)
    value = shift_round_even(product, shift & 63) + to_signed(res, 8)
    value = max(-128, min(127, value))
    if cfg["relu"]:
        value = max(value, to_signed(cfg["zp"], 8))
    if cfg["clip"]:
        value = max(value, to_signed(cfg["clo"], 8))
        value = min(value, to_signed(cfg["chi"], 8))
    return value & 0xFF


def fp_epilogue_res(acc, bias, scale, cfg, res):
    with np.errstate(all="ignore"):
        value = np.float32(f32(acc) * f32(scale))
        value = np.float32(value + f32(bias))
        value = np.float32(value + f32(widen_bits(res, cfg["ofmt"])))
    return fp_convert(value, cfg)


def fp_convert(value, cfg):
    """ReLU and conversion of an FP32 value, as the end of fp_epilogue."""
    fake = dict(cfg)
    bits = f32_bits(value)
    return fp_epilogue(bits, 0x80000000, 0x3F800000, fake)


def lane_result_res(acc, bias, mult, shift, cfg, intm, res):
    fmt = cfg["ofmt"]
    if intm and fmt == OFMT_INT8:
        return int_epilogue_res(acc, bias, mult, shift, cfg, res)
    if not intm and fmt in (OFMT_E4M3, OFMT_E5M2, OFMT_BF16):
        return fp_epilogue_res(acc, bias, mult, cfg, res)
    if fmt == OFMT_FP32:
        with np.errstate(all="ignore"):
            return f32_bits(np.float32(f32(acc) + f32(res)))
    return (acc + res) & 0xFFFFFFFF


# Exact FP32 rounding for the window MAC chains

from fractions import Fraction  # noqa: E402

QNAN = 0x7FC00000
INF = 0x7F800000


def f32_value(bits):
    """(kind, value) of an FP32 pattern: kind is 'nan', 'inf' or 'num' (value a Fraction, sign kept for zero)."""
    sign = -1 if bits >> 31 else 1
    field = (bits >> 23) & 0xFF
    man = bits & 0x7FFFFF
    if field == 0xFF:
        return ("nan", None, sign) if man else ("inf", None, sign)
    if field == 0:
        return ("num", sign * Fraction(man, 1 << 149), sign)
    return ("num", sign * Fraction(man | 0x800000) * Fraction(2) ** (field - 150), sign)


def round_f32(value, zero_sign=1):
    """FP32 pattern of an exact rational, round to nearest even, overflow to infinity."""
    if value == 0:
        return 0 if zero_sign > 0 else 0x80000000
    sign = 0x80000000 if value < 0 else 0
    mag = abs(value)
    # Scale to an integer count of 2^-149 units, then keep 24 bits
    exp = mag.numerator.bit_length() - mag.denominator.bit_length()
    while Fraction(2) ** exp > mag:
        exp -= 1
    while Fraction(2) ** (exp + 1) <= mag:
        exp += 1
    lsb = max(exp - 23, -149)
    units = mag / Fraction(2) ** lsb
    whole = units.numerator // units.denominator
    rest = units - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    if whole == 0:
        return sign
    if whole >= 1 << 24:
        whole >>= 1
        lsb += 1
    if whole < 1 << 23:
        return sign | whole
    field = lsb + 150
    if field >= 255:
        return sign | INF
    return sign | (field << 23) | (whole & 0x7FFFFF)


def fma_chain(terms):
    """Chain of fused multiply-adds from +0; each term is (x_bits, w_bits) as FP32 patterns or None for a skip."""
    acc = 0
    for term in terms:
        if term is None:
            continue
        x_bits, w_bits, force_positive = term
        xk, xv, xs = f32_value(x_bits)
        wk, wv, ws = f32_value(w_bits)
        ak, av, asg = f32_value(acc)
        psign = 1 if force_positive else xs * ws
        if xk == "nan" or wk == "nan" or ak == "nan":
            acc = QNAN
            continue
        if (xk == "inf" and wk == "num" and wv == 0) or (wk == "inf" and xk == "num" and xv == 0):
            acc = QNAN
            continue
        if xk == "inf" or wk == "inf":
            if ak == "inf" and asg != psign:
                acc = QNAN
            else:
                acc = (0 if psign > 0 else 0x80000000) | INF
            continue
        if ak == "inf":
            continue
        product = abs(xv * wv) * psign
        if product == 0:
            if av == 0:
                acc = 0 if (psign > 0 or asg > 0) else 0x80000000
            continue
        acc = round_f32(av + product)
    return acc


def add_chain(values):
    """Chain of FP32 adds from +0 with round to nearest even."""
    acc = np.float32(0.0)
    with np.errstate(all="ignore"):
        for value in values:
            acc = np.float32(acc + f32(value))
    return f32_bits(acc)


def combine4(partials):
    """(S0 + S1) + (S2 + S3) of four FP32 partial sums."""
    with np.errstate(all="ignore"):
        low = np.float32(f32(partials[0]) + f32(partials[1]))
        high = np.float32(f32(partials[2]) + f32(partials[3]))
        return f32_bits(np.float32(low + high))


def identity_ok(left, right, mag, kappa, nterm):
    """Threshold test of the depthwise identity, exact. None when not evaluable."""
    lk, lv, _ = f32_value(left)
    rk, rv, _ = f32_value(right)
    mk, mv, _ = f32_value(mag)
    if lk != "num" or rk != "num" or mk != "num":
        return None
    bound = kappa * Fraction(1, 1 << 24) * abs(mv) + nterm * Fraction(1, 1 << 149)
    return abs(lv - rv) <= bound


def kappa_nterm(taps, ow):
    return 2 * taps + 2 * ((ow + 3) // 4) + 10, taps * (2 * ow + 2) + ow + 8


def avg_int(total, count):
    """Quotient rounded to nearest, ties to even, zero for no tap."""
    if count == 0:
        return 0
    quotient = shift_round_div(abs(total), count)
    return -quotient if total < 0 else quotient


def shift_round_div(num, den):
    quotient, rest = divmod(num, den)
    if 2 * rest > den or (2 * rest == den and quotient & 1):
        quotient += 1
    return quotient


RECIP = {count: f32_bits(np.float32(Fraction(1, count).numerator / Fraction(1, count).denominator))
         for count in range(1, 10)}
