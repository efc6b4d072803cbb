#!/usr/bin/env python3
"""Write post-processor test tiles and their expected staging bytes."""

import argparse
import random
import struct
from fractions import Fraction

import ml_dtypes
import numpy as np

import vpu_ref as ref

SLOTS = 4
OPK_GEMM, OPK_CONV, OPK_DW, OPK_POOL = range(4)
RES_BASE = 0xE000


def put_bytes(memory, addr, value, count):
    """Merge bytes into the word-addressed scratchpad image."""
    for b in range(count):
        word = (addr + b) & ~3
        shift = 8 * ((addr + b) & 3)
        old = memory.get(word, 0)
        memory[word] = (old & ~(0xFF << shift)) | (((value >> (8 * b)) & 0xFF) << shift)


def residual_value(rng, ofmt):
    if ofmt == ref.OFMT_INT8:
        return rng.getrandbits(8)
    if ofmt == ref.OFMT_INT32:
        return rng.getrandbits(32) if rng.random() < 0.3 else rng.randint(-3000, 3000) & 0xFFFFFFFF
    if ofmt == ref.OFMT_FP32:
        return fp_bits(rng, rng.choice(["small", "wide", "tiny"]))
    if ofmt == ref.OFMT_BF16:
        return fp_bits(rng, "small") >> 16
    return rng.getrandbits(8)


def fp_bits(rng, kind):
    """Draw an FP32 pattern from a mix of ordinary and awkward values."""
    pick = rng.random()
    if pick < 0.04:
        return rng.choice([0x7FC00000, 0x7F800000, 0xFF800000, 0x00000000, 0x80000000])
    if pick < 0.10:
        return rng.getrandbits(23) | (rng.getrandbits(1) << 31)
    if pick < 0.18:
        return rng.getrandbits(32)
    scale = {"small": 1.0, "wide": 1e4, "tiny": 1e-38, "huge": 1e6}[kind]
    value = np.float32(rng.uniform(-1.0, 1.0) * scale)
    return struct.unpack("<I", struct.pack("<f", value))[0]


def scale_bits(rng, ofmt):
    pick = rng.random()
    if pick < 0.05:
        return rng.choice([0x00000000, 0x7F800000, 0x00400000])
    if ofmt == ref.OFMT_E4M3:
        magnitude = 10 ** rng.uniform(-4, 3)
    elif ofmt == ref.OFMT_E5M2:
        magnitude = 10 ** rng.uniform(-6, 5)
    else:
        magnitude = 10 ** rng.uniform(-30, 30)
    value = np.float32(magnitude * rng.choice([-1.0, 1.0]))
    return struct.unpack("<I", struct.pack("<f", value))[0]


