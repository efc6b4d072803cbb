"""Window operation cross-checks"""
from fractions import Fraction

import ml_dtypes
import numpy as np

from mld_model_py import (FMT_BF16, FMT_E4M3, FMT_E5M2, FMT_INT8, OFMT_FP32, OFMT_INT32, OFMT_INT8,
                          descriptor, to_codes)

OP_CONV, OP_DW, OP_MAXPOOL, OP_AVGPOOL = 0x02, 0x03, 0x04, 0x05
DTYPES = {FMT_E4M3: ml_dtypes.float8_e4m3fn, FMT_E5M2: ml_dtypes.float8_e5m2, FMT_BF16: ml_dtypes.bfloat16}
NAMES = {FMT_INT8: "INT8", FMT_E4M3: "E4M3", FMT_E5M2: "E5M2", FMT_BF16: "BF16"}
NAN_CODES = {FMT_E4M3: 0x7F, FMT_E5M2: 0x7E, FMT_BF16: 0x7FC0}
BASE = 0x1000_0000
ROWS, DCOLS = 8, 8


def ebytes(fmt):
    return 2 if fmt == FMT_BF16 else 1


def obytes(ofmt):
    return {OFMT_INT32: 4, OFMT_FP32: 4, FMT_BF16: 2}.get(ofmt, 1)


def blocks(x):
    return (x + 31) // 32


class Geometry:
    def __init__(self, h, w, c, kh, kw, sh=1, sw=1, dh=1, dw=1, pads=(0, 0, 0, 0), co=0):
        self.h, self.w, self.c, self.co = h, w, c, co
        self.kh, self.kw, self.sh, self.sw, self.dh, self.dw = kh, kw, sh, sw, dh, dw
        self.pt, self.pb, self.pl, self.pr = pads
        self.oh = (h + self.pt + self.pb - dh * (kh - 1) - 1) // sh + 1
        self.ow = (w + self.pl + self.pr - dw * (kw - 1) - 1) // sw + 1

    def words(self):
        return {22: self.h | (self.w << 16), 23: self.c | (self.co << 16),
                24: self.kh | (self.kw << 4) | (self.sh << 8) | (self.sw << 12) | (self.dh << 16) | (self.dw << 20),
                25: self.pt | (self.pb << 8) | (self.pl << 16) | (self.pr << 24)}

    def tap(self, oy, ox, kh, kw):
        iy = oy * self.sh - self.pt + kh * self.dh
        ix = ox * self.sw - self.pl + kw * self.dw
        return (iy, ix) if 0 <= iy < self.h and 0 <= ix < self.w else None


class Image:
    def __init__(self, size=0x100000):
        self.data = np.zeros(size, dtype=np.uint8)
        self.next = BASE + 0x100

    def alloc(self, size):
        addr = self.next
        self.next = (addr + size + 63) // 32 * 32
        if self.next - BASE > self.data.size:
            raise ValueError("test image too small")
        return addr

    def put(self, addr, code, size):
        offset = addr - BASE
        self.data[offset:offset + size] = np.frombuffer(int(code).to_bytes(size, "little"), dtype=np.uint8)

    def get(self, addr, size):
        offset = addr - BASE
        return int.from_bytes(self.data[offset:offset + size].tobytes(), "little")


def random_codes(rng, fmt, shape, low=-2.0, high=2.0):
    """Storage codes and their float32 values"""
    if fmt == FMT_INT8:
        values = rng.integers(-128, 128, shape).astype(np.int8)
        return values.view(np.uint8).astype(np.uint32), values.astype(np.float32)
    codes, values = to_codes(rng.uniform(low, high, shape), fmt)
    return codes.astype(np.uint32), values


def decode(fmt, codes):
    codes = np.asarray(codes)
    if fmt == FMT_INT8:
        return codes.astype(np.uint8).view(np.int8).astype(np.float32)
    view = np.uint16 if fmt == FMT_BF16 else np.uint8
    return codes.astype(view).view(DTYPES[fmt]).astype(np.float32)


