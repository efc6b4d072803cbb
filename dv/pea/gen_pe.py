#!/usr/bin/env python3
"""Write PE vectors with softfloat expected results."""

import argparse
import random

import pea_ref as ref
from pea_ref import BF16, E4M3, E5M2, FP32, INT8, INT16

FP_NARROW = [E4M3, E5M2, BF16]

# Interesting stored encodings per format
CORNERS = {
    E4M3: [0x00, 0x80, 0x01, 0x81, 0x07, 0x08, 0x7E, 0xFE, 0x7F, 0xFF, 0x38, 0xB8, 0x77],
    E5M2: [0x00, 0x80, 0x01, 0x83, 0x04, 0x7B, 0xFB, 0x7C, 0xFC, 0x7D, 0x7F, 0x3C, 0xBC],
    BF16: [0x0000, 0x8000, 0x0001, 0x807F, 0x0040, 0x0080, 0x7F7F, 0xFF7F, 0x7F80,
           0xFF80, 0x7FC0, 0x7F81, 0x3F80, 0xBF80, 0x0100],
    FP32: [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF,
           0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x3F800000, 0x33800000],
    INT8: [0x00, 0x01, 0xFF, 0x7F, 0x80],
    INT16: [0x0000, 0x0001, 0xFFFF, 0x7FFF, 0x8000, 0x0080, 0xFF80],
}

PSUM_CORNERS = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
                0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x3F800000,
                0xBF800000, 0x7FFFFFFF, 0x80000000]


def operand(rng, fmt):
    if rng.random() < 0.25:
        return rng.choice(CORNERS[fmt])
    return rng.getrandbits(ref.STORAGE_BITS[fmt])


def psum_near(rng, product_bits):
    """A partial sum that cancels most of the product, to exercise normalization."""
    if ref.is_nan_f32(product_bits) or (product_bits & 0x7F800000) == 0x7F800000:
        return rng.getrandbits(32)
    negated = product_bits ^ 0x80000000
    return (negated + rng.randint(-3, 3)) & 0xFFFFFFFF


def psum_fp(rng, int_mode, fa, abits, fb, bbits):
    kind = rng.random()
    if int_mode:
        if kind < 0.3:
            return rng.choice([0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x7FFFC000, 0x80003FFF])
        return rng.getrandbits(32)
    if kind < 0.2:
        return rng.choice(PSUM_CORNERS)
    if kind < 0.45:
        product = ref.mac(False, fa, abits, fb, bbits, False, False, False, 0)
        return psum_near(rng, product)
    if kind < 0.6:
        # Small partial sums near the subnormal range
        return (rng.getrandbits(1) << 31) | rng.randint(0, 0x01FFFFFF)
    return rng.getrandbits(32)


def vector(rng, wide, int_mode):
    if int_mode:
        fa = INT8
        fb = INT16 if (wide and rng.random() < 0.6) else INT8
    else:
        fa = rng.choice(FP_NARROW)
        fb = rng.choice(FP_NARROW + ([FP32, FP32] if wide else []))
    abits = operand(rng, fa)
    bbits = operand(rng, fb)
    absa = int(rng.random() < 0.15)
    magrow = int(rng.random() < 0.15)
    skipa = int(rng.random() < 0.04)
    skipb = int(rng.random() < 0.04)
    psum = psum_fp(rng, int_mode, fa, abits, fb, bbits)
    exp = ref.mac(int_mode, fa, abits, fb, bbits, absa, magrow, skipa or skipb, psum)
    return [int(int_mode), fa, abits, fb, bbits, absa, magrow, skipa, skipb, psum, exp]


