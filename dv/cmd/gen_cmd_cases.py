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
RING_SIZE = 64
WIN_BASE = 0x100000
WIN_LIMIT = 0x4000000

rng = random.Random(7)

# Limits stated in the user guide
assert (SPM_KIB, KMAX, NMAX) in ((512, 2592, 4096), (64, 256, 512)), (KMAX, NMAX)


def cdiv(a, b):
    return -(-a // b)


def esize(f):
    return 2 if f == 3 else 1


def osize(f):
    return {0: 1, 1: 1, 2: 1, 3: 2, 4: 4, 5: 4}.get(f, 1)


def tile_height(m, n, k, fa, fb, of, dump):
    """Tallest tile that fits a job's half of the scratchpad."""
    kc = cdiv(k, 32) * 32
    p = 0 if of in (4, 5) else cdiv(n, 32) * 384
    bbuf = kc * 32 * esize(fb)
    for mtlog in range(8, 2, -1):
        mt = 1 << mtlog
        for nb, ns in ((3, 4), (2, 2)):
            abuf = mt * kc * esize(fa)
            sbuf = 2 * mt * 32 * osize(of) + (DUMP if dump else 0)
            if p + nb * bbuf + 2 * abuf + ns * sbuf <= HALF:
                return mt
    return None


def expected_code(w, crc_ok):
    op = w[0] & 0xFF
    fa, fb, of = (w[0] >> 8) & 3, (w[0] >> 10) & 3, (w[0] >> 12) & 7
    dump = (w[0] >> 19) & 1
    clip = (w[0] >> 21) & 1
    relu = (w[0] >> 20) & 1
    nochk = (w[0] >> 18) & 1
    raw = of in (4, 5)
    m, n, k = w[1] & 0xFFFF, w[1] >> 16, w[2] & 0xFFFF

    def addr(i):
        return w[i] | ((w[i + 1] & 0xFF) << 32)

    codes = []
    if not crc_ok:
        codes.append(0x01)
    if op != 1:
        codes.append(0x02)
    is_int = fa == 0
    if of > 5 or is_int != (fb == 0) or is_int != (of in (0, 4)):
        codes.append(0x03)
    if (clip and of != 0) or (relu and raw) or (dump and nochk):
        codes.append(0x04)
    if m == 0 or n == 0 or k == 0:
        codes.append(0x05)
    emax = max(esize(fa), esize(fb))
    mt = tile_height(m, n, k, fa, fb, of, dump)
    if cdiv(k, 32) * 32 * emax > KMAX or n > NMAX or mt is None:
        codes.append(0x06)
    regions = [4, 6, 8] + ([] if raw else [10]) + [12] + ([14] if dump else [])
    if any(addr(i) % 32 for i in regions):
        codes.append(0x07)
    if mt is not None and m and n and k:
        nb, nk = cdiv(n, 32), cdiv(k, 32)
        ntiles = cdiv(m, mt) * cdiv(n, DCOLS - 1)
        ext = {4: nk * m * 32 * esize(fa), 6: nb * k * 32 * esize(fb), 8: nb * m * 32 * osize(of),
               10: nb * 384, 12: 32, 14: ntiles * DUMP}
        wb, wl = addr(16), addr(18)
        if any(addr(i) < wb or addr(i) + ext[i] > wl for i in regions):
            codes.append(0x08)
    rsv = (w[0] & 0xFFC08000) or (w[2] >> 16) or (w[20] >> 24)
    rsv = rsv or any(w[i] >> 8 for i in (5, 7, 9, 11, 13, 15, 17, 19)) or any(w[22:31])
    if rsv:
        codes.append(0x09)
    return min(codes) if codes else 0, mt


next_free = WIN_BASE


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
    for i, v in zip((4, 6, 8, 10, 12, 14), (a, b, c, p, s, d)):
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


def add(w, bad_crc=False, inject="none", phase=0):
    seal(w, bad_crc)
    crc_ok = zlib.crc32(struct.pack("<31I", *w[:31])) & 0xFFFFFFFF == w[31]
    code, mt = expected_code(w, crc_ok)
    if inject == "fetch":
        code = 0x0A
    code = {"rderr": 0x10, "poison": 0x20, "wrerr": 0x12, "stcount": 0x21, "fatal": 0x40,
            "watchdog": 0x30}.get(inject, code)
    jobs.append((w, code, mt, inject, phase))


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
# Jobs planned with two committed columns
add(gemm(30, 100, 64), phase=1)
add(gemm(70, 31, 40, fa=3, fb=3, of=5, flags=1 << 19), phase=1)
add(gemm(9, 250, 33, fa=2, fb=1, of=1), phase=1)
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
        width = DCOLS - 1 if phase == 1 else DCOLS
        tiles = cdiv(m, mt) * cdiv(n, width) if code == 0 and mt else 0
        inj = {"none": 0, "fetch": 1, "rderr": 2, "poison": 3, "wrerr": 4, "stcount": 5, "fatal": 6, "watchdog": 7}[inject]
        sa, wl = w[12] | (w[13] << 32), w[18] | (w[19] << 32)
        stsw = int(code not in (0x01, 0x0A) and sa % 32 == 0 and WIN_BASE <= sa and sa + 32 <= wl)
        if phase == 2 and inject == "none":
            stsw, code = 2, 0x40
        f.write("%d %x %d %d %d %d %d %x %x %d %x %x %d %d %d %x %x %d %d\n" % (
            i, code, m, n, k, osize(of), tiles, w[8] | (w[9] << 32), w[12] | (w[13] << 32),
            inj, w[21], w[14] | (w[15] << 32), mt or 0, (w[0] >> 16) & 0x3F, stsw,
            w[4] | (w[5] << 32), w[6] | (w[7] << 32), esize((w[0] >> 8) & 3), esize((w[0] >> 10) & 3)))
print("generated %d descriptors, KMAX %d bytes, NMAX %d" % (len(jobs), KMAX, NMAX))
for i, (w, code, mt, inject, phase) in enumerate(jobs):
    print("  job %2d expects code 0x%02x tile height %s" % (i, code, mt))
