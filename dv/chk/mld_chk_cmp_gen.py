#!/usr/bin/env python3
"""Threshold comparator vectors, many placed next to the bound"""
import argparse
import random
import struct
import sys
from fractions import Fraction

from mld_chk_ref import exact, fp_check, is_nonfinite, threshold


def float_bits(value):
    try:
        return struct.unpack('>I', struct.pack('>f', float(value)))[0]
    except OverflowError:
        return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=20000)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    passed = 0
    with open(args.out, 'w') as handle:
        for _ in range(args.count):
            kappa = rng.randint(1, 40000)
            nterm = rng.randint(1, 40000)
            if rng.random() < 0.3:
                # Keep n within 64 kappa, as every real tile does
                nterm = rng.randint(40001, (1 << 21) - 1)
                kappa = max(kappa, nterm // 64)
            exponent = rng.choice([0, rng.randint(1, 30), rng.randint(1, 254), rng.randint(200, 254)])
            mag = rng.getrandbits(1) << 31 | exponent << 23 | rng.getrandbits(23)
            if rng.random() < 0.03:
                mag = 0x7F800000
            x = rng.getrandbits(32)
            if rng.random() < 0.8:
                # Put y a bound away from x, give or take a few units in the last place
                if is_nonfinite(x):
                    x = 0
                step = threshold(kappa, nterm, mag) * Fraction(rng.choice([0, 1, 1, 1, 2]))
                y = float_bits(exact(x) + rng.choice([1, -1]) * step)
                y = (y + rng.randint(-2, 2)) & 0xFFFFFFFF
            else:
                y = rng.getrandbits(32)
            onesided = rng.random() < 0.3
            evaluable, ok = fp_check(x, y, mag, kappa, nterm, onesided)
            passed += evaluable and ok
            handle.write('%08x %08x %08x %05x %06x %x %x %x\n' % (x, y, mag, kappa, nterm, onesided,
                                                                  evaluable, ok))
    print('[gen] %d comparator vectors, %d within the bound' % (args.count, passed))


if __name__ == '__main__':
    sys.exit(main())