def directed(wide):
    """Hand-picked cases with a known answer class."""
    cases = []
    one_e4m3, one_bf16 = 0x38, 0x3F80
    # inf * 0 and inf - inf
    cases.append([0, E5M2, 0x7C, E4M3, 0x00, 0, 0, 0, 0, 0x3F800000])
    cases.append([0, E5M2, 0x7C, E4M3, one_e4m3, 0, 0, 0, 0, 0xFF800000])
    cases.append([0, BF16, 0xFF80, BF16, one_bf16, 0, 0, 0, 0, 0x7F800000])
    # E4M3 NaN and E5M2 infinity
    cases.append([0, E4M3, 0x7F, E4M3, one_e4m3, 0, 0, 0, 0, 0x00000000])
    cases.append([0, E4M3, 0xFF, BF16, 0x0000, 0, 0, 0, 0, 0x00000000])
    cases.append([0, E5M2, 0xFC, E5M2, 0x3C, 0, 0, 0, 0, 0x3F800000])
    # Skipped infinity adds nothing
    cases.append([0, E5M2, 0x7C, E4M3, 0x00, 0, 0, 1, 0, 0x3F800000])
    cases.append([0, E4M3, 0x00, E5M2, 0x7C, 0, 0, 0, 1, 0xC0000000])
    # Overflow to infinity
    cases.append([0, BF16, 0x7F7F, BF16, 0x7F7F, 0, 0, 0, 0, 0x00000000])
    cases.append([0, BF16, 0x7F00, BF16, 0x4000, 0, 0, 0, 0, 0x7F7FFFFF])
    cases.append([0, BF16, 0xFF7F, BF16, 0x3F80, 0, 0, 0, 0, 0xFF7FFFFF])
    # BF16 subnormals and FP32 subnormal results
    cases.append([0, BF16, 0x0001, BF16, 0x3F80, 0, 0, 0, 0, 0x00000000])
    cases.append([0, BF16, 0x0040, BF16, 0x3F00, 0, 0, 0, 0, 0x80000001])
    cases.append([0, BF16, 0x0001, BF16, 0x0001, 0, 0, 0, 0, 0x00000000])
    cases.append([0, BF16, 0x0080, BF16, 0x3F7F, 0, 0, 0, 0, 0x00000000])
    cases.append([0, BF16, 0x1F80, BF16, 0x1F80, 0, 0, 0, 0, 0x80000000])
    # Exact cancellation gives +0, and zero plus zero keeps the sign rules
    cases.append([0, BF16, 0x3F80, BF16, 0x3F80, 0, 0, 0, 0, 0xBF800000])
    cases.append([0, BF16, 0x8000, BF16, 0x3F80, 0, 0, 0, 0, 0x80000000])
    cases.append([0, BF16, 0x8000, BF16, 0x3F80, 0, 0, 0, 0, 0x00000000])
    cases.append([0, BF16, 0x0000, BF16, 0x3F80, 0, 0, 0, 0, 0x80000000])
    # Heavy cancellation
    cases.append([0, BF16, 0x3FFF, BF16, 0x3FFF, 0, 0, 0, 0, 0xC0800000])
    cases.append([0, BF16, 0x4B81, BF16, 0x3F81, 0, 0, 0, 0, 0xCB820100])
    # Absolute value flags
    cases.append([0, E4M3, 0xB8, E4M3, 0xB8, 1, 0, 0, 0, 0x00000000])
    cases.append([0, E4M3, 0xB8, E4M3, 0xB8, 0, 1, 0, 0, 0x00000000])
    cases.append([0, E4M3, 0xB8, E4M3, 0xB8, 1, 1, 0, 0, 0x00000000])
    # INT8 extremes and INT32 wrap
    cases.append([1, INT8, 0x80, INT8, 0x80, 0, 0, 0, 0, 0x7FFFFFFF])
    cases.append([1, INT8, 0x80, INT8, 0x7F, 0, 0, 0, 0, 0x80000000])
    cases.append([1, INT8, 0x80, INT8, 0x80, 1, 1, 0, 0, 0x7FFFC000])
    cases.append([1, INT8, 0xFF, INT8, 0x80, 0, 1, 0, 0, 0x00000000])
    if wide:
        cases.append([1, INT8, 0x80, INT16, 0x8000, 0, 0, 0, 0, 0x7FFFFFFF])
        cases.append([1, INT8, 0x80, INT16, 0x8000, 1, 1, 0, 0, 0x00000000])
        cases.append([1, INT8, 0x7F, INT16, 0x8000, 0, 0, 0, 0, 0x80000000])
        cases.append([0, BF16, 0x3F80, FP32, 0x00000001, 0, 0, 0, 0, 0x00000000])
        cases.append([0, BF16, 0x3F00, FP32, 0x00000001, 0, 0, 0, 0, 0x00000000])
        cases.append([0, BF16, 0x3F40, FP32, 0x00000001, 0, 0, 0, 0, 0x00000000])
        cases.append([0, E4M3, 0x7E, FP32, 0x7F7FFFFF, 0, 0, 0, 0, 0x00000000])
        cases.append([0, E4M3, 0x00, FP32, 0x7F800000, 0, 0, 0, 0, 0x00000000])
        cases.append([0, BF16, 0x3F80, FP32, 0x3F800001, 0, 0, 0, 0, 0xBF800000])
        cases.append([0, BF16, 0x3F81, FP32, 0x3FFFFFFF, 0, 0, 0, 0, 0xC0010000])
    out = []
    for c in cases:
        int_mode, fa, abits, fb, bbits, absa, magrow, skipa, skipb, psum = c
        exp = ref.mac(int_mode, fa, abits, fb, bbits, absa, magrow, skipa or skipb, psum)
        out.append(c + [exp])
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    for wide in (0, 1):
        rows = directed(wide)
        for _ in range(args.count):
            rows.append(vector(rng, wide, rng.random() < 0.25))
        path = f"{args.out}/pe_{'wide' if wide else 'narrow'}.vec"
        with open(path, "w") as f:
            f.write(f"{len(rows)}\n")
            for r in rows:
                f.write(" ".join(f"{v:x}" for v in r) + "\n")
        print(f"[gen_pe] {path}: {len(rows)} vectors")


if __name__ == "__main__":
    main()
