#!/usr/bin/env python3
"""Descriptor ring and expected results for the command unit testbench."""
import random
import struct
import sys
import zlib

ROWS, DCOLS, SPM_KIB = (int(x) for x in sys.argv[1:4])
OUT = sys.argv[4]

HALF = SPM_KIB * 512
NMAX = SPM_KIB * 8
MIN_STAGE = 2 * (2 * 8 * 32 * 4)
DUMP = 4096
KMAX = ((HALF - (NMAX // 32) * 384 - MIN_STAGE) // 80) // 32 * 32
RING_BASE = 0x10000
RING_SIZE = 128
WIN_BASE = 0x100000
WIN_LIMIT = 0x10000000

rng = random.Random(7)

# Limits stated in the user guide
assert (SPM_KIB, KMAX, NMAX) in ((512, 2592, 4096), (64, 256, 512)), (KMAX, NMAX)


def cdiv(a, b):
    return -(-a // b)


def esize(f):
    return 2 if f == 3 else 1


def osize(f):
    return {0: 1, 1: 1, 2: 1, 3: 2, 4: 4, 5: 4}.get(f, 1)


def tile_height(m, n, k, fa, fb, of, dump, res=0):
    """Tallest tile that fits a job's half of the scratchpad."""
    kc = cdiv(k, 32) * 32
    p = 0 if of in (4, 5) else cdiv(n, 32) * 384
    bbuf = kc * 32 * esize(fb)
    for mtlog in range(8, 2, -1):
        mt = 1 << mtlog
        for nb, ns in ((3, 4), (2, 2)):
            abuf = mt * kc * esize(fa)
            sbuf = 2 * mt * 32 * osize(of) * (2 if res else 1) + (DUMP if dump else 0)
            if p + nb * bbuf + 2 * abuf + ns * sbuf <= HALF:
                return mt, nb == 3
    return None, False


def window_geometry(w):
    """Fields of a window descriptor and its output size."""
    g = dict(h=w[22] & 0xFFFF, w=w[22] >> 16, c=w[23] & 0xFFFF, co=w[23] >> 16,
             kh=w[24] & 15, kw=(w[24] >> 4) & 15, sh=(w[24] >> 8) & 15, sw=(w[24] >> 12) & 15,
             dh=(w[24] >> 16) & 15, dw=(w[24] >> 20) & 15,
             pt=w[25] & 0xFF, pb=(w[25] >> 8) & 0xFF, pl=(w[25] >> 16) & 0xFF, pr=w[25] >> 24)
    g["cg"] = cdiv(g["c"], 32)
    eh = g["h"] + g["pt"] + g["pb"] - g["dh"] * (g["kh"] - 1) - 1
    ew = g["w"] + g["pl"] + g["pr"] - g["dw"] * (g["kw"] - 1) - 1
    g["oh"] = eh // g["sh"] + 1 if g["sh"] and eh >= 0 else 0
    g["ow"] = ew // g["sw"] + 1 if g["sw"] and ew >= 0 else 0
    return g


def band_rows(g, r):
    return min(g["h"], (r - 1) * g["sh"] + (g["kh"] - 1) * g["dh"] + 1)


def window_fit(op, g, fa, fb, of, dump, res):
    """Tallest tile of whole output rows that fits, trying every R from the top."""
    conv = op == 2
    n = g["co"] if conv else g["c"]
    p = 0 if of in (4, 5) or op >= 4 else cdiv(n, 32) * 384
    if conv:
        bbuf = g["kh"] * g["kw"] * g["cg"] * 32 * 32 * esize(fb)
    elif op == 3:
        bbuf = g["kh"] * g["kw"] * 32 * esize(fb)
    else:
        bbuf = 0
    groups = g["cg"] if conv else 1
    best = None
    for r in range(1, min(g["oh"], 256) + 1):
        mt = r * g["ow"]
        if mt > 256:
            break
        abuf = groups * band_rows(g, r) * g["w"] * 32 * esize(fa)
        sbuf = 2 * mt * 32 * osize(of) * (2 if res else 1) + (DUMP if dump else 0)
        if p + 2 * bbuf + 2 * abuf + 2 * sbuf <= HALF:
            best = (r, p + 3 * bbuf + 2 * abuf + 4 * sbuf <= HALF)
    return best


def expected_code(w, crc_ok):
    op = w[0] & 0xFF
    fa, fb, of = (w[0] >> 8) & 3, (w[0] >> 10) & 3, (w[0] >> 12) & 7
    dump = (w[0] >> 19) & 1
    clip = (w[0] >> 21) & 1
    relu = (w[0] >> 20) & 1
    nochk = (w[0] >> 18) & 1
    res = (w[0] >> 22) & 1
    raw = of in (4, 5)
    win = op in (2, 3, 4, 5)
    pool = op in (4, 5)
    m, n, k = w[1] & 0xFFFF, w[1] >> 16, w[2] & 0xFFFF
    g = window_geometry(w) if win else None
    fit = None

    def addr(i):
        return w[i] | ((w[i + 1] & 0xFF) << 32)

    codes = []
    if not crc_ok:
        codes.append(0x01)
    if op not in (1, 2, 3, 4, 5):
        codes.append(0x02)
    is_int = fa == 0
    if of > 5 or is_int != (fb == 0) or is_int != (of in (0, 4)) or (pool and (fb != fa or of != fa)):
        codes.append(0x03)
    if (clip and of != 0) or (relu and raw) or (dump and nochk) or (dump and op in (3, 4, 5)) or \
            (pool and (relu or clip or res)):
        codes.append(0x04)
    emax = max(esize(fa), esize(fb))
    if win:
        if g["h"] == 0 or g["w"] == 0 or g["c"] == 0 or (op == 2 and g["co"] == 0):
            codes.append(0x05)
        kmax = 7 if op == 2 else 3
        if not (1 <= g["kh"] <= kmax and 1 <= g["kw"] <= kmax):
            codes.append(0x0B)
        if not (1 <= g["sh"] <= 7 and 1 <= g["sw"] <= 7):
            codes.append(0x0C)
        if not (1 <= g["dh"] <= 7 and 1 <= g["dw"] <= 7):
            codes.append(0x0D)
        if max(g["pt"], g["pb"], g["pl"], g["pr"]) > 7 or \
                g["h"] + g["pt"] + g["pb"] < g["dh"] * (g["kh"] - 1) + 1 or \
                g["w"] + g["pl"] + g["pr"] < g["dw"] * (g["kw"] - 1) + 1:
            codes.append(0x0E)
        kconv = g["kh"] * g["kw"] * g["cg"] * 32
        if g["h"] > 4095 or g["w"] > 4095 or g["c"] > 2048 or (op == 2 and g["co"] > NMAX) or \
                g["ow"] > 256 or g["oh"] * g["ow"] > 65535 or (op == 2 and kconv * emax > KMAX):
            codes.append(0x06)
        if not codes:
            fit = window_fit(op, g, fa, fb, of, dump, res)
            if fit is None:
                codes.append(0x0F)
        m = g["oh"] * g["ow"]
        n = g["co"] if op == 2 else g["c"]
        k = kconv if op == 2 else g["kh"] * g["kw"]
        mt = fit[0] * g["ow"] if fit else None
    else:
        if m == 0 or n == 0 or k == 0:
            codes.append(0x05)
        mt, wide = tile_height(m, n, k, fa, fb, of, dump, res)
        fit = (None, wide)
        if cdiv(k, 32) * 32 * emax > KMAX or n > NMAX or mt is None:
            codes.append(0x06)
    noparam = raw or pool
    regions = [4] + ([] if pool else [6]) + [8] + ([] if noparam else [10]) + [12] + ([14] if dump else []) + \
        ([26] if res else [])
    if any(addr(i) % 32 for i in regions):
        codes.append(0x07)
    if mt is not None and m and n and k:
        nb = cdiv(n, 32)
        if win:
            mtiles = cdiv(g["oh"], fit[0])
            ea = g["cg"] * g["h"] * g["w"] * 32 * esize(fa)
            eb = nb * k * 32 * esize(fb) if op == 2 else g["cg"] * k * 32 * esize(fb)
        else:
            mtiles = cdiv(m, mt)
            ea = cdiv(k, 32) * m * 32 * esize(fa)
            eb = nb * k * 32 * esize(fb)
        ntiles = mtiles * cdiv(n, DCOLS - 1)
        ext = {4: ea, 6: eb, 8: nb * m * 32 * osize(of), 10: nb * 384, 12: 32, 14: ntiles * DUMP,
               26: nb * m * 32 * osize(of)}
        wb, wl = addr(16), addr(18)
        if any(addr(i) < wb or addr(i) + ext[i] > wl for i in regions):
            codes.append(0x08)
    rsv = (w[0] & 0xFF808000) or (w[20] >> 24) or (w[27] >> 8)
    rsv = rsv or any(w[i] >> 8 for i in (5, 7, 9, 11, 13, 15, 17, 19)) or any(w[28:31])
    if win:
        rsv = rsv or w[1] or w[2] or (w[24] >> 24) or (op != 2 and w[23] >> 16) or (pool and (w[6] or w[7] & 0xFF))
    else:
        rsv = rsv or (w[2] >> 16) or any(w[22:26])
    if rsv:
        codes.append(0x09)
    order = [0x01, 0x02, 0x03, 0x04, 0x05, 0x0B, 0x0C, 0x0D, 0x0E, 0x06, 0x0F, 0x07, 0x08, 0x09]
    code = min(codes, key=order.index) if codes else 0
    return code, mt, fit


next_free = WIN_BASE


def plan(w, mt, fit, width):
    """Expected tiles, band loads, residual loads and window geometry of a good job, in planner order."""
    op = w[0] & 0xFF
    fa, of = (w[0] >> 8) & 3, (w[0] >> 12) & 7
    res = (w[0] >> 22) & 1
    ob = osize(of)
    raddr = w[26] | (w[27] << 32)
    tiles, bands, resid = [], [], []
    if op == 1:
        m, n = w[1] & 0xFFFF, w[1] >> 16
        rows_per_tile, ow = mt, 1
        mtiles = cdiv(m, mt)
    else:
        g = window_geometry(w)
        m = g["oh"] * g["ow"]
        n = g["co"] if op == 2 else g["c"]
        r = fit[0]
        rows_per_tile = r * g["ow"]
        mtiles = cdiv(g["oh"], r)
        bspan = (r - 1) * g["sh"] + (g["kh"] - 1) * g["dh"] + 1
        rowb = g["w"] * 32 * esize(fa)
        plane = g["h"] * rowb
    for t in range(mtiles):
        m0 = t * rows_per_tile
        mrows = min(rows_per_tile, m - m0)
        iy0 = iylo = 0
        amem = 0
        if op != 1:
            iy0 = t * r * g["sh"] - g["pt"]
            iylo = max(0, iy0)
            iyhi = min(g["h"] - 1, iy0 + bspan - 1)
            # A band wholly in the padding loads input row 0 alone
            empty = iyhi < iylo
            amem = w[4] + (0 if empty else iylo * rowb)
            for grp in range(g["cg"]):
                bands.append((amem + grp * plane, (1 if empty else iyhi - iylo + 1) * rowb))
        if op in (1, 2):
            stripes = [(n0, min(width, n - n0)) for n0 in range(0, n, width)]
        else:
            stripes = []
            for grp in range(g["cg"]):
                end = min(n, grp * 32 + 32)
                stripes += [(n0, min(width, end - n0)) for n0 in range(grp * 32, end, width)]
        for n0, nc in stripes:
            tiles.append((m0, mrows, n0, nc, iy0, iylo, amem + (n0 // 32) * plane if op in (3, 4, 5) else amem,
                          plane if op == 2 else 0))
            if res:
                base = raddr + ((n0 // 32) * m + m0) * 32 * ob
                resid.append((base, mrows * 32 * ob))
                if n0 % 32 + nc > 32:
                    resid.append((base + m * 32 * ob, mrows * 32 * ob))
    # B blocks stay for the whole job when each has its own buffer, except for window tiles
    k = w[2] & 0xFFFF if op == 1 else (g["kh"] * g["kw"] * g["cg"] * 32 if op == 2 else g["kh"] * g["kw"])
    nblk = cdiv(n, 32) if op in (1, 2) else g["cg"]
    slices = cdiv(k, ROWS) if op in (1, 2) else 1
    resident = op in (1, 2) and nblk <= (3 if fit[1] else 2)
    bloads = 0 if op in (4, 5) else (1 if resident else mtiles) * nblk * slices
    ccfg = 0
    if op != 1:
        c = g["c"]
        fields = [(op - 1 if op < 4 else 3, 0), (int(op == 5), 2), (g["h"], 3), (g["w"], 15), (g["ow"], 27),
                  (g["kh"], 36), (g["kw"], 39), (g["sh"], 42), (g["sw"], 45), (g["dh"], 48), (g["dw"], 51),
                  (g["pl"], 54), (g["cg"], 57), (c - (g["cg"] - 1) * 32, 64)]
        for v, lsb in fields:
            ccfg |= v << lsb
    return tiles, bands, resid, ccfg, bloads


def alloc(size):
    global next_free
    a = next_free
    next_free += (size + 0xFFF) & ~0xFFF
    return a


def gemm(m, n, k, fa=0, fb=0, of=0, flags=0, cookie=None):
    nb, nk = cdiv(n, 32), cdiv(k, 32)
    w = [0] * 32
    w[0] = 1 | (fa << 8) | (fb << 10) | (of << 12) | flags
    w[1] = m | (n << 16)
    w[2] = k
    a = alloc(nk * m * 32 * esize(fa))
    b = alloc(nb * k * 32 * esize(fb))
    c = alloc(nb * m * 32 * osize(of))
    p = alloc(nb * 384)
    s = alloc(32)
    d = alloc(cdiv(m, 8) * cdiv(n, DCOLS - 1) * 4096)
    r = alloc(nb * m * 32 * osize(of)) if flags & (1 << 22) else 0
    for i, v in zip((4, 6, 8, 10, 12, 14, 26), (a, b, c, p, s, d, r)):
        w[i], w[i + 1] = v & 0xFFFFFFFF, v >> 32
    w[16], w[17] = WIN_BASE, 0
    w[18], w[19] = WIN_LIMIT, 0
    w[20] = 0x7F8003
    w[21] = cookie if cookie is not None else rng.getrandbits(32)
    return w


def window(op, h, wd, c, co=0, kh=3, kw=3, sh=1, sw=1, dh=1, dw=1, pad=(1, 1, 1, 1), fa=0, fb=0, of=0,
           flags=0, cookie=None):
    """Window descriptor with its regions allocated in the window."""
    w = [0] * 32
    w[0] = op | (fa << 8) | (fb << 10) | (of << 12) | flags
    w[22] = h | (wd << 16)
    w[23] = c | (co << 16)
    w[24] = kh | (kw << 4) | (sh << 8) | (sw << 12) | (dh << 16) | (dw << 20)
    w[25] = pad[0] | (pad[1] << 8) | (pad[2] << 16) | (pad[3] << 24)
    g = window_geometry(w)
    cg = g["cg"]
    nb = cdiv(co, 32) if op == 2 else cg
    m = max(g["oh"], 1) * max(g["ow"], 1)
    a = alloc(cg * h * wd * 32 * esize(fa))
    if op == 2:
        b = alloc(nb * kh * kw * cg * 32 * 32 * esize(fb))
    elif op == 3:
        b = alloc(cg * kh * kw * 32 * esize(fb))
    else:
        b = 0
    c_addr = alloc(nb * m * 32 * osize(of))
    p = alloc(nb * 384)
    s = alloc(32)
    d = alloc(m * cdiv(max(co, 1), DCOLS - 1) * 4096) if flags & (1 << 19) else 0
    r = alloc(nb * m * 32 * osize(of)) if flags & (1 << 22) else 0
    for i, v in zip((4, 6, 8, 10, 12, 14, 26), (a, b, c_addr, p, s, d, r)):
        w[i], w[i + 1] = v & 0xFFFFFFFF, v >> 32
    w[16], w[17] = WIN_BASE, 0
    w[18], w[19] = WIN_LIMIT, 0
    w[20] = 0x7F8003
    w[21] = cookie if cookie is not None else rng.getrandbits(32)
    return w


def seal(w, bad_crc=False):
    body = struct.pack("<31I", *w[:31])
    w[31] = zlib.crc32(body) & 0xFFFFFFFF
    if bad_crc:
        w[31] ^= 0x00010000
    return w


jobs = []
fits = {}


def add(w, bad_crc=False, inject="none", phase=0):
    seal(w, bad_crc)
    crc_ok = zlib.crc32(struct.pack("<31I", *w[:31])) & 0xFFFFFFFF == w[31]
    code, mt, fit = expected_code(w, crc_ok)
    fits[len(jobs)] = fit
    if inject == "fetch":
        code = 0x0A
    code = {"rderr": 0x10, "poison": 0x20, "wrerr": 0x12, "stcount": 0x21, "fatal": 0x40,
            "watchdog": 0x30}.get(inject, code)
    jobs.append((w, code, mt, inject, phase))


def set_word(w, i, v):
    w[i] = v
    return w


# Good jobs of several shapes
add(gemm(40, 70, 50, flags=1 << 16))
add(gemm(256, 64, 256))
add(gemm(17, 33, 300, fa=1, fb=3, of=3))
# One failure per code, then a descriptor with several failures
add(gemm(8, 8, 8), bad_crc=True)
w = gemm(8, 8, 8); w[0] = (w[0] & ~0xFF) | 0x02; add(w)
add(gemm(8, 8, 8, fa=0, fb=1, of=0))
add(gemm(8, 8, 8, of=3))
add(gemm(8, 8, 8, of=4, flags=1 << 21))
w = gemm(8, 8, 8, of=4, flags=1 << 20); add(w)
w = gemm(8, 8, 8, flags=(1 << 19) | (1 << 18)); add(w)
w = gemm(8, 8, 8, of=5, fa=1, fb=1); w[10] |= 8; add(w)
add(gemm(0, 8, 8))
add(gemm(8, 8, KMAX + 32))
add(gemm(8, NMAX + 1, 8))
# Jobs exactly at the limits
add(gemm(8, 32, KMAX))
add(gemm(8, NMAX, 8))
w = gemm(8, 8, 8); w[8] += 4; add(w)
w = gemm(8, 8, 8); w[18] = w[8] + 100; add(w)
w = gemm(8, 8, 8); w[25] = 1; add(w)
w = gemm(8, 8, 8); w[5] |= 0x100; add(w)
add(gemm(8, 8, 8), inject="fetch")
w = gemm(0, 8, 8); w[0] = (w[0] & ~0xFF) | 0x07; w[9] = 0; w[8] |= 1; add(w)
# A job whose first load fails, then a good job behind it
add(gemm(64, 64, 64), inject="rderr")
add(gemm(48, 96, 96, flags=1 << 17))
# A small job with a dump and a barrier job behind a long one
add(gemm(20, 40, 40, flags=1 << 19))
add(gemm(128, 128, 128))
add(gemm(16, 16, 32, flags=(1 << 17) | (1 << 16)))
# Errors reported by other units while a job runs, each followed by a good job
add(gemm(64, 96, 64), inject="poison")
add(gemm(32, 32, 32))
add(gemm(64, 64, 32), inject="wrerr")
add(gemm(40, 40, 40, of=4))
# Raw output with one k-block, too tall for 256-row staging in the reduced build
add(gemm(80, 40, 32, of=4))
add(gemm(64, 64, 32), inject="stcount")
add(gemm(24, 200, 72, flags=1 << 16))
# A job past its own cycle budget
w = gemm(64, 64, 64); w[3] = 40; add(w, inject="watchdog")
# A GEMM of several M-tiles, so that A buffers are reused while tiles of the previous M-tile may be open
add(gemm(600, 40, 64))
# Window jobs at both sizes; a convolution's K must stay within the build's limit
FULL = SPM_KIB == 512
if FULL:
    add(window(2, 40, 30, 40, co=40, kh=3, kw=3, pad=(1, 1, 1, 1), flags=1 << 16))
    add(window(2, 33, 29, 64, co=70, kh=3, kw=3, sh=2, sw=2, dh=2, dw=1, pad=(2, 1, 1, 1)))
else:
    add(window(2, 20, 15, 32, co=20, kh=2, kw=2, pad=(1, 0, 1, 0), flags=1 << 16))
    add(window(2, 17, 23, 16, co=9, kh=2, kw=3, sh=2, sw=1, dh=2, dw=2, pad=(1, 2, 2, 1)))
add(window(3, 24, 20, 70, kh=3, kw=3, pad=(1, 1, 1, 1)))
add(window(4, 16, 16, 40, kh=2, kw=2, sh=2, sw=2, pad=(0, 0, 0, 0)))
add(window(5, 15, 13, 33, kh=3, kw=3, sh=2, sw=2, pad=(1, 1, 1, 1), fa=1, fb=1, of=1))
# Window jobs at the limits: the K and N limits of a convolution, 2048 channels, H of 4095 and OW of 256
if FULL:
    add(window(2, 5, 4, 288, co=32, kh=3, kw=3, pad=(1, 1, 1, 1)))
else:
    add(window(2, 5, 4, 64, co=32, kh=2, kw=2, pad=(1, 0, 1, 0)))
add(window(2, 2, 2, 32, co=NMAX, kh=1, kw=1, pad=(0, 0, 0, 0)))
add(window(3, 2, 2, 2048, kh=1, kw=1, pad=(0, 0, 0, 0)))
add(window(4, 4095, 1, 1, kh=1, kw=1, pad=(0, 0, 0, 0)))
add(window(5, 2, 256, 32, kh=1, kw=1, pad=(0, 0, 0, 0)))
add(gemm(16, 16, 16))
# Window jobs that end with a read error and with poison, each followed by a good job
add(window(2, 20, 12, 32, co=16, kh=2, kw=2, pad=(0, 0, 0, 0)), inject="rderr")
add(window(3, 20, 12, 40, kh=2, kw=2, pad=(0, 0, 0, 0)))
add(window(3, 30, 12, 40, kh=3, kw=3, pad=(1, 1, 1, 1)), inject="poison")
add(window(4, 16, 16, 40, kh=2, kw=2, sh=2, sw=2, pad=(0, 0, 0, 0)))
# Residual adds on a GEMM, a convolution and a depthwise convolution
add(gemm(70, 45, 40, flags=1 << 22))
add(window(2, 12, 10, 32, co=33, kh=2, kw=2, pad=(0, 1, 0, 1), flags=1 << 22))
add(window(3, 10, 9, 40, kh=3, kw=2, fa=3, fb=3, of=3, flags=1 << 22))
# Window descriptors: one failure per rule, each followed by a good job
add(window(2, 8, 8, 32, co=32, kh=0))
add(gemm(16, 16, 16))
add(window(3, 8, 8, 32, kh=4, kw=3))
add(window(2, 8, 8, 32, co=32, sh=0))
add(window(4, 8, 8, 32, sw=8, of=0))
add(gemm(16, 16, 16))
add(window(2, 8, 8, 32, co=32, dh=0))
add(window(5, 8, 8, 32, dw=9))
add(gemm(16, 16, 16))
add(window(2, 8, 8, 32, co=32, pad=(8, 0, 0, 0)))
add(window(3, 2, 8, 32, kh=3, dh=2, pad=(0, 0, 1, 1)))
add(gemm(16, 16, 16))
add(window(2, 8, 8, 32, co=32, kh=7, kw=7, pad=(0, 0, 0, 0), dw=2))
add(window(2, 0, 8, 32, co=32))
add(window(2, 8, 8, 32, co=0))
add(gemm(16, 16, 16))
add(window(2, 8, 300, 32, co=32, pad=(1, 1, 1, 1)))
add(window(3, 4096, 8, 32))
add(window(4, 8, 8, 2049, kh=2, kw=2, sh=2, sw=2, pad=(0, 0, 0, 0)))
add(window(2, 8, 8, 32, co=NMAX + 1))
add(window(2, 4, 4, KMAX // 9 + 32, co=32, kh=3, kw=3))
add(window(4, 8, 257, 32, kh=1, kw=1, pad=(0, 0, 0, 0)))
add(gemm(16, 16, 16))
if SPM_KIB == 512:
    add(window(2, 50, 600, 32, co=32, kh=7, kw=7, sw=3, dh=7, pad=(3, 3, 3, 3)))
else:
    add(window(2, 50, 100, 32, co=32, kh=2, kw=2, dh=7, pad=(0, 0, 0, 0)))
add(window(3, 8, 8, 32, fb=1))
add(window(4, 8, 8, 32, kh=2, kw=2, sh=2, sw=2, pad=(0, 0, 0, 0), fa=1, fb=1, of=3))
add(window(5, 8, 8, 32, kh=2, kw=2, sh=2, sw=2, pad=(0, 0, 0, 0), flags=1 << 20))
add(window(3, 8, 8, 32, flags=1 << 19))
add(gemm(16, 16, 16))
add(set_word(window(2, 8, 8, 32, co=32, kh=2, kw=2), 1, 5))
add(set_word(window(3, 8, 8, 32), 23, 32 | (4 << 16)))
add(set_word(window(4, 8, 8, 32, kh=2, kw=2, sh=2, sw=2, pad=(0, 0, 0, 0)), 6, 0x1000))
add(set_word(window(2, 8, 8, 32, co=32, kh=2, kw=2), 24, 0x01111122))
add(gemm(16, 16, 16))
w = window(2, 8, 8, 32, co=32, kh=2, kw=2); w[8] |= 8; add(w)
w = window(3, 8, 8, 32, flags=1 << 22); w[26] |= 16; add(w)
w = window(2, 8, 8, 32, co=32, kh=2, kw=2); w[18] = w[8] + 64; add(w)
w = window(2, 8, 8, 32, co=32, kh=2, kw=2, flags=1 << 22); w[18] = w[26] + 64; add(w)
add(gemm(16, 16, 16))
# Jobs planned with two committed columns
add(gemm(30, 100, 64), phase=1)
add(gemm(70, 31, 40, fa=3, fb=3, of=5, flags=1 << 19), phase=1)
add(gemm(9, 250, 33, fa=2, fb=1, of=1), phase=1)
add(window(3, 9, 11, 64, kh=2, kw=3, pad=(1, 0, 0, 1), flags=1 << 22), phase=1)
add(window(2, 8, 8, 32, co=40, kh=2, kw=2, pad=(0, 1, 0, 1), flags=1 << 22), phase=1)
# A fatal error stops the engine; the job behind it may or may not have been fetched
add(gemm(64, 64, 64), inject="fatal", phase=2)
add(gemm(16, 16, 16), phase=2)

with open(OUT + "/mem.txt", "w") as f:
    for i, (w, *_rest) in enumerate(jobs):
        for j, v in enumerate(w):
            f.write("%x %08x\n" % ((RING_BASE + i * 128 + j * 4) >> 2, v))
with open(OUT + "/jobs.txt", "w") as f:
    f.write("%d %x %d %d %d\n" % (len(jobs), RING_BASE, RING_SIZE, sum(1 for j in jobs if j[4] == 0),
                                  sum(1 for j in jobs if j[4] <= 1)))
    for i, (w, code, mt, inject, phase) in enumerate(jobs):
        m, n, k = w[1] & 0xFFFF, w[1] >> 16, w[2] & 0xFFFF
        of = (w[0] >> 12) & 7
        width = DCOLS - 1 if phase >= 1 else DCOLS
        tiles = cdiv(m, mt) * cdiv(n, width) if code == 0 and mt else 0
        inj = {"none": 0, "fetch": 1, "rderr": 2, "poison": 3, "wrerr": 4, "stcount": 5, "fatal": 6, "watchdog": 7}[inject]
        sa, wl = w[12] | (w[13] << 32), w[18] | (w[19] << 32)
        stsw = int(code not in (0x01, 0x0A) and sa % 32 == 0 and WIN_BASE <= sa and sa + 32 <= wl)
        if phase == 2 and inject == "none":
            stsw, code = 2, 0x40
        op = w[0] & 0xFF
        fit = fits[i]
        afull = bfull = cdiv(k, ROWS)
        if op in (2, 3, 4, 5) and fit:
            g = window_geometry(w)
            m, n = g["oh"] * g["ow"], (g["co"] if op == 2 else g["c"])
            k = g["kh"] * g["kw"] * (g["cg"] * 32 if op == 2 else 1)
            afull = g["cg"] if op == 2 else 1
            bfull = cdiv(k, ROWS) if op == 2 else (1 if op == 3 else 0)
        planned = code == 0 or inject not in ("none", "fetch")
        if planned and mt:
            ptiles, bands, resid, ccfg, bloads = plan(w, mt, fit, width)
            tiles = len(ptiles) if code == 0 else 0
            with open(OUT + "/plan_%d.txt" % i, "w") as pf:
                pf.write("C %x\n" % ccfg)
                pf.write("B %d\n" % bloads)
                for t in ptiles:
                    pf.write("T %d %d %d %d %d %d %x %x\n" % t)
                for b in bands:
                    pf.write("A %x %x\n" % b)
                for r in resid:
                    pf.write("R %x %x\n" % r)
                pf.write("E\n")
        f.write("%d %x %d %d %d %d %d %x %x %d %x %x %d %d %d %x %x %d %d %d %d %d %d\n" % (
            i, code, m, n, k, osize(of), tiles, w[8] | (w[9] << 32), w[12] | (w[13] << 32),
            inj, w[21], w[14] | (w[15] << 32), mt or 0, (w[0] >> 16) & 0x7F, stsw,
            w[4] | (w[5] << 32), w[6] | (w[7] << 32), esize((w[0] >> 8) & 3), esize((w[0] >> 10) & 3),
            op, afull, bfull, int(planned and mt is not None)))
print("generated %d descriptors, KMAX %d bytes, NMAX %d" % (len(jobs), KMAX, NMAX))
for i, (w, code, mt, inject, phase) in enumerate(jobs):
    print("  job %2d expects code 0x%02x tile height %s" % (i, code, mt))
