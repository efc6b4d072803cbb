#!/usr/bin/env python3
"""Reference model cross-checks"""
import ctypes
import random
import struct
import sys
import zlib

import ml_dtypes
import numpy as np
import softfloatpy as sf

from mld_model_py import *  # noqa: F401,F403
from test_window import window_tests

FAILURES = []


def check(condition, message):
    if not condition:
        FAILURES.append(message)
        print("  FAIL " + message)


def f2u(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def u2f(u):
    return struct.unpack("<f", struct.pack("<I", u & 0xFFFFFFFF))[0]


def sf32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def sf_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical(bits):
    return 0x7FC00000 if (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) else bits


# Decode and unpack of every storage code
def test_decode(model):
    print("[decode] INT8, E4M3, E5M2 and all BF16 codes")
    dtypes = {FMT_E4M3: ml_dtypes.float8_e4m3fn, FMT_E5M2: ml_dtypes.float8_e5m2, FMT_BF16: ml_dtypes.bfloat16}
    for fmt, count in ((FMT_INT8, 256), (FMT_E4M3, 256), (FMT_E5M2, 256), (FMT_BF16, 65536)):
        codes = np.arange(count, dtype=np.uint16 if fmt == FMT_BF16 else np.uint8)
        if fmt == FMT_INT8:
            reference = codes.view(np.int8).astype(np.float32)
        else:
            reference = codes.view(dtypes[fmt]).astype(np.float32)
        errors = 0
        for code in range(count):
            value = model.lib.mld_model_decode(fmt, code)
            op_value = model.lib.mld_model_op_value(model.lib.mld_model_unpack(fmt, code))
            ref = float(reference[code])
            if np.isnan(ref):
                ok = np.isnan(value) and f2u(value) == 0x7FC00000
                ok = ok and (fmt == FMT_INT8 or np.isnan(op_value))
            else:
                ok = f2u(value) == f2u(ref)
                if fmt != FMT_INT8:
                    ok = ok and (op_value == ref and (ref != 0 or np.signbit(op_value) == np.signbit(ref)))
            if not ok:
                errors += 1
                if errors < 4:
                    print("    fmt %d code %#x model %r ref %r op %r" % (fmt, code, value, ref, op_value))
        check(errors == 0, "decode format %d: %d mismatches" % (fmt, errors))
    wide = model.lib.mld_model_widen(model.lib.mld_model_unpack(FMT_BF16, 0x3FC0))
    check(((wide >> 24) & 0x1FF) == 127 + 26 and (wide & 0xFFFFFF) == 0xC00000, "widen of 1.5")


# Encode with round to nearest even, against ml_dtypes
def test_encode(model, rng):
    print("[encode] E4M3, E5M2, BF16 against ml_dtypes, with saturation")
    cases = {FMT_E4M3: (ml_dtypes.float8_e4m3fn, 448.0), FMT_E5M2: (ml_dtypes.float8_e5m2, 57344.0),
             FMT_BF16: (ml_dtypes.bfloat16, 3.3895313892515355e38)}
    for fmt, (dtype, max_finite) in cases.items():
        exponents = rng.uniform(-30 if fmt != FMT_BF16 else -140, np.log2(max_finite), 6000)
        values = (rng.choice([-1.0, 1.0], 6000) * np.exp2(exponents)).astype(np.float32)
        grid = np.arange(256 if fmt != FMT_BF16 else 65536, dtype=np.uint16 if fmt == FMT_BF16 else np.uint8)
        exact = grid.view(dtype).astype(np.float32)
        exact = exact[np.isfinite(exact)]
        with np.errstate(over="ignore"):
            middle = (exact[:-1].astype(np.float64) + exact[1:]) / 2
        values = np.concatenate([values, exact, middle]).astype(np.float32)
        reference = values.astype(dtype)
        view = np.uint16 if fmt == FMT_BF16 else np.uint8
        errors = 0
        for value, ref in zip(values, reference.view(view)):
            if abs(float(value)) > max_finite:
                continue
            got = model.lib.mld_model_encode(fmt, float(value))
            ref_value = float(np.array([ref], dtype=view).view(dtype).astype(np.float32)[0])
            if np.isnan(ref_value) or np.isinf(ref_value):
                continue
            if got != int(ref):
                errors += 1
                if errors < 4:
                    print("    fmt %d value %r model %#x ref %#x" % (fmt, float(value), got, int(ref)))
        check(errors == 0, "encode format %d: %d mismatches" % (fmt, errors))
    check(model.lib.mld_model_encode(FMT_E4M3, 1000.0) == 0x7E, "E4M3 saturates to 448")
    check(model.lib.mld_model_encode(FMT_E5M2, -1e6) == 0xFB, "E5M2 saturates to -57344")
    check(model.lib.mld_model_encode(OFMT_INT8, 200.0) == 0x7F, "INT8 saturates to 127")


# Host fused multiply-add against softfloat f32_mulAdd
def random_f32(rng):
    kind = rng.integers(0, 10)
    if kind == 0:
        return int(rng.integers(0, 0x800000)) | (int(rng.integers(0, 2)) << 31)
    if kind == 1:
        return int(rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F7FFFFF, 0x00800000, 1,
                               0x80000001, 0x007FFFFF, 0x3F800000, 0xBF800000]))
    return int(rng.integers(0, 1 << 32))