def store_fmap(image, fmt, geo, codes):
    """Feature map [C/32][H][W][32] with NaN codes (FP) in the padding channels"""
    addr = image.alloc(blocks(geo.c) * geo.h * geo.w * 32 * ebytes(fmt))
    pad = NAN_CODES.get(fmt, 0x55)
    for g in range(blocks(geo.c)):
        for y in range(geo.h):
            for x in range(geo.w):
                for lane in range(32):
                    ch = 32 * g + lane
                    code = codes[ch, y, x] if ch < geo.c else pad
                    image.put(addr + (((g * geo.h + y) * geo.w + x) * 32 + lane) * ebytes(fmt), code, ebytes(fmt))
    return addr


def read_output(image, addr, ofmt, channels, pixels):
    out = np.zeros((channels, pixels), dtype=np.uint32)
    size = obytes(ofmt)
    for ch in range(channels):
        for m in range(pixels):
            out[ch, m] = image.get(addr + (((ch >> 5) * pixels + m) * 32 + (ch & 31)) * size, size)
    return out


def f32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


# Independent convolution in the engine's order: passes of ROWS k's, FP32 RNE per term
def conv_reference(geo, fmt, x, w):
    cg = blocks(geo.c)
    k_len = geo.kh * geo.kw * cg * 32
    pixels = geo.oh * geo.ow
    total = np.zeros((pixels, geo.co), dtype=np.float32)
    partial = np.zeros((pixels, geo.co), dtype=np.float32)
    total_int = np.zeros((pixels, geo.co), dtype=np.int64)
    oy, ox = np.divmod(np.arange(pixels), geo.ow)
    for k in range(k_len):
        tap, ch = divmod(k, 32 * cg)
        kh, kw = divmod(tap, geo.kw)
        if k % ROWS == 0 and k:
            total = partial if k == ROWS else (total + partial).astype(np.float32)
            partial = np.zeros_like(partial)
        if ch >= geo.c:
            continue
        iy = oy * geo.sh - geo.pt + kh * geo.dh
        ix = ox * geo.sw - geo.pl + kw * geo.dw
        valid = (iy >= 0) & (iy < geo.h) & (ix >= 0) & (ix < geo.w)
        a = np.where(valid, x[ch, np.clip(iy, 0, geo.h - 1), np.clip(ix, 0, geo.w - 1)], 0)
        if fmt == FMT_INT8:
            total_int += np.where(valid[:, None], a[:, None].astype(np.int64) * w[kh, kw, ch][None, :].astype(np.int64), 0)
        else:
            # Padded taps are dropped below, so their inf times zero is never used
            with np.errstate(invalid="ignore"):
                product = a.astype(np.float32)[:, None] * w[kh, kw, ch].astype(np.float32)[None, :]
            partial = np.where(valid[:, None], (partial + product).astype(np.float32), partial)
    if fmt == FMT_INT8:
        return (total_int & 0xFFFFFFFF).astype(np.uint32).T
    total = partial if k_len <= ROWS else (total + partial).astype(np.float32)
    return f32_bits(total).T


def window_taps(geo, x, ch, oy, ox):
    values, present = [], []
    for kh in range(geo.kh):
        for kw in range(geo.kw):
            at = geo.tap(oy, ox, kh, kw)
            present.append(at is not None)
            values.append(x[ch, at[0], at[1]] if at else 0)
    return values, present


def dw_reference(geo, fmt, x, w):
    out = np.zeros((geo.c, geo.oh * geo.ow), dtype=np.uint32)
    for ch in range(geo.c):
        for oy in range(geo.oh):
            for ox in range(geo.ow):
                values, present = window_taps(geo, x, ch, oy, ox)
                if fmt == FMT_INT8:
                    acc = sum(int(v) * int(w[ch, t]) for t, v in enumerate(values) if present[t]) & 0xFFFFFFFF
                else:
                    acc = np.float32(0)
                    for t, v in enumerate(values):
                        if present[t]:
                            acc = np.float32(acc + np.float32(v) * np.float32(w[ch, t]))
                    acc = int(f32_bits(acc))
                out[ch, oy * geo.ow + ox] = acc
    return out