def make_tile(rng, dcols, index, slot, tag, base):
    # Every fifth group has long byte-wide tiles that can use up the credits
    long_rows = (index // SLOTS) % 5 == 2
    intm = rng.random() < 0.45
    if intm:
        ofmt = ref.OFMT_INT8 if long_rows else rng.choice([ref.OFMT_INT8, ref.OFMT_INT8, ref.OFMT_INT32])
    elif long_rows:
        ofmt = rng.choice([ref.OFMT_E4M3, ref.OFMT_E5M2])
    else:
        ofmt = rng.choice([ref.OFMT_E4M3, ref.OFMT_E5M2, ref.OFMT_BF16, ref.OFMT_FP32])
    cfg = {
        "ofmt": ofmt,
        "relu": rng.random() < 0.4,
        "clip": intm and rng.random() < 0.4,
        "zp": rng.getrandbits(8),
        "clo": rng.getrandbits(8),
        "chi": rng.getrandbits(8),
    }
    if cfg["clip"] and ref.to_signed(cfg["clo"], 8) > ref.to_signed(cfg["chi"], 8):
        cfg["clo"], cfg["chi"] = cfg["chi"], cfg["clo"]
    ncols = rng.choice([dcols, dcols, dcols - 1, rng.randint(1, dcols)])
    n0 = rng.randint(0, 3) * 32 + rng.choice([0, 0, rng.randint(0, 31)])
    mrows = 40 if long_rows else rng.choice([1, 2, 3, 7, rng.randint(1, 24)])
    dump = rng.random() < 0.3
    res = not long_rows and rng.random() < 0.4
    if res:
        mrows = min(mrows, 8)
    tile = {
        "slot": slot, "tag": tag, "intm": intm, "n0": n0, "ncols": ncols, "mrows": mrows,
        "dump": dump, "chken": dump or rng.random() < 0.5,
        "sbase": base, "pbase": 0xC000 + slot * 0x800,
        "poison": index % 11 == 5, "mismatch": index % 13 == 7,
        "res": res, "rofs": RES_BASE + slot * 0x800 - base, "opk": OPK_GEMM,
        "fmta": ref.FMT_INT8 if intm else ref.FMT_BF16,
    }
    tile["fmtb"] = tile["fmta"]

    # Parameters of every column in the groups the tile touches
    params = {}
    kind = rng.choice(["small", "wide", "tiny", "huge"])
    for group in range(n0 // 32, n0 // 32 + 2):
        for column in range(32):
            gaddr = tile["pbase"] + group * 384 + column * 4
            if intm:
                params[gaddr] = rng.getrandbits(32) if rng.random() < 0.2 else rng.randint(-5000, 5000) & 0xFFFFFFFF
                params[gaddr + 128] = rng.getrandbits(32) if rng.random() < 0.3 else rng.randint(1, 1 << 20)
                params[gaddr + 256] = rng.randint(0, 63) | (rng.getrandbits(8) << 8)
            else:
                params[gaddr] = fp_bits(rng, kind)
                params[gaddr + 128] = scale_bits(rng, ofmt)
                params[gaddr + 256] = rng.getrandbits(32)
    fetched = ofmt in ((ref.OFMT_INT8,) if intm else (ref.OFMT_E4M3, ref.OFMT_E5M2, ref.OFMT_BF16))
    obytes = ref.OUT_BYTES[ofmt]
    image = mrows * 32 * obytes
    resid = {}
    if res:
        for r in range(mrows):
            for j in range(ncols):
                place = (n0 % 32) + j
                resid[(r, j)] = residual_value(rng, ofmt)
                addr = base + tile["rofs"] + (place // 32) * image + r * 32 * obytes + (place % 32) * obytes
                put_bytes(params, addr, resid[(r, j)], obytes)
    if tile["poison"] and res and rng.random() < 0.5:
        r = rng.randrange(mrows)
        place = (n0 % 32) + rng.randrange(ncols)
        addr = base + tile["rofs"] + (place // 32) * image + r * 32 * obytes + (place % 32) * obytes
        tile["poison_addr"] = addr & ~3
    elif tile["poison"] and fetched:
        column = n0 + rng.randint(0, ncols - 1)
        tile["poison_addr"] = tile["pbase"] + (column // 32) * 384 + (column % 32) * 4
    else:
        tile["poison_addr"] = 0

    # Accumulator rows and expected outputs
    rows = []
    for _ in range(mrows):
        if intm:
            row = [rng.getrandbits(32) if rng.random() < 0.2 else rng.randint(-200000, 200000) & 0xFFFFFFFF
                   for _ in range(dcols)]
        else:
            row = [fp_bits(rng, kind) for _ in range(dcols)]
        rows.append(row)

    expect = {}
    for r, row in enumerate(rows):
        for j in range(ncols):
            column = n0 + j
            gaddr = tile["pbase"] + (column // 32) * 384 + (column % 32) * 4
            if res:
                value = ref.lane_result_res(row[j], params[gaddr], params[gaddr + 128],
                                            params[gaddr + 256] & 63, cfg, intm, resid[(r, j)])
            else:
                value = ref.lane_result(row[j], params[gaddr], params[gaddr + 128],
                                        params[gaddr + 256] & 63, cfg, intm)
            place = (n0 % 32) + j
            addr = base + (place // 32) * image + r * 32 * obytes + (place % 32) * obytes
            for b in range(obytes):
                expect[addr + b] = (value >> (8 * b)) & 0xFF

    # Record after both images, sometimes a few lines further out
    tile["dbase"] = 2 * image + (64 * rng.randint(1, 8) if rng.random() < 0.25 else 0)
    words = [rng.getrandbits(32) for _ in range(ref.dump_words(tile))]
    dump_base = base + tile["dbase"]
    if words:
        record = ref.dump_record(words, mrows, ncols, dcols)
        for offset, word in enumerate(record):
            for b in range(4):
                expect[dump_base + 4 * offset + b] = (word >> (8 * b)) & 0xFF
    regions = [(base, base + 2 * image), (dump_base, dump_base + 4096)]
    return tile, cfg, params, rows, words, expect, regions


# Window tiles: pooling and depthwise convolution streamed as mld_feed sends them

WK_DATA, WK_WSUM, WK_WABS, WK_ONES = range(4)
WOP_SKIP = 1 << 36
WOP_NAN = 1 << 35
WOP_INF = 1 << 34
WOP_SIGN = 1 << 33


def wide_fp(bits):
    """Wide operand of an FP32 pattern: sig * 2^(exp - 176) with a 24-bit sig."""
    sign = WOP_SIGN if bits >> 31 else 0
    field = (bits >> 23) & 0xFF
    man = bits & 0x7FFFFF
    if field == 0xFF:
        return sign | (WOP_NAN if man else WOP_INF)
    if field == 0:
        return sign | (27 << 24) | man
    return sign | ((field + 26) << 24) | man | 0x800000


def wide_int(value):
    return value & 0xFFFFFF


def draw_element(rng, fmt):
    """Raw element of an input or weight tensor."""
    if fmt == ref.FMT_INT8:
        return rng.getrandbits(8)
    value = np.float32(rng.choice([0.0, 1.0, -1.0]) if rng.random() < 0.1 else rng.uniform(-4, 4))
    if fmt == ref.FMT_BF16:
        return ref.bits16(value, ml_dtypes.bfloat16)
    dtype = ml_dtypes.float8_e4m3fn if fmt == ref.FMT_E4M3 else ml_dtypes.float8_e5m2
    return ref.bits8(value, dtype)


def element_bits(raw, fmt):
    return ref.widen_bits(raw, fmt)


WINDOW_PLAN = [
    # kind, A format, kernel, stride, pad, average, check rows, residual, fault
    # (1 stuck weight bit, 2 stuck data bit, 3 infinite input, 4 one stream bit flipped)
    ("dw", ref.FMT_INT8, 3, 1, 1, False, True, False, 0),
    ("dw", ref.FMT_BF16, 3, 1, 1, False, True, False, 0),
    ("dw", ref.FMT_E4M3, 3, 1, 1, False, True, False, 0),
    ("dw", ref.FMT_E5M2, 3, 1, 1, False, True, False, 0),
    ("pool", ref.FMT_INT8, 2, 2, 0, False, False, False, 0),
    ("pool", ref.FMT_INT8, 2, 2, 0, True, False, False, 0),
    ("pool", ref.FMT_INT8, 3, 1, 1, False, False, False, 0),
    ("pool", ref.FMT_INT8, 3, 1, 1, True, False, False, 0),
    ("pool", ref.FMT_BF16, 2, 2, 0, False, False, False, 0),
    ("pool", ref.FMT_BF16, 2, 2, 0, True, False, False, 0),
    ("pool", ref.FMT_BF16, 3, 1, 1, False, False, False, 0),
    ("pool", ref.FMT_BF16, 3, 1, 1, True, False, False, 0),
    ("dw", ref.FMT_INT8, 3, 1, 1, False, True, True, 0),
    ("dw", ref.FMT_BF16, 3, 1, 1, False, True, True, 0),
    ("pool", ref.FMT_E4M3, 3, 1, 1, True, False, False, 0),
    ("pool", ref.FMT_E5M2, 2, 2, 0, False, False, False, 0),
    ("dw", ref.FMT_E4M3, 3, 2, 1, False, False, False, 0),
    ("dw", ref.FMT_INT8, 3, 1, 1, False, True, False, 1),
    ("dw", ref.FMT_BF16, 3, 1, 1, False, True, False, 1),
    ("dw", ref.FMT_INT8, 3, 1, 1, False, True, False, 2),
    ("dw", ref.FMT_BF16, 3, 1, 1, False, True, False, 2),
    ("dw", ref.FMT_E5M2, 3, 1, 1, False, True, False, 3),
    ("pool", ref.FMT_E5M2, 3, 1, 1, True, False, False, 0),
    ("pool", ref.FMT_E4M3, 2, 2, 0, False, False, False, 0),
    ("pool", ref.FMT_INT8, 3, 1, 1, False, False, False, 4),
    ("pool", ref.FMT_BF16, 2, 2, 0, True, False, False, 4),
    # Rows against the identity walk, at full rate: 5 stuck data bits on the lanes named,
    # 6 the same with an infinite input in another lane. A tile with two stuck lanes has fewer
    # pixels than the higher lane's number, so the check lane repeats only the lower one and
    # cannot report a lane ahead of the walk.
    ("dw", ref.FMT_INT8, 1, 1, 0, False, True, False, 0, {"width": 2, "rate": 1}),
    ("dw", ref.FMT_INT8, 1, 1, 0, False, True, False, 0, {"width": 12, "rate": 1}),
    ("dw", ref.FMT_BF16, 1, 1, 0, False, True, False, 0, {"width": 3, "rate": 1}),
    ("dw", ref.FMT_INT8, 1, 1, 0, False, True, False, 5, {"width": 5, "rate": 1, "lanes": "first"}),
    ("dw", ref.FMT_INT8, 1, 1, 0, False, True, False, 5, {"width": 5, "rate": 1, "lanes": "last"}),
    ("dw", ref.FMT_INT8, 3, 1, 1, False, True, False, 5, {"width": 3, "height": 3, "rows": 2, "lanes": "both"}),
    ("dw", ref.FMT_BF16, 1, 1, 0, False, True, False, 6, {"width": 4, "rate": 1, "lanes": "last"}),
    ("dw", ref.FMT_E4M3, 1, 1, 0, False, True, False, 5, {"width": 3, "rate": 1, "lanes": "first"}),
    ("dw", ref.FMT_INT8, 1, 1, 0, False, True, False, 5, {"width": 2, "height": 2, "rows": 2, "rate": 1,
                                                           "lanes": "two"}),
]


def wide_to_f32(operand):
    """FP32 pattern of a wide FP operand, the inverse of wide_fp."""
    sign = 0x80000000 if operand & WOP_SIGN else 0
    if operand & WOP_NAN:
        return sign | 0x7FC00000
    if operand & WOP_INF:
        return sign | 0x7F800000
    if operand & 0x800000:
        return sign | ((((operand >> 24) & 0x1FF) - 26) << 23) | (operand & 0x7FFFFF)
    return sign | (operand & 0x7FFFFF)


def wide_to_int(operand):
    return ref.to_signed(operand & 0xFFFFFF, 24)


def lane_row_verdict(row_transfers, lane, intm, weights, tapsum, kappa, nterm, mask):
    """Identity and ones check of one lane and row from the operands the lane takes, with a stuck mask."""
    taps = len(weights)
    pixels = {}
    data = []
    current = []
    nonfinite = False
    for kind, tap, plast, _, _, lanes in row_transfers:
        operand = lanes[lane]
        term = None
        if not operand & WOP_SKIP:
            operand |= mask
            if intm:
                term = wide_to_int(operand)
            else:
                term = wide_to_f32(operand)
                if kind == WK_DATA and ref.f32_value(term)[0] != "num":
                    nonfinite = True
        current.append(term)
        if plast:
            if kind == WK_DATA:
                data.append(current)
            else:
                pixels[kind] = current
            current = []

    def mac(terms, positive=False):
        if intm:
            return sum(x * w for x, w in zip(terms, weights) if x is not None) & 0xFFFFFFFF
        return ref.fma_chain([(x, w, positive) if x is not None else None for x, w in zip(terms, weights)])

    ys = [mac(terms) for terms in data]
    ones = mac(pixels[WK_ONES])
    if intm:
        left = sum(ys) & 0xFFFFFFFF
        return (left != mac(pixels[WK_WSUM])) or ones != tapsum, False
    left = ref.combine4([ref.add_chain(ys[p::4]) for p in range(4)])
    verdict = ref.identity_ok(left, mac(pixels[WK_WSUM]), mac(pixels[WK_WABS], True), kappa, nterm)
    dexc = verdict is None or nonfinite
    return (not dexc and not verdict) or ones != tapsum, dexc


def stuck_weight_bits(raw, fmt, bit):
    """Weight with a narrow operand bit stuck at one, as FP32 bits or a signed INT8 value."""
    if fmt == ref.FMT_INT8:
        return ref.to_signed(raw | (1 << bit), 8)
    assert fmt == ref.FMT_BF16
    field = (raw >> 7) & 0xFF
    sig = (raw & 0x7F) | (0x80 if field else 0)
    if sig >> bit & 1:
        return element_bits(raw, fmt)
    sign = -1 if raw >> 15 else 1
    value = Fraction(sign * (sig | (1 << bit))) * Fraction(2) ** (max(field, 1) - 127 - 7)
    return ref.round_f32(value)


def make_window_tile(rng, dcols, index, slot, tag, base, plan):
    kind, fmt, kernel, stride, pad, average, check, res, fault = plan[:9]
    options = plan[9] if len(plan) > 9 else {}
    intm = fmt == ref.FMT_INT8
    pool = kind == "pool"
    height, width = rng.randint(kernel, kernel + 3), rng.randint(kernel, kernel + 3)
    width = options.get("width", width)
    height = options.get("height", height)
    out_h = (height + 2 * pad - kernel) // stride + 1
    out_w = (width + 2 * pad - kernel) // stride + 1
    rows = rng.randint(1, min(out_h, max(1, 24 // out_w)))
    rows = min(out_h, options.get("rows", rows))
    oy0 = rng.randint(0, out_h - rows)
    taps = kernel * kernel
    place = rng.choice([0, 8, 16, 24]) if dcols < 32 else 0
    ncols = dcols if "lanes" in options else rng.choice([dcols, dcols, rng.randint(1, dcols)])
    mrows = rows * out_w
    if pool:
        ofmt = fmt
    elif intm:
        ofmt = ref.OFMT_INT8
    else:
        ofmt = rng.choice([ref.OFMT_BF16, ref.OFMT_E4M3, ref.OFMT_E5M2])
    cfg = {
        "ofmt": ofmt,
        "relu": (not pool) and rng.random() < 0.3,
        "clip": (not pool) and intm and rng.random() < 0.3,
        "zp": 0 if pool else rng.getrandbits(8),
        "clo": rng.getrandbits(8),
        "chi": rng.getrandbits(8),
    }
    if cfg["clip"] and ref.to_signed(cfg["clo"], 8) > ref.to_signed(cfg["chi"], 8):
        cfg["clo"], cfg["chi"] = cfg["chi"], cfg["clo"]
    n0 = rng.randint(0, 2) * 32 + place
    tile = {
        "slot": slot, "tag": tag, "intm": intm, "n0": n0, "ncols": ncols, "mrows": mrows,
        "dump": 0, "chken": check, "sbase": base, "pbase": 0xC000 + slot * 0x800,
        "poison": False, "mismatch": index % 13 == 7 and fault == 0, "poison_addr": 0,
        "res": res, "rofs": RES_BASE + slot * 0x800 - base, "opk": OPK_POOL if pool else OPK_DW,
        "fmta": fmt, "fmtb": fmt, "bbase": 0 if pool else base + 0x2C00,
        "avg": average, "kh": kernel, "kw": kernel, "ow": out_w, "fault": fault,
        "fault_lane": rng.randrange(ncols) if fault else 0,
        "fault_bit": 0, "dbase": 0, "rate": options.get("rate", 0),
    }
    if fault in (5, 6):
        named = {"first": [0], "last": [ncols - 1], "both": [0, ncols - 1], "two": [ncols - 3, ncols - 2]}
        named = named[options["lanes"]]
        tile["fault_lane"] = sum(1 << lane for lane in named)
        tile["fault_bit"] = 10 if intm else 20
    if fault == 1:
        tile["fault_bit"] = 6 if intm else 2
    elif fault == 2:
        tile["fault_bit"] = 10 if intm else 20
    elif fault == 4:
        tile["fault_bit"] = 20

    # Input band, weights and parameters
    image = [[[draw_element(rng, fmt) for _ in range(width)] for _ in range(height)] for _ in range(ncols)]
    if fault == 3:
        image[rng.randrange(ncols)][rng.randrange(height)][rng.randrange(width)] = 0x7C
    if fault == 6:
        inf_lane = rng.choice([j for j in range(ncols) if not tile["fault_lane"] >> j & 1])
        image[inf_lane][rng.randrange(height)][rng.randrange(width)] = 0x7F80
    weights = [[draw_element(rng, fmt) for _ in range(taps)] for _ in range(ncols)]
    params = {}
    esize = 2 if fmt == ref.FMT_BF16 else 1
    if not pool:
        for t in range(taps):
            for j in range(ncols):
                put_bytes(params, tile["bbase"] + t * 32 * esize + (place + j) * esize, weights[j][t], esize)
        for column in range(32):
            gaddr = tile["pbase"] + (n0 // 32) * 384 + column * 4
            if intm:
                params[gaddr] = rng.randint(-300, 300) & 0xFFFFFFFF
                params[gaddr + 128] = rng.randint(1, 1 << 12)
                params[gaddr + 256] = rng.randint(4, 14)
            else:
                params[gaddr] = ref.f32_bits(np.float32(rng.uniform(-2, 2)))
                params[gaddr + 128] = ref.f32_bits(np.float32(rng.uniform(0.05, 2)))
                params[gaddr + 256] = 0

    def value(j, iy, ix):
        if 0 <= iy < height and 0 <= ix < width:
            return image[j][iy][ix]
        return None

    def wbits(j, t):
        return element_bits(weights[j][t], fmt) if not intm else ref.to_signed(weights[j][t], 8)

    transfers = []
    outputs = []
    lane_fail = None
    dexc = False
    kappa, nterm = ref.kappa_nterm(taps, out_w)
    walked_fail = None
    walked_dexc = False
    for oy in range(oy0, oy0 + rows):
        row_start = len(transfers)
        sums = [[[] for _ in range(taps)] for _ in range(ncols)]
        raw_row = []
        row_nonfinite = [False] * ncols
        for ox in range(out_w):
            pixel = []
            for t in range(taps):
                kh, kw = divmod(t, kernel)
                iy, ix = oy * stride - pad + kh, ox * stride - pad + kw
                lanes = []
                for j in range(dcols):
                    element = value(j, iy, ix) if j < ncols else None
                    if element is None:
                        lanes.append(WOP_SKIP)
                    elif intm:
                        lanes.append(wide_int(ref.to_signed(element, 8)))
                    else:
                        lanes.append(wide_fp(element_bits(element, fmt)))
                    if element is not None:
                        sums[j][t].append(element)
                transfers.append([WK_DATA, t, t == taps - 1, 0, 0, lanes])
                pixel.append([value(j, iy, ix) for j in range(ncols)])
            results = []
            for j in range(ncols):
                taps_of = [pixel[t][j] for t in range(taps)]
                valid = [e for e in taps_of if e is not None]
                if intm:
                    xs = [ref.to_signed(e, 8) for e in valid]
                    if pool and average:
                        results.append(ref.avg_int(sum(xs), len(xs)) & 0xFFFFFFFF)
                    elif pool:
                        results.append((max(xs) if xs else 0) & 0xFFFFFFFF)
                    else:
                        total = sum(ref.to_signed(e, 8) * wbits(j, t) for t, e in enumerate(taps_of) if e is not None)
                        results.append(total & 0xFFFFFFFF)
                else:
                    bits = [element_bits(e, fmt) for e in valid]
                    for e in valid:
                        if ref.f32_value(element_bits(e, fmt))[0] != "num":
                            row_nonfinite[j] = True
                    if pool and average:
                        results.append((ref.add_chain(bits), ref.RECIP.get(len(bits), 0x3F800000)))
                    elif pool:
                        results.append(fp_max(bits))
                    else:
                        terms = [(element_bits(e, fmt), wbits(j, t), False) if e is not None else None
                                 for t, e in enumerate(taps_of)]
                        results.append(ref.fma_chain(terms))
            raw_row.append(results)
            outputs.append(results)
        if check and not pool:
            last_kind = WK_ONES
            kinds = [WK_WSUM] + ([] if intm else [WK_WABS]) + [WK_ONES]
            for kind_now in kinds:
                for t in range(taps):
                    lanes = []
                    for j in range(dcols):
                        if j >= ncols:
                            lanes.append(WOP_SKIP)
                        elif kind_now == WK_ONES:
                            lanes.append(wide_int(1) if intm else wide_fp(0x3F800000))
                        elif not sums[j][t]:
                            lanes.append(WOP_SKIP)
                        elif intm:
                            lanes.append(wide_int(sum(ref.to_signed(e, 8) for e in sums[j][t])))
                        elif kind_now == WK_WSUM:
                            lanes.append(wide_fp(window_sum([element_bits(e, fmt) for e in sums[j][t]])))
                        else:
                            lanes.append(wide_fp(abs_sum([element_bits(e, fmt) for e in sums[j][t]])))
                    transfers.append([kind_now, t, t == taps - 1, 0, 0, lanes])
            transfers[-1][3] = 1
            # Expected verdict of the row, lane by lane
            for j in range(ncols if not intm else 0):
                ys = [raw_row[ox][j] for ox in range(out_w)]
                parts = [ref.add_chain(ys[p::4]) for p in range(4)]
                left = ref.combine4(parts)
                right = ref.fma_chain([(window_sum([element_bits(e, fmt) for e in sums[j][t]]), wbits(j, t), False)
                                       if sums[j][t] else None for t in range(taps)])
                mag = ref.fma_chain([(abs_sum([element_bits(e, fmt) for e in sums[j][t]]), wbits(j, t), True)
                                     if sums[j][t] else None for t in range(taps)])
                verdict = ref.identity_ok(left, right, mag, kappa, nterm)
                if verdict is None or row_nonfinite[j]:
                    dexc = True
                elif not verdict and lane_fail is None:
                    lane_fail = j
            # Walk the lanes in ascending order with the stuck bits applied to their operands
            if fault in (5, 6):
                for j in range(ncols):
                    mask = (1 << tile["fault_bit"]) if tile["fault_lane"] >> j & 1 else 0
                    ws = [wbits(j, t) for t in range(taps)]
                    tapsum = (sum(ws) & 0xFFFFFFFF) if intm else ref.add_chain(ws)
                    failed, excepted = lane_row_verdict(transfers[row_start:], j, intm, ws, tapsum, kappa, nterm,
                                                        mask)
                    walked_dexc = walked_dexc or excepted
                    if failed and walked_fail is None:
                        walked_fail = j
        else:
            transfers[-1][3] = 1
    transfers[-1][4] = 1
    if fault:
        lane_fail = tile["fault_lane"] if fault in (1, 2, 4) else lane_fail
    if fault in (5, 6):
        lane_fail = walked_fail
        dexc = walked_dexc

    # A stuck weight bit is seen by the weight check only when it moves the lane's tap sum
    tile["ones_caught"] = 0
    if fault == 1:
        lane = tile["fault_lane"]
        clean = [wbits(lane, t) for t in range(taps)]
        stuck = [stuck_weight_bits(weights[lane][t], fmt, tile["fault_bit"]) for t in range(taps)]
        if intm:
            tile["ones_caught"] = int(sum(stuck) & 0xFFFFFFFF != sum(clean) & 0xFFFFFFFF)
        else:
            ones = ref.fma_chain([(0x3F800000, w, False) for w in stuck])
            tile["ones_caught"] = int(ones != ref.add_chain(clean))
    tile["exp_lane"] = 0xFF if lane_fail is None else lane_fail
    tile["exp_dexc"] = int(dexc)

    # Expected staging bytes
    obytes = ref.OUT_BYTES[ofmt]
    image_bytes = mrows * 32 * obytes
    expect = {}
    resid = {}
    for m, results in enumerate(outputs):
        for j in range(ncols):
            if res:
                resid[(m, j)] = residual_value(rng, ofmt)
                put_bytes(params, base + tile["rofs"] + m * 32 * obytes + (place + j) * obytes, resid[(m, j)], obytes)
            if pool and intm:
                out = ref.int_epilogue(results[j], 0, 1, 0, {"zp": 0, "relu": False, "clip": False})
            elif pool and average:
                out = ref.fp_epilogue(results[j][0], 0x80000000, results[j][1], {"ofmt": ofmt, "relu": False})
            elif pool:
                out = ref.fp_epilogue(results[j], 0x80000000, 0x3F800000, {"ofmt": ofmt, "relu": False})
            else:
                gaddr = tile["pbase"] + (n0 // 32) * 384 + (place + j) * 4
                bias, scale, shift = params[gaddr], params[gaddr + 128], params[gaddr + 256] & 63
                if res:
                    out = ref.lane_result_res(results[j], bias, scale, shift, cfg, intm, resid[(m, j)])
                else:
                    out = ref.lane_result(results[j], bias, scale, shift, cfg, intm)
            addr = base + m * 32 * obytes + (place + j) * obytes
            for b in range(obytes):
                expect[addr + b] = (out >> (8 * b)) & 0xFF
    regions = [(base, base + image_bytes), (0, 0)]
    return tile, cfg, params, transfers, expect, regions


def fp_max(bits):
    """Largest valid tap, earlier tap kept on ties, zero without taps."""
    best = None
    for value in bits:
        kind, number, _ = ref.f32_value(value)
        if kind == "nan":
            return 0x7FC00000
        if best is None:
            best = value
            continue
        bk, bn, bs = ref.f32_value(best)
        key = float("inf") if kind == "inf" else float(number)
        if kind == "inf" and value >> 31:
            key = float("-inf")
        best_key = float("inf") if bk == "inf" else float(bn)
        if bk == "inf" and best >> 31:
            best_key = float("-inf")
        if key > best_key:
            best = value
    return 0 if best is None else best


def window_sum(bits):
    """Window sum as four partial FP32 sums, combined pairwise."""
    return ref.combine4([ref.add_chain(bits[p::4]) for p in range(4)])


def abs_sum(bits):
    """Absolute window sum rounded toward +infinity."""
    from fractions import Fraction
    total = Fraction(0)
    for value in bits:
        kind, number, _ = ref.f32_value(value)
        if kind != "num":
            return 0x7F800000
        total += abs(number)
    rounded = ref.round_f32(total)
    if ref.f32_value(rounded)[1] < total:
        rounded += 1
    return rounded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dcols", type=int, default=8)
    parser.add_argument("--tiles", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    counts = {"gemm": 0, "residual": 0, "window": 0}
    with open(args.out, "w") as out:
        out.write(f"{args.tiles}\n")
        for index in range(args.tiles):
            slot = index % SLOTS
            tag = rng.getrandbits(1)
            base = 0x3000 * slot
            plan_index = index // 3
            if index % 3 == 1 and plan_index < 2 * len(WINDOW_PLAN):
                plan = WINDOW_PLAN[plan_index % len(WINDOW_PLAN)]
                tile, cfg, params, transfers, expect, regions = make_window_tile(
                    rng, args.dcols, index, slot, tag, base, plan)
                rows, words = [], []
                tile["expw"] = tile["mrows"]
                counts["window"] += 1
            else:
                tile, cfg, params, rows, words, expect, regions = make_tile(rng, args.dcols, index, slot, tag, base)
                tile.update({"bbase": 0, "avg": False, "kh": 1, "kw": 1, "ow": 1, "fault": 0, "fault_lane": 0,
                             "fault_bit": 0, "exp_lane": 0xFF, "exp_dexc": 0, "rate": 0, "ones_caught": 0})
                tile["expw"] = ref.expected_writes(tile, cfg)
                transfers = []
                counts["gemm"] += 1
                counts["residual"] += int(tile["res"])
            fields = [slot, tag, int(tile["intm"]), cfg["ofmt"], int(cfg["relu"]), int(cfg["clip"]),
                      cfg["zp"], cfg["clo"], cfg["chi"], tile["pbase"], tile["dbase"], tile["n0"],
                      tile["ncols"], tile["mrows"], tile["sbase"], int(tile["dump"]), int(tile["chken"]),
                      tile["poison_addr"], int(tile["mismatch"]), tile["expw"],
                      tile["opk"], int(tile["res"]), tile["rofs"], tile["fmta"], tile["fmtb"], tile["bbase"],
                      int(tile["avg"]), tile["kh"], tile["kw"], tile["ow"], tile["exp_lane"], tile["exp_dexc"],
                      tile["fault"], tile["fault_lane"], tile["fault_bit"], tile["rate"], tile["ones_caught"]]
            out.write(" ".join(str(f) for f in fields) + "\n")
            out.write(f"{regions[0][0]} {regions[0][1]} {regions[1][0]} {regions[1][1]}\n")
            out.write(f"{len(params)}\n")
            for addr in sorted(params):
                out.write(f"{addr} {params[addr]:08x}\n")
            if tile["opk"] in (OPK_DW, OPK_POOL):
                out.write(f"{len(transfers)}\n")
                for kind, tap, plast, rlast, tlast, lanes in transfers:
                    out.write(f"{kind} {tap} {int(plast)} {rlast} {tlast} " + " ".join(f"{v:010x}" for v in lanes)
                              + "\n")
            for row in rows:
                out.write(" ".join(f"{v:08x}" for v in row) + "\n")
            out.write(f"{len(words)}\n")
            for word in words:
                out.write(f"{word:08x}\n")
            out.write(f"{len(expect)}\n")
            for addr in sorted(expect):
                out.write(f"{addr} {expect[addr]:02x}\n")
    print(f"wrote {args.tiles} tiles to {args.out}: {counts['gemm']} GEMM ({counts['residual']} with residual), "
          f"{counts['window']} window")


if __name__ == "__main__":
    main()