def narrow_f32(rng, fmt):
    code = int(rng.integers(0, 65536 if fmt == FMT_BF16 else 256))
    return code, None


def test_fma(model, rng):
    print("[fma] host fmaf against softfloat f32_mulAdd, 12000 cases")
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    errors = 0
    for index in range(12000):
        if index % 3 == 0:
            a, b, c = random_f32(rng), random_f32(rng), random_f32(rng)
        else:
            # Narrow products, with accumulators near the subnormal range
            fmt_a = int(rng.integers(1, 4))
            fmt_b = int(rng.integers(1, 4))
            a = f2u(model.lib.mld_model_decode(fmt_a, int(rng.integers(0, 65536 if fmt_a == 3 else 256))))
            b = f2u(model.lib.mld_model_decode(fmt_b, int(rng.integers(0, 65536 if fmt_b == 3 else 256))))
            scale = int(rng.integers(-149, 30))
            c = f2u(float(np.float32(rng.uniform(-4, 4) * 2.0 ** scale)))
        got = model.lib.mld_model_fma_bits(a, b, c)
        ref = canonical(sf_bits(sf.f32_mul_add(sf32(a), sf32(b), sf32(c))))
        if (ref & 0x7FFFFFFF) > 0x7F800000:
            ref = 0x7FC00000
        if got != ref:
            errors += 1
            if errors < 4:
                print("    %08x * %08x + %08x model %08x softfloat %08x" % (a, b, c, got, ref))
    check(errors == 0, "fma: %d mismatches" % errors)


# Round-up add against softfloat with round toward +infinity
def test_add_up(model, rng):
    print("[add_up] two-sum upward add against softfloat round-max, 6000 cases")
    errors = 0
    max_mode = sf.RoundingMode.MAX
    for index in range(6000):
        a = abs(u2f(random_f32(rng))) if index % 2 else float(np.float32(rng.uniform(0, 1e-36)))
        b = abs(u2f(random_f32(rng))) if index % 3 else float(np.float32(rng.uniform(0, 100)))
        if not (np.isfinite(a) and np.isfinite(b)):
            continue
        got = f2u(model.lib.mld_model_add_up(a, b))
        sf.set_rounding_mode(max_mode)
        ref = sf_bits(sf.f32_add(sf32(f2u(a)), sf32(f2u(b))))
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        if got != ref:
            errors += 1
            if errors < 4:
                print("    %r + %r model %08x softfloat %08x" % (a, b, got, ref))
    check(errors == 0, "add_up: %d mismatches" % errors)
    check(model.lib.mld_model_round_up8(1.0 + 2 ** -20) == 1.0078125, "round_up8 of 1+2^-20")
    digits = (ctypes.c_float * 3)()
    for value in (1.2345678, -3.3e-39, 7.0e30, 1e-45):
        value = float(np.float32(value))
        model.lib.mld_model_digits(value, digits)
        total = float(digits[0]) + float(digits[1]) + float(digits[2])
        fits = all(d == 0 or (abs(f2u(d)) & 0xFFFF) == 0 or abs(d) < 2 ** -126 for d in digits)
        check(total == value and fits, "digits of %r" % value)


def test_crc(model, rng):
    print("[crc] CRC-32 against zlib")
    for length in (0, 1, 3, 124, 1000):
        data = bytes(rng.integers(0, 256, length, dtype=np.uint8))
        check(model.lib.mld_model_crc32(data, length) == zlib.crc32(data), "crc length %d" % length)


# Softfloat emulation of one output element, for an independent bit check
def emulate_element(a_row, b_col, rows):
    total = None
    for start in range(0, len(a_row), rows):
        acc = sf32(0)
        for k in range(start, min(start + rows, len(a_row))):
            acc = sf.f32_mul_add(sf32(f2u(a_row[k])), sf32(f2u(b_col[k])), acc)
        total = acc if total is None else sf.f32_add(total, acc)
    return canonical(sf_bits(total))