def pool_reference(geo, fmt, x, codes, average):
    out = np.zeros((geo.c, geo.oh * geo.ow), dtype=np.uint32)
    for ch in range(geo.c):
        for oy in range(geo.oh):
            for ox in range(geo.ow):
                values, present = window_taps(geo, x, ch, oy, ox)
                chosen = [(v, t) for t, v in enumerate(values) if present[t]]
                if not chosen:
                    out[ch, oy * geo.ow + ox] = 0
                    continue
                if not average:
                    best_value, best_tap = chosen[0]
                    for v, t in chosen[1:]:
                        if v > best_value:
                            best_value, best_tap = v, t
                    kh, kw = divmod(best_tap, geo.kw)
                    iy, ix = geo.tap(oy, ox, kh, kw)
                    code = int(codes[ch, iy, ix])
                elif fmt == FMT_INT8:
                    code = round(Fraction(int(sum(int(v) for v, _ in chosen)), len(chosen))) & 0xFF
                else:
                    acc = np.float32(0)
                    for v, _ in chosen:
                        acc = np.float32(acc + np.float32(v))
                    value = np.float32(acc * (np.float32(1) / np.float32(len(chosen))))
                    view = np.uint16 if fmt == FMT_BF16 else np.uint8
                    code = int(np.array([value]).astype(DTYPES[fmt]).view(view)[0])
                out[ch, oy * geo.ow + ox] = code
    return out


def window_job(image, op, fmt, ofmt, geo, w_addr, in_addr, residual=None):
    n = geo.co if op == OP_CONV else geo.c
    out_addr = image.alloc(blocks(n) * geo.oh * geo.ow * 32 * obytes(ofmt))
    status = image.alloc(32)
    fields = {0: op | (fmt << 8) | (fmt << 10) | (ofmt << 12), 4: in_addr, 6: w_addr, 8: out_addr, 12: status,
              16: BASE, 18: BASE + image.data.size, 21: 5}
    if residual is not None:
        fields[0] |= 1 << 22
        fields[26] = residual
    fields.update(geo.words())
    return fields, out_addr


def compare(check, what, got, expected):
    bad = int(np.count_nonzero(got != expected))
    if bad:
        where = np.argwhere(got != expected)[0]
        print("    %s: %d elements differ, first at %s: model 0x%x, Python 0x%x"
              % (what, bad, tuple(where), got[tuple(where)], expected[tuple(where)]))
    check(bad == 0, what)


def test_conv(model, rng, check):
    print("[window] convolution against a direct loop in the engine order")
    cases = [(FMT_INT8, OFMT_INT32, Geometry(9, 10, 20, 3, 3, pads=(1, 1, 1, 1), co=11)),
             (FMT_BF16, OFMT_FP32, Geometry(9, 10, 20, 3, 3, 2, 2, pads=(1, 1, 1, 1), co=11)),
             (FMT_E4M3, OFMT_FP32, Geometry(10, 9, 12, 3, 3, dh=2, dw=2, pads=(2, 2, 2, 2), co=9)),
             (FMT_E5M2, OFMT_FP32, Geometry(8, 11, 40, 1, 1, co=13)),
             (FMT_BF16, OFMT_FP32, Geometry(11, 9, 7, 5, 5, pads=(1, 3, 2, 0), co=6)),
             (FMT_E4M3, OFMT_FP32, Geometry(7, 8, 33, 5, 5, 2, 1, pads=(0, 2, 3, 1), co=5))]
    for fmt, ofmt, geo in cases:
        image = Image()
        codes, x = random_codes(rng, fmt, (geo.c, geo.h, geo.w))
        in_addr = store_fmap(image, fmt, geo, codes)
        cg = blocks(geo.c)
        w_codes, w = random_codes(rng, fmt, (geo.kh, geo.kw, geo.c, geo.co))
        w_addr = image.alloc(blocks(geo.co) * geo.kh * geo.kw * cg * 1024 * ebytes(fmt))
        pad = NAN_CODES.get(fmt, 0x33)
        for ob in range(blocks(geo.co)):
            for kh in range(geo.kh):
                for kw in range(geo.kw):
                    for ch in range(cg * 32):
                        for lane in range(32):
                            co = 32 * ob + lane
                            code = w_codes[kh, kw, ch, co] if ch < geo.c and co < geo.co else pad
                            k = ((kh * geo.kw + kw) * cg + ch // 32) * 32 + ch % 32
                            image.put(w_addr + ((ob * geo.kh * geo.kw * cg * 32 + k) * 32 + lane) * ebytes(fmt), code,
                                      ebytes(fmt))
        fields, out_addr = window_job(image, OP_CONV, fmt, ofmt, geo, w_addr, in_addr)
        code, st = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=512)
        got = read_output(image, out_addr, ofmt, geo.co, geo.oh * geo.ow)
        print("    %s %dx%d stride %d,%d dilation %d,%d pads %s, C %d CO %d: code %#x, %d tiles, %d data exceptions"
              % (NAMES[fmt], geo.kh, geo.kw, geo.sh, geo.sw, geo.dh, geo.dw, (geo.pt, geo.pb, geo.pl, geo.pr),
                 geo.c, geo.co, code, st[4], st[6]))
        check(code == 0 and st[6] == 0, "convolution %s job" % NAMES[fmt])
        compare(check, "convolution %s %dx%d" % (NAMES[fmt], geo.kh, geo.kw), got, conv_reference(geo, fmt, x, w))


def test_dw_pool(model, rng, check):
    print("[window] depthwise convolution and pooling against direct loops")
    for fmt in (FMT_INT8, FMT_BF16, FMT_E4M3, FMT_E5M2):
        ofmt = OFMT_INT32 if fmt == FMT_INT8 else OFMT_FP32
        for geo in (Geometry(9, 10, 37, 3, 3, pads=(1, 1, 1, 1)), Geometry(10, 8, 5, 3, 2, 2, 1, 1, 2, pads=(0, 1, 2, 0))):
            image = Image()
            codes, x = random_codes(rng, fmt, (geo.c, geo.h, geo.w))
            in_addr = store_fmap(image, fmt, geo, codes)
            taps = geo.kh * geo.kw
            w_codes, w = random_codes(rng, fmt, (geo.c, taps))
            w_addr = image.alloc(blocks(geo.c) * taps * 32 * ebytes(fmt))
            for ch in range(blocks(geo.c) * 32):
                for t in range(taps):
                    code = w_codes[ch, t] if ch < geo.c else NAN_CODES.get(fmt, 0x44)
                    image.put(w_addr + (((ch >> 5) * taps + t) * 32 + (ch & 31)) * ebytes(fmt), code, ebytes(fmt))
            fields, out_addr = window_job(image, OP_DW, fmt, ofmt, geo, w_addr, in_addr)
            code, st = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=64)
            got = read_output(image, out_addr, ofmt, geo.c, geo.oh * geo.ow)
            print("    depthwise %s %dx%d C %d: code %#x, %d tiles, %d data exceptions"
                  % (NAMES[fmt], geo.kh, geo.kw, geo.c, code, st[4], st[6]))
            check(code == 0 and st[6] == 0, "depthwise %s job" % NAMES[fmt])
            compare(check, "depthwise %s" % NAMES[fmt], got, dw_reference(geo, fmt, x, w))

            for op in (OP_MAXPOOL, OP_AVGPOOL):
                pool_geo = geo if op == OP_AVGPOOL else Geometry(geo.h, geo.w, geo.c, 2, 2, 2, 2)
                fields, out_addr = window_job(image, op, fmt, fmt, pool_geo, 0, in_addr)
                code, st = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=64)
                got = read_output(image, out_addr, fmt, pool_geo.c, pool_geo.oh * pool_geo.ow)
                name = "%s pooling %s %dx%d" % ("max" if op == OP_MAXPOOL else "average", NAMES[fmt], pool_geo.kh,
                                                pool_geo.kw)
                check(code == 0, name + " job")
                compare(check, name, got, pool_reference(pool_geo, fmt, x, codes, op == OP_AVGPOOL))


def test_pool_special(model, check):
    print("[window] max pooling ties, signed zeros and NaN; average rounding")
    geo = Geometry(2, 2, 1, 2, 2)
    for fmt, values, expected in ((FMT_BF16, [-0.0, 0.0, -1.0, -2.0], 0x8000),
                                  (FMT_BF16, [0.0, -0.0, 1.0, np.nan], 0x7FC0),
                                  (FMT_E4M3, [np.nan, 1.0, 2.0, 3.0], 0x7F),
                                  (FMT_E5M2, [1.0, 1.0, 0.5, np.nan], 0x7E)):
        image = Image(0x10000)
        codes, _ = to_codes(np.array(values).reshape(1, 2, 2), fmt)
        in_addr = store_fmap(image, fmt, geo, codes.astype(np.uint32))
        fields, out_addr = window_job(image, OP_MAXPOOL, fmt, fmt, geo, 0, in_addr)
        code, _ = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=64)
        got = image.get(out_addr, ebytes(fmt))
        check(code == 0 and got == expected, "max pooling %s of %s gives 0x%x, expected 0x%x"
              % (NAMES[fmt], values, got, expected))
    for values, expected in (([1, 1, 0, 0], 0), ([5, 5, 0, 0], 2), ([1, 2, 0, 0], 1), ([1, 1, 1, 0], 1), ([3, 3, 0, 0], 2), ([-3, -3, 0, 0], -2),
                             ([2, 3, 0, 0], 1), ([-2, -3, 0, 0], -1), ([127, 127, 127, 126], 127)):
        image = Image(0x10000)
        codes = (np.array(values).reshape(1, 2, 2) & 0xFF).astype(np.uint32)
        in_addr = store_fmap(image, FMT_INT8, geo, codes)
        fields, out_addr = window_job(image, OP_AVGPOOL, FMT_INT8, FMT_INT8, geo, 0, in_addr)
        code, _ = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=64)
        got = np.int8(np.uint8(image.get(out_addr, 1)))
        check(code == 0 and got == expected, "average pooling INT8 of %s gives %d, expected %d" % (values, got, expected))