def test_order(model, rng):
    print("[order] accumulation order against a softfloat emulation")
    for fmt, rows in ((FMT_BF16, 32), (FMT_E4M3, 8), (FMT_E5M2, 8)):
        a_codes, a_vals = to_codes(rng.uniform(-3, 3, (5, 70)), fmt)
        b_codes, b_vals = to_codes(rng.uniform(-3, 3, (70, 3)), fmt)
        cls, c, _, _, _ = model.tile(a_codes, b_codes, fmt, fmt, rows=rows, dcols=8 if rows == 8 else 32)
        errors = 0
        for i in range(5):
            for j in range(3):
                if emulate_element(a_vals[i], b_vals[:, j], rows) != int(c[i, j]):
                    errors += 1
        check(errors == 0 and cls == VC_PASS, "order format %d rows %d: %d mismatches, class %d"
              % (fmt, rows, errors, cls))
    a = rng.integers(-128, 128, (20, 100))
    b = rng.integers(-128, 128, (100, 7))
    cls, c, _, _, _ = model.tile(a.astype(np.int8).view(np.uint8), b.astype(np.int8).view(np.uint8), FMT_INT8,
                                 FMT_INT8, rows=8, dcols=8)
    check(np.array_equal(c.view(np.int32), (a @ b).astype(np.int32)) and cls == VC_PASS, "INT8 tile against NumPy")


# The documents' 2x2 example through the job entry point
def test_two_by_two(model):
    print("[2x2] [[1,2],[3,4]] x [[5,6],[7,8]] with checksum dump")
    base = 0x1000_0000
    image = np.zeros(0x20000, dtype=np.uint8)
    a_addr, b_addr, c_addr, s_addr, d_addr = base + 0x1000, base + 0x2000, base + 0x3000, base + 0x4000, base + 0x8000
    for m, row in enumerate(((1, 2), (3, 4))):
        for k, value in enumerate(row):
            image[a_addr - base + m * 32 + k] = value
    for k, row in enumerate(((5, 6), (7, 8))):
        for n, value in enumerate(row):
            image[b_addr - base + k * 32 + n] = value
    fields = {0: 0x01 | (OFMT_INT32 << 12) | (1 << 19), 1: 2 | (2 << 16), 2: 2, 4: a_addr, 6: b_addr, 8: c_addr,
              12: s_addr, 14: d_addr, 16: base, 18: base + image.size, 21: 0xC0FFEE}
    code, st = model.job(descriptor(fields), base, image, base, rows=8, dcols=8, ring=5)
    c = image[c_addr - base:c_addr - base + 2 * 128].view(np.int32).reshape(2, 32)[:, :2]
    dump = image[d_addr - base:d_addr - base + 4096].view(np.int32)
    print("    C %s, checksum column %s, checksum row %s, corner %d" %
          (c.tolist(), dump[0:2].tolist(), dump[512:514].tolist(), dump[512 + 8]))
    check(code == 0 and c.tolist() == [[19, 22], [43, 50]], "2x2 result")
    check(dump[0:2].tolist() == [41, 93], "2x2 checksum column")
    check(dump[512:514].tolist() == [62, 72] and dump[512 + 8] == 134, "2x2 checksum row and corner")
    status = image[s_addr - base:s_addr - base + 32].view(np.uint32)
    check(status[0] == (1 << 8) | (5 << 16) and status[1] == 0xC0FFEE and status[4] == 1, "2x2 status record")

    # Same example in BF16 at tile level
    a_codes, _ = to_codes([[1, 2], [3, 4]], FMT_BF16)
    b_codes, _ = to_codes([[5, 6], [7, 8]], FMT_BF16)
    cls, c, fin, _, _ = model.tile(a_codes, b_codes, FMT_BF16, FMT_BF16, rows=8, dcols=8)
    values = c.view(np.float32)
    check(cls == VC_PASS and values.tolist() == [[19, 22], [43, 50]], "2x2 BF16 tile")
    check(fin[:2, 8].view(np.float32).tolist() == [41, 93], "2x2 BF16 checksum column")