def test_residual(model, rng, check):
    print("[window] residual add on raw FP32 and INT32 output")
    geo = Geometry(6, 7, 9, 3, 3, pads=(1, 1, 1, 1))
    for fmt, ofmt in ((FMT_BF16, OFMT_FP32), (FMT_INT8, OFMT_INT32)):
        image = Image()
        codes, x = random_codes(rng, fmt, (geo.c, geo.h, geo.w))
        in_addr = store_fmap(image, fmt, geo, codes)
        w_codes, w = random_codes(rng, fmt, (geo.c, 9))
        w_addr = image.alloc(blocks(geo.c) * 9 * 32 * ebytes(fmt))
        for ch in range(geo.c):
            for t in range(9):
                image.put(w_addr + (t * 32 + ch) * ebytes(fmt), w_codes[ch, t], ebytes(fmt))
        pixels = geo.oh * geo.ow
        res_addr = image.alloc(pixels * 32 * 4)
        if fmt == FMT_INT8:
            res = rng.integers(-(1 << 31), 1 << 31, (geo.c, pixels)).astype(np.int64) & 0xFFFFFFFF
        else:
            res = f32_bits(rng.uniform(-8, 8, (geo.c, pixels)).astype(np.float32)).astype(np.int64)
        for ch in range(geo.c):
            for m in range(pixels):
                image.put(res_addr + (m * 32 + ch) * 4, res[ch, m], 4)
        fields, out_addr = window_job(image, OP_DW, fmt, ofmt, geo, w_addr, in_addr, residual=res_addr)
        code, st = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=64)
        got = read_output(image, out_addr, ofmt, geo.c, pixels)
        raw = dw_reference(geo, fmt, x, w)
        if fmt == FMT_INT8:
            expected = ((raw.astype(np.int64) + res) & 0xFFFFFFFF).astype(np.uint32)
        else:
            expected = f32_bits(raw.view(np.float32) + res.astype(np.uint32).view(np.float32))
        check(code == 0, "residual %s job" % NAMES[fmt])
        compare(check, "depthwise with residual, %s" % NAMES[fmt], got, expected)


def put_params(image, rng, channels, fp):
    """Parameter block; returns bias, multiplier or scale, and shift per channel"""
    addr = image.alloc(blocks(channels) * 384)
    if fp:
        bias = (rng.integers(-1000, 1000, channels) / 256.0).astype(np.float32)
        scale = (rng.integers(24, 1024, channels) / 4096.0).astype(np.float32)
        shift = np.zeros(channels, dtype=np.int64)
    else:
        bias = rng.integers(-2000, 2000, channels)
        scale = rng.integers(1 << 29, 1 << 30, channels)
        shift = rng.integers(30, 38, channels)
    for ch in range(channels):
        at = addr + (ch >> 5) * 384 + (ch & 31) * 4
        image.put(at, int(f32_bits(bias[ch])) if fp else int(bias[ch]) & 0xFFFFFFFF, 4)
        image.put(at + 128, int(f32_bits(scale[ch])) if fp else int(scale[ch]), 4)
        image.put(at + 256, int(shift[ch]), 4)
    return addr, bias, scale, shift


def requantize(acc, bias, mult, shift, residual, relu_zero=None, clip=None):
    """INT8 requantization with the residual in place of the zero point"""
    s = ((int(acc) + int(bias) + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
    q = round(Fraction(s * int(mult), 1 << int(shift)))
    y = max(-128, min(127, q + residual))
    if relu_zero is not None:
        y = max(y, relu_zero)
    if clip is not None:
        y = max(clip[0], min(clip[1], y))
    return y & 0xFF


def test_epilogue(model, rng, check):
    print("[window] epilogue with residual: INT8 depthwise requantized, E4M3 and BF16 convolution with ReLU")
    geo = Geometry(7, 9, 12, 3, 3, pads=(1, 1, 1, 1))
    pixels = geo.oh * geo.ow
    image = Image()
    codes, x = random_codes(rng, FMT_INT8, (geo.c, geo.h, geo.w))
    in_addr = store_fmap(image, FMT_INT8, geo, codes)
    w_codes, w = random_codes(rng, FMT_INT8, (geo.c, 9))
    w_addr = image.alloc(9 * 32)
    for ch in range(geo.c):
        for t in range(9):
            image.put(w_addr + t * 32 + ch, w_codes[ch, t], 1)
    p_addr, bias, mult, shift = put_params(image, rng, geo.c, False)
    res = rng.integers(-128, 128, (geo.c, pixels))
    res_addr = image.alloc(pixels * 32)
    for ch in range(geo.c):
        for m in range(pixels):
            image.put(res_addr + m * 32 + ch, int(res[ch, m]) & 0xFF, 1)
    fields, out_addr = window_job(image, OP_DW, FMT_INT8, OFMT_INT8, geo, w_addr, in_addr, residual=res_addr)
    fields[0] |= (1 << 20) | (1 << 21)
    fields[10] = p_addr
    fields[20] = (5 & 0xFF) | ((-90 & 0xFF) << 8) | (100 << 16)
    code, _ = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=64)
    raw = dw_reference(geo, FMT_INT8, x, w).astype(np.int64)
    expected = np.zeros_like(raw, dtype=np.uint32)
    for (ch, m), acc in np.ndenumerate(raw):
        acc = acc - (1 << 32) if acc >= 1 << 31 else acc
        expected[ch, m] = requantize(acc, bias[ch], mult[ch], shift[ch], int(res[ch, m]), 5, (-90, 100))
    check(code == 0, "INT8 depthwise with residual job")
    compare(check, "INT8 depthwise requantized with residual, ReLU and clip",
            read_output(image, out_addr, OFMT_INT8, geo.c, pixels), expected)

    for fmt in (FMT_E4M3, FMT_BF16):
        geo = Geometry(6, 8, 20, 3, 3, 1, 2, pads=(1, 1, 0, 2), co=10)
        pixels = geo.oh * geo.ow
        image = Image()
        codes, x = random_codes(rng, fmt, (geo.c, geo.h, geo.w))
        in_addr = store_fmap(image, fmt, geo, codes)
        w_codes, w = random_codes(rng, fmt, (geo.kh, geo.kw, geo.c, geo.co))
        k_len = 9 * 32
        w_addr = image.alloc(k_len * 32 * ebytes(fmt))
        for kh in range(3):
            for kw in range(3):
                for ch in range(32):
                    for co in range(32):
                        code = w_codes[kh, kw, ch, co] if ch < geo.c and co < geo.co else NAN_CODES[fmt]
                        image.put(w_addr + (((kh * 3 + kw) * 32 + ch) * 32 + co) * ebytes(fmt), code, ebytes(fmt))
        p_addr, bias, scale, _ = put_params(image, rng, geo.co, True)
        res_codes, res = random_codes(rng, fmt, (geo.co, pixels), -4, 4)
        res_addr = image.alloc(pixels * 32 * ebytes(fmt))
        for co in range(geo.co):
            for m in range(pixels):
                image.put(res_addr + (m * 32 + co) * ebytes(fmt), res_codes[co, m], ebytes(fmt))
        fields, out_addr = window_job(image, OP_CONV, fmt, fmt, geo, w_addr, in_addr, residual=res_addr)
        fields[0] |= 1 << 20
        fields[10] = p_addr
        code, _ = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=512)
        acc = conv_reference(geo, fmt, x, w).view(np.float32)
        t = (acc * scale[:, None]).astype(np.float32)
        t = (t + bias[:, None]).astype(np.float32)
        t = (t + res).astype(np.float32)
        t = np.where(t <= 0, np.float32(0), t)
        if fmt == FMT_E4M3:
            t = np.clip(t, -448, 448)
        view = np.uint16 if fmt == FMT_BF16 else np.uint8
        expected = t.astype(DTYPES[fmt]).view(view).astype(np.uint32)
        check(code == 0, "%s convolution with residual job" % NAMES[fmt])
        compare(check, "%s convolution with scale, bias, residual and ReLU" % NAMES[fmt],
                read_output(image, out_addr, fmt, geo.co, pixels), expected)