# Fault-free FP tiles in the required ranges
def fault_free_sets(rng, m_rows, k_len, width):
    yield "(-1,1)", rng.uniform(-1, 1, (m_rows, k_len)), rng.uniform(-1, 1, (k_len, width))
    yield "(-100,100)", rng.uniform(-100, 100, (m_rows, k_len)), rng.uniform(-100, 100, (k_len, width))
    a = rng.uniform(-1, 1, (m_rows, k_len))
    a[m_rows // 2:] = -a[:m_rows - m_rows // 2][::-1] if m_rows % 2 == 0 else a[m_rows // 2:]
    yield "cancelling columns", a, rng.uniform(-1, 1, (k_len, width))
    yield "tiny", rng.uniform(-1, 1, (m_rows, k_len)) * 2.0 ** -60, rng.uniform(-1, 1, (k_len, width)) * 2.0 ** -68
    yield "negative B", rng.uniform(-1, 1, (m_rows, k_len)), -rng.uniform(0, 1, (k_len, width))
    b = rng.choice([-0.5, 0.5], (k_len, width))
    b[:, width // 2:2 * (width // 2)] = -b[:, :width // 2]
    yield "+-0.5 zero row sums", rng.uniform(-1, 1, (m_rows, k_len)), b


def test_fault_free(model, rng):
    print("[fault-free] FP tiles must pass")
    count = 0
    for fmt in (FMT_BF16, FMT_E4M3, FMT_E5M2):
        for shape in ((32, 64, 32), (7, 40, 8), (64, 33, 31)):
            for name, a, b in fault_free_sets(rng, *shape):
                a_codes, a_vals = to_codes(a, fmt)
                b_codes, b_vals = to_codes(b, fmt)
                dcols = 8 if shape[2] <= 8 else 32
                cls, c, _, _, vrd = model.tile(a_codes, b_codes, fmt, fmt, rows=8 if dcols == 8 else 32, dcols=dcols)
                count += 1
                check(cls in (VC_PASS, VC_DATAEXC) and int(vrd[VRD_ROLE_FAIL_LO]) == 0,
                      "fault-free %s fmt %d shape %s: %s" % (name, fmt, shape, VC_NAMES[cls]))
                exact = a_vals.astype(np.float64) @ b_vals.astype(np.float64)
                scale = np.abs(a_vals).astype(np.float64) @ np.abs(b_vals).astype(np.float64)
                error = np.abs(c.view(np.float32) - exact)
                check(np.all(error <= 1e-5 * scale + 1e-38), "accuracy %s fmt %d" % (name, fmt))
    print("    %d tiles" % count)


# Subnormal counterexample to the base n rule
def test_subnormal_rule(model):
    print("[subnormal] BF16 products of 0.41 ulp of 2^-149 in every term")
    a_codes, _ = to_codes(np.full((32, 32), 2.0 ** -21), FMT_BF16)
    b_codes, _ = to_codes(np.full((32, 4), 13 * 2.0 ** -133), FMT_BF16)
    base_cls = model.tile(a_codes, b_codes, FMT_BF16, FMT_BF16, rule=NRULE_BASE)[0]
    cls, c, _, _, vrd = model.tile(a_codes, b_codes, FMT_BF16, FMT_BF16, rule=NRULE_SUBNORMAL)
    kappa, nterm = model.threshold(32, 32, 32, NRULE_BASE)
    print("    base rule (n = %d) gives %s, subnormal rule (n = %d) gives %s"
          % (nterm, VC_NAMES[base_cls], vrd[VRD_NTERM], VC_NAMES[cls]))
    check(base_cls != VC_PASS, "counterexample still fails the base rule")
    check(cls == VC_PASS, "subnormal rule passes the counterexample")


# Planted faults are located and repaired
def test_faults(model, rng):
    print("[fault] stuck output bits are located")
    a_codes, _ = to_codes(rng.uniform(-1, 1, (32, 64)), FMT_BF16)
    b_codes, _ = to_codes(rng.uniform(-1, 1, (64, 32)), FMT_BF16)
    for column, bit in ((5, 30), (17, 22), (32, 24), (33, 26), (0, 31)):
        model.lib.mld_model_set_stuck(column, bit, 1, 0xFF)
        cls, _, _, _, vrd = model.tile(a_codes, b_codes, FMT_BF16, FMT_BF16)
        model.lib.mld_model_clear_faults()
        check(cls == VC_LOCATED and int(vrd[VRD_ROLE_FAIL_LO]) | int(vrd[VRD_ROLE_FAIL_HI]) << 32 == 1 << column,
              "stuck column %d bit %d: %s mask %#x" % (column, bit, VC_NAMES[cls], vrd[VRD_ROLE_FAIL_LO]))
    model.lib.mld_model_set_stuck(34, 27, 1, 0xFF)
    cls, _, _, _, vrd = model.tile(a_codes, b_codes, FMT_BF16, FMT_BF16)
    model.lib.mld_model_clear_faults()
    check(cls == VC_PASS and vrd[VRD_MIR_FAIL] == 1, "mirror fault is an observer failure")

    a = rng.integers(-128, 128, (16, 40)).astype(np.int8).view(np.uint8)
    b = rng.integers(-128, 128, (40, 8)).astype(np.int8).view(np.uint8)
    for column, bit in ((3, 0), (6, 31), (8, 5), (9, 12)):
        model.lib.mld_model_set_stuck(column, bit, 1, 0xFF)
        cls, _, _, _, vrd = model.tile(a, b, FMT_INT8, FMT_INT8, rows=8, dcols=8)
        model.lib.mld_model_clear_faults()
        check(cls == VC_LOCATED and vrd[VRD_ROLE_FAIL_LO] == 1 << column,
              "INT8 stuck column %d bit %d: %s" % (column, bit, VC_NAMES[cls]))

    # Weight-side fault through the hook: every pass of column 2 uses a wrong weight in lane 1
    def weight_fault(ctx, pcol, pass_index, attempt, nrows, lanes, act, wgt, kind, out):
        for r in range(nrows):
            value = u2f(out[r])
            op = act[r * lanes + 1]
            if op & (1 << 20):
                continue
            a_value = model.lib.mld_model_op_value(op)
            out[r] = f2u(float(np.float32(value + a_value * 0.25)))
    hook = HOOK(weight_fault)
    model.lib.mld_model_set_hook(hook, None, 2)
    cls, _, _, _, vrd = model.tile(a_codes, b_codes, FMT_BF16, FMT_BF16)
    model.lib.mld_model_clear_faults()
    check(cls == VC_LOCATED and vrd[VRD_ROLE_FAIL_LO] == 1 << 2, "weight fault in column 2: %s" % VC_NAMES[cls])

    # Stuck magnitude bit 4 of one INT8 weight, whose errors cancel over the passes of the weight check row
    print("[fault] stuck weight bit with errors of opposite sign in two passes")
    rows, dcols, passes = 8, 8, 6
    a = rng.integers(-128, 128, (16, rows * passes)).astype(np.int8)
    b = rng.integers(-128, 128, (rows * passes, dcols)).astype(np.int8)
    b[3::rows, 2] = [3, -3, 19, -19, 51, -51]
    errors = []

    def stuck_weight(ctx, pcol, pass_index, attempt, nrows, lanes, act, wgt, kind, out):
        word = wgt[3]
        if word & (1 << 36):
            return
        value = word - (1 << 24) if word & (1 << 23) else word
        faulty = -(abs(value) | 16) if value < 0 else value | 16
        errors.append(faulty - value)
        for r in range(nrows):
            op = act[r * lanes + 3]
            if op & (1 << 20):
                continue
            a_value = (op & 0xFF) - 256 if op & 0x80 else op & 0xFF
            delta = abs(faulty) - abs(value) if kind[r] == RK_WABS else faulty - value
            out[r] = (out[r] + a_value * delta) & 0xFFFFFFFF
    hook = HOOK(stuck_weight)
    model.lib.mld_model_set_hook(hook, None, 2)
    cls, _, _, _, vrd = model.tile(a.view(np.uint8), b.view(np.uint8), FMT_INT8, FMT_INT8, rows=rows, dcols=dcols)
    model.lib.mld_model_clear_faults()
    print("    weight errors per pass %s, sum %d" % (errors, sum(errors)))
    check(sum(errors) == 0 and errors.count(0) == passes - 2, "the signed weight errors cancel")
    check(cls == VC_LOCATED and vrd[VRD_ROLE_FAIL_LO] == 1 << 2,
          "cancelling weight fault in column 2: %s mask %#x" % (VC_NAMES[cls], vrd[VRD_ROLE_FAIL_LO]))


def gemm_image(rng, fmt, m, n, k, ofmt, base, extra_flags=0):
    image = np.zeros(0x80000, dtype=np.uint8)
    ebytes = 2 if fmt == FMT_BF16 else 1
    a_addr, b_addr, c_addr, p_addr, s_addr = base + 0x100, base + 0x20000, base + 0x40000, base + 0x70000, base + 0x7F000
    if fmt == FMT_INT8:
        a = rng.integers(-128, 128, (m, k)).astype(np.int8)
        b = rng.integers(-128, 128, (k, n)).astype(np.int8)
        a_codes, b_codes = a.view(np.uint8).astype(np.uint16), b.view(np.uint8).astype(np.uint16)
        a_vals, b_vals = a, b
    else:
        a_codes, a_vals = to_codes(rng.uniform(-2, 2, (m, k)), fmt)
        b_codes, b_vals = to_codes(rng.uniform(-2, 2, (k, n)), fmt)

    def put(addr, value, size):
        image[addr - base:addr - base + size] = np.frombuffer(int(value).to_bytes(size, "little"), dtype=np.uint8)
    for i in range(m):
        for kk in range(k):
            put(a_addr + ((kk >> 5) * m * 32 + i * 32 + (kk & 31)) * ebytes, a_codes[i, kk], ebytes)
    for kk in range(k):
        for j in range(n):
            put(b_addr + ((j >> 5) * k * 32 + kk * 32 + (j & 31)) * ebytes, b_codes[kk, j], ebytes)
    fields = {0: 0x01 | (fmt << 8) | (fmt << 10) | (ofmt << 12) | extra_flags, 1: m | (n << 16), 2: k,
              4: a_addr, 6: b_addr, 8: c_addr, 10: p_addr, 12: s_addr, 16: base, 18: base + image.size, 21: 77}
    return image, fields, (a_vals, b_vals), (c_addr, p_addr, s_addr)


def test_jobs(model, rng):
    print("[job] INT8 requantized, raw INT32, raw FP32 and a repaired column")
    base = 0x8000_0000
    m, n, k = 40, 20, 70
    image, fields, (a, b), (c_addr, p_addr, s_addr) = gemm_image(rng, FMT_INT8, m, n, k, OFMT_INT8, base)
    bias = rng.integers(-1000, 1000, n)
    mult = rng.integers(1 << 20, 1 << 24, n)
    shift = rng.integers(20, 32, n)
    for j in range(n):
        offset = p_addr - base + (j >> 5) * 384 + (j & 31) * 4
        image[offset:offset + 4] = np.frombuffer(int(bias[j]).to_bytes(4, "little", signed=True), np.uint8)
        image[offset + 128:offset + 132] = np.frombuffer(int(mult[j]).to_bytes(4, "little"), np.uint8)
        image[offset + 256:offset + 260] = np.frombuffer(int(shift[j]).to_bytes(4, "little"), np.uint8)
    fields[20] = 3 & 0xFF
    code, st = model.job(descriptor(fields), base, image, base, rows=8, dcols=8, m_tile=16)
    acc = a.astype(np.int64) @ b.astype(np.int64)
    product = (acc + bias) * mult
    expected = np.zeros_like(product)
    for index, value in np.ndenumerate(product):
        s = int(shift[index[1]])
        q, r = divmod(int(value), 1 << s)
        half = 1 << (s - 1)
        q += 1 if (r > half or (r == half and q & 1)) else 0
        expected[index] = min(127, max(-128, q + 3))
    got = image[c_addr - base:c_addr - base + m * 32].view(np.int8).reshape(m, 32)[:, :n]
    check(code == 0 and np.array_equal(got, expected), "INT8 requantized job")
    check(st[4] == 3 * 3 and st[5] == 0, "tile count %d" % st[4])

    for fmt, ofmt in ((FMT_INT8, OFMT_INT32), (FMT_BF16, OFMT_FP32), (FMT_E4M3, OFMT_FP32)):
        image, fields, (a, b), (c_addr, _, s_addr) = gemm_image(rng, fmt, 33, 45, 50, ofmt, base)
        code, st = model.job(descriptor(fields), base, image, base, rows=8, dcols=8)
        got = image[c_addr - base:].view(np.int32 if fmt == FMT_INT8 else np.float32)[:2 * 33 * 32]
        got = np.concatenate([got[:33 * 32].reshape(33, 32), got[33 * 32:].reshape(33, 32)], axis=1)[:, :45]
        exact = a.astype(np.float64) @ b.astype(np.float64)
        check(code == 0 and np.allclose(got, exact, rtol=1e-5, atol=1e-5), "raw job format %d" % fmt)

    # A permanent stuck column is repaired and the job stays bit-exact
    image, fields, _, (c_addr, _, s_addr) = gemm_image(rng, FMT_BF16, 24, 16, 40, OFMT_FP32, base)
    clean = image.copy()
    model.job(descriptor(fields), base, clean, base, rows=8, dcols=8)
    model.lib.mld_model_set_stuck(4, 29, 1, 0xFF)
    code, st = model.job(descriptor(fields), base, image, base, rows=8, dcols=8)
    model.lib.mld_model_clear_faults()
    same = np.array_equal(image[c_addr - base:c_addr - base + 2 * 24 * 128], clean[c_addr - base:c_addr - base + 2 * 24 * 128])
    print("    stuck column 4: code %#x retries %d repairs %d map %#x" % (code, st[5], st[11], st[13]))
    check(code == 0 and same and st[13] == 1 << 4 and st[11] == 1 and st[5] == 1, "permanent fault repaired")
    model.lib.mld_model_set_stuck(4, 29, 1, 0x01)
    image2 = gemm_image(np.random.default_rng(9), FMT_BF16, 24, 16, 40, OFMT_FP32, base)[0]
    code, st = model.job(descriptor(fields), base, image2, base, rows=8, dcols=8)
    model.lib.mld_model_clear_faults()
    print("    transient in column 4 on every first run: tiles %d retries %d transients %d" % (st[4], st[5], st[10]))
    check(code == 0 and st[13] == 0 and st[10] == st[4] and st[5] == st[4], "transient fault not committed")


def test_recovery_rules(model, rng):
    print("[job] unevaluable witness committed, third-column witness runs")
    base = 0x8000_0000
    image, fields, _, _ = gemm_image(rng, FMT_BF16, 24, 16, 40, OFMT_FP32, base)

    # A stuck exponent bit drives the column to huge or infinite values, so its witness check cannot be evaluated
    model.lib.mld_model_set_stuck(4, 30, 1, 0xFF)
    code, st = model.job(descriptor(fields), base, image.copy(), base, rows=8, dcols=8)
    model.lib.mld_model_clear_faults()
    print("    exponent bit stuck in column 4: code %#x retries %d transients %d repairs %d map %#x"
          % (code, st[5], st[10], st[11], st[13]))
    check(code == 0 and st[13] == 1 << 4 and st[10] == 0 and st[11] == 1, "unevaluable witness is committed")

    # A third column is fatal only when its witness run fails again
    model.lib.mld_model_set_stuck(5, 29, 1, 0xFF)
    code, st = model.job(descriptor(fields), base, image.copy(), base, rows=8, dcols=8, fmap=0x3)
    model.lib.mld_model_clear_faults()
    print("    third column stuck: code %#x retries %d map %#x" % (code, st[5], st[13]))
    check(code == 0x40 and st[5] == 1 and st[13] == 0x3, "permanent third column is fatal after one witness run")
    model.lib.mld_model_set_stuck(5, 29, 1, 0x01)
    code, st = model.job(descriptor(fields), base, image.copy(), base, rows=8, dcols=8, fmap=0x3)
    model.lib.mld_model_clear_faults()
    print("    third column transient: code %#x tiles %d retries %d transients %d map %#x"
          % (code, st[4], st[5], st[10], st[13]))
    check(code == 0 and st[5] >= 1 and st[10] == st[5] and st[13] == 0x3, "transient third column is released")


def test_own_map_witness(model, rng):
    print("[job] own-map witness run of logical column DCOLS-1 with one column committed")
    base = 0x8000_0000
    dcols, committed, column = 8, 1 << 6, 8
    image, fields, (a, b), (c_addr, _, _) = gemm_image(rng, FMT_INT8, 16, 16, 70, OFMT_INT32, base)
    exact = (a.astype(np.int64) @ b.astype(np.int64)).astype(np.int32)

    # Check the fault first: bit 5 stuck at 0 hides on zero weights and shows on the real ones
    model.lib.mld_model_set_stuck(column, 5, 0, 0xFF)
    own = model.tile(a.view(np.uint8), b.view(np.uint8)[:, :dcols], FMT_INT8, FMT_INT8, rows=8, dcols=dcols,
                     fmap=committed)[4]
    narrowed = model.tile(a.view(np.uint8), b.view(np.uint8)[:, :dcols - 1], FMT_INT8, FMT_INT8, rows=8,
                          dcols=dcols, fmap=committed, wit=1 << column)[4]
    check(own[VRD_CLASS] == VC_LOCATED and own[VRD_ROLE_FAIL_LO] == 1 << column,
          "stuck bit located on its own map")
    check(narrowed[VRD_CLASS] == VC_PASS and narrowed[VRD_OBS_FAIL_LO] == 0 and narrowed[VRD_OBS_EVAL_LO] >> column & 1,
          "stuck bit invisible to a witness on the narrowed map")

    # Commit a permanent fault and stay bit-exact on the narrowed map
    job_image = image.copy()
    code, st = model.job(descriptor(fields), base, job_image, base, rows=8, dcols=dcols, m_tile=16, fmap=committed)
    model.lib.mld_model_clear_faults()
    got = job_image[c_addr - base:c_addr - base + 16 * 32 * 4].view(np.int32).reshape(16, 32)[:, :16]
    print("    permanent: code %#x tiles %d retries %d transients %d repairs %d map %#x"
          % (code, st[4], st[5], st[10], st[11], st[13]))
    check(code == 0 and np.array_equal(got, exact), "permanent fault: C bit-exact")
    check(st[13] == committed | 1 << column and st[11] == 1 and st[10] == 0, "permanent fault committed, no transient")
    check(st[5] == 2, "permanent fault: own-map witness run and the run at ATT 2 are the retries")

    # Count a transient on the first run of a one-tile job and keep the map
    fields[1] = 16 | (dcols << 16)
    job_image = image.copy()
    model.lib.mld_model_set_stuck(column, 5, 0, 0x01)
    code, st = model.job(descriptor(fields), base, job_image, base, rows=8, dcols=dcols, m_tile=16, fmap=committed)
    model.lib.mld_model_clear_faults()
    got = job_image[c_addr - base:c_addr - base + 16 * 32 * 4].view(np.int32).reshape(16, 32)[:, :dcols]
    print("    transient: code %#x tiles %d retries %d transients %d repairs %d map %#x"
          % (code, st[4], st[5], st[10], st[11], st[13]))
    check(code == 0 and st[4] == 1 and np.array_equal(got, exact[:, :dcols]), "transient: one tile, C bit-exact")
    check(st[13] == committed and st[11] == 0 and st[10] == 1 and st[5] == 1, "transient counted once, map kept")


def test_map(model):
    print("[map] in-order remap with faults among the wide columns")
    role, logical, sel = ((ctypes.c_int * 64)() for _ in range(3))
    width = model.lib.mld_model_map(32, (1 << 33) | (1 << 34), 0, role, logical, sel)
    print("    faults 33, 34: width %d, column 31 takes %d (sel %d), column 32 takes %d (sel %d)"
          % (width, logical[31], sel[31], logical[32], sel[32]))
    check(width == 31 and logical[31] == 32 and role[31] == 2 and sel[31] == 3, "checksum on wide column 31")
    check(logical[32] == 33 and role[32] == 3 and sel[32] == 3, "magnitude on wide column 32")
    width = model.lib.mld_model_map(32, 0, 0, role, logical, sel)
    check(width == 32 and role[34] == 4 and logical[34] == 33, "spare mirrors the magnitude column")
    width = model.lib.mld_model_map(32, 1 << 3, 1 << 20, role, logical, sel)
    check(width == 31 and role[20] == 5 and logical[20] == 19 and logical[21] == 19 and sel[21] == 2,
          "witness keeps its committed logical column")
    check(model.lib.mld_model_map(32, 7, 0, role, logical, sel) < 0, "three faults are rejected")


def test_validate(model):
    print("[validate] descriptor error codes")
    base = 0x4000
    good = {0: 0x01 | (OFMT_INT32 << 12), 1: 8 | (8 << 16), 2: 8, 4: base, 6: base + 0x400, 8: base + 0x800,
            12: base + 0xC00, 16: base, 18: base + 0x1000}
    cases = [({}, 0x00), ({0: 0x06 | (OFMT_INT32 << 12)}, 0x02), ({0: 0x01 | (1 << 8) | (4 << 12)}, 0x03),
             ({0: 0x01 | (OFMT_INT32 << 12) | (1 << 21)}, 0x04), ({1: 8}, 0x05), ({2: 5000}, 0x06),
             ({4: base + 8}, 0x07), ({18: base + 0x900}, 0x08), ({25: 1}, 0x09), ({0: 0x01 | (6 << 12)}, 0x03),
             ({0: 0x07 | (1 << 31)}, 0x02)]
    for change, expected in cases:
        fields = dict(good)
        fields.update(change)
        code = model.lib.mld_model_validate(descriptor(fields), 512, 32)
        check(code == expected, "descriptor %s: code %#x, expected %#x" % (change, code, expected))
    bad = bytearray(descriptor(good))
    bad[124] ^= 1
    check(model.lib.mld_model_validate(bytes(bad), 512, 32) == 0x01, "bad CRC")

    # Check the K and N limits of both builds at and one step past the edge
    print("[validate] K and N limits of the full and reduced builds")
    wide = dict(good)
    wide.update({10: base + 0x1000, 18: 0xFFFFFF00, 19: 0xFF})
    int8_out = 0x01 | (OFMT_INT8 << 12)
    bf16_raw = 0x01 | (FMT_BF16 << 8) | (FMT_BF16 << 10) | (OFMT_FP32 << 12)
    limits = [(512, {2: 2592}, 0x00), (512, {2: 2593}, 0x06), (512, {0: bf16_raw, 2: 1280}, 0x00),
              (512, {0: bf16_raw, 2: 1281}, 0x06), (512, {0: bf16_raw, 2: 1296}, 0x06), (512, {1: 8 | (4096 << 16)}, 0x00),
              (512, {1: 8 | (4097 << 16)}, 0x06), (64, {2: 256}, 0x00), (64, {2: 257}, 0x06),
              (64, {0: bf16_raw, 2: 128}, 0x00), (64, {0: bf16_raw, 2: 129}, 0x06),
              (64, {1: 8 | (512 << 16)}, 0x00), (64, {1: 8 | (513 << 16)}, 0x06),
              (64, {0: 0x01 | (FMT_BF16 << 8) | (FMT_E4M3 << 10) | (OFMT_FP32 << 12), 2: 129}, 0x06),
              (512, {1: 65535 | (8 << 16)}, 0x00),
              (512, {0: int8_out, 1: 8 | (4096 << 16), 2: 2592}, 0x00),
              (512, {0: int8_out | (1 << 19), 1: 8 | (4096 << 16), 2: 2592, 14: base + 0x2000}, 0x06),
              (512, {0: int8_out | (1 << 19), 1: 8 | (2048 << 16), 2: 2592, 14: base + 0x2000}, 0x00)]
    for spm_kib, change, expected in limits:
        fields = dict(wide)
        fields.update(change)
        code = model.lib.mld_model_validate(descriptor(fields), spm_kib, 32 if spm_kib == 512 else 8)
        check(code == expected, "%d KiB descriptor %s: code %#x, expected %#x" % (spm_kib, change, code, expected))

    # Check the tile height search on jobs stopped by a reserved word
    print("[validate] tile height from the region plan")
    for spm_kib, change, height in [(512, {0: int8_out, 1: 256 | (256 << 16), 2: 256}, 256),
                                    (512, {1: 256 | (256 << 16), 2: 256}, 128),
                                    (64, {1: 64 | (64 << 16), 2: 64}, 32),
                                    (64, {0: int8_out, 1: 64 | (64 << 16), 2: 64}, 64)]:
        fields = dict(wide)
        fields.update(change)
        fields[25] = 1
        image = np.zeros(0x1000, dtype=np.uint8)
        code, st = model.job(descriptor(fields), base, image, base, rows=8, dcols=8, spm_kib=spm_kib)
        check(code == 0x09 and st[15] == height, "%d KiB %s: tile height %d, expected %d" % (spm_kib, change, st[15], height))


def main():
    model = Model(sys.argv[1] if len(sys.argv) > 1 else "build/model/libmld_model.so")
    rng = np.random.default_rng(20240611)
    random.seed(1)
    for test in (test_decode, test_encode, test_fma, test_add_up, test_crc, test_order, test_two_by_two,
                 test_fault_free, test_subnormal_rule, test_faults, test_jobs, test_recovery_rules, test_own_map_witness,
                 test_map, test_validate):
        args = (model, rng) if test.__code__.co_argcount == 2 else (model,)
        test(*args)
    window_tests(model, rng, check)
    if FAILURES:
        print("%d checks failed" % len(FAILURES))
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