def test_inf_padding(model, rng, check):
    print("[window] infinite weights on taps that meet only padding")
    geo = Geometry(4, 16, 30, 3, 1, dh=4, pads=(4, 4, 0, 0), co=30)
    image = Image()
    codes, x = random_codes(rng, FMT_BF16, (geo.c, geo.h, geo.w))
    in_addr = store_fmap(image, FMT_BF16, geo, codes)
    w_codes, w = random_codes(rng, FMT_BF16, (3, 1, geo.c, geo.co))
    w_codes[0], w_codes[2] = 0x7F80, 0xFF80
    w[0], w[2] = np.inf, -np.inf
    w_addr = image.alloc(96 * 32 * 2)
    for kh in range(3):
        for ch in range(32):
            for co in range(32):
                code = w_codes[kh, 0, ch, co] if ch < geo.c and co < geo.co else NAN_CODES[FMT_BF16]
                image.put(w_addr + ((kh * 32 + ch) * 32 + co) * 2, code, 2)
    fields, out_addr = window_job(image, OP_CONV, FMT_BF16, OFMT_FP32, geo, w_addr, in_addr)
    code, st = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=64)
    got = read_output(image, out_addr, OFMT_FP32, geo.co, geo.oh * geo.ow)
    print("    code %#x, %d tiles, %d data exceptions" % (code, st[4], st[6]))
    check(code == 0 and np.all(np.isfinite(got.view(np.float32))), "finite outputs with infinite weights on padding")
    check(st[6] == st[4], "every tile of the infinite weights is a data exception through the weight check row")
    compare(check, "convolution with infinite weights on padding", got, conv_reference(geo, FMT_BF16, x, w))


def test_dw_exception(model, rng, check):
    print("[window] depthwise identity check: a NaN input gives a data exception, not a fault")
    geo = Geometry(8, 8, 16, 3, 3, pads=(1, 1, 1, 1))
    image = Image()
    codes, x = random_codes(rng, FMT_BF16, (geo.c, geo.h, geo.w))
    codes[11, 0, 0] = 0x7FC0
    in_addr = store_fmap(image, FMT_BF16, geo, codes)
    w_codes, _ = random_codes(rng, FMT_BF16, (geo.c, 9))
    w_addr = image.alloc(9 * 32 * 2)
    for ch in range(geo.c):
        for t in range(9):
            image.put(w_addr + (t * 32 + ch) * 2, w_codes[ch, t], 2)
    fields, _ = window_job(image, OP_DW, FMT_BF16, OFMT_FP32, geo, w_addr, in_addr)
    code, st = model.job(descriptor(fields), BASE, image.data, BASE, rows=ROWS, dcols=DCOLS, spm_kib=64, m_tile=2)
    print("    NaN in channel 11: code %#x, %d tiles, %d data exceptions" % (code, st[4], st[6]))
    check(code == 0 and st[4] == 8 and st[6] == 1, "one data exception for the tile that reads the NaN")


def test_window_validate(model, check):
    print("[window] validator codes of the window rules")
    base = 0x10000
    geo = Geometry(8, 8, 16, 3, 3, pads=(1, 1, 1, 1), co=16)
    good = {0: OP_CONV | (OFMT_INT32 << 12), 4: base, 6: base + 0x2000, 8: base + 0x8000, 12: base + 0xF000,
            16: base, 18: base + 0x10000}
    good.update(geo.words())
    dw_good = dict(good)
    dw_good.update({0: OP_DW | (OFMT_INT32 << 12), 23: 16})
    pool_good = dict(good)
    pool_good.update({0: OP_MAXPOOL | (OFMT_INT8 << 12), 6: 0, 23: 16})
    wide = {22: 3 | (1780 << 16), 23: 64, 24: 0x117133, 25: 0, 18: 0xFFFFFFFF, 19: 0xFF}
    fits = dict(wide)
    fits.update({22: 3 | (700 << 16), 23: 8})
    residual = OP_CONV | (OFMT_INT32 << 12) | (1 << 22)
    cases = [(good, {}, 0x00), (dw_good, {}, 0x00), (pool_good, {}, 0x00),
             (good, {22: 8}, 0x05), (good, {23: 16}, 0x05), (dw_good, {23: 0}, 0x05),
             (good, {24: 0x111183}, 0x0B), (dw_good, {24: 0x111134}, 0x0B), (good, {24: 0x111130}, 0x0B),
             (good, {24: 0x111033}, 0x0C), (good, {24: 0x118133}, 0x0C),
             (good, {24: 0x101133}, 0x0D), (good, {24: 0x811133}, 0x0D),
             (good, {25: 0x01010108}, 0x0E), (good, {22: 2 | (8 << 16), 24: 0x141133, 25: 0}, 0x0E),
             (good, {22: 8 | (4096 << 16)}, 0x06), (good, {23: 2049 | (16 << 16)}, 0x06),
             (good, {23: 16 | (4097 << 16)}, 0x06), (good, {23: 320 | (16 << 16)}, 0x06),
             (good, {22: 8 | (300 << 16), 25: 0x01010101}, 0x06), (good, {22: 300 | (230 << 16)}, 0x06),
             (pool_good, wide, 0x0F), (pool_good, fits, 0x00),
             (good, {18: base + 0x9000}, 0x08), (good, {0: residual, 26: base + 0xE800}, 0x08),
             (good, {0: residual, 26: base + 0xA000}, 0x00), (good, {0: residual, 26: base + 0xA010}, 0x07),
             (pool_good, {0: OP_MAXPOOL | (1 << 8) | (OFMT_INT8 << 12)}, 0x03),
             (pool_good, {0: OP_MAXPOOL | (1 << 8) | (1 << 10) | (2 << 12)}, 0x03),
             (pool_good, {0: OP_MAXPOOL | (OFMT_INT8 << 12) | (1 << 20)}, 0x04),
             (pool_good, {0: OP_MAXPOOL | (OFMT_INT8 << 12) | (1 << 22)}, 0x04),
             (good, {1: 1}, 0x09), (pool_good, {6: base + 0x2000}, 0x09), (dw_good, {23: 16 | (16 << 16)}, 0x09),
             (good, {24: 0x1111133}, 0x09)]
    for start, change, expected in cases:
        fields = dict(start)
        fields.update(change)
        code = model.lib.mld_model_validate(descriptor(fields), 512, 32)
        check(code == expected, "window descriptor %s: code %#x, expected %#x"
              % ({k: hex(v) for k, v in change.items()}, code, expected))

    # Check the K limit of a convolution at the edge in both builds
    for spm_kib, c, kernel, fmt, expected in ((512, 288, 0x111133, FMT_INT8, 0x00), (512, 289, 0x111133, FMT_INT8, 0x06),
                                              (512, 128, 0x111133, FMT_BF16, 0x00), (512, 129, 0x111133, FMT_BF16, 0x06),
                                              (64, 256, 0x111111, FMT_INT8, 0x00), (64, 28, 0x111133, FMT_INT8, 0x06),
                                              (64, 64, 0x111122, FMT_INT8, 0x00), (64, 65, 0x111122, FMT_INT8, 0x06)):
        fields = dict(good)
        out = OFMT_INT32 if fmt == FMT_INT8 else OFMT_FP32
        fields.update({0: OP_CONV | (fmt << 8) | (fmt << 10) | (out << 12), 22: 4 | (4 << 16), 23: c | (8 << 16),
                       24: kernel, 25: 0, 18: 0xFFFFFFFF, 19: 0xFF})
        code = model.lib.mld_model_validate(descriptor(fields), spm_kib, 32 if spm_kib == 512 else 8)
        check(code == expected, "%d KiB convolution C %d kernel %#x %s: code %#x, expected %#x"
              % (spm_kib, c, kernel, NAMES[fmt], code, expected))


def window_tests(model, rng, check):
    test_conv(model, rng, check)
    test_dw_pool(model, rng, check)
    test_pool_special(model, check)
    test_residual(model, rng, check)
    test_epilogue(model, rng, check)
    test_inf_padding(model, rng, check)
    test_dw_exception(model, rng, check)
    test_window_validate(model, check)
