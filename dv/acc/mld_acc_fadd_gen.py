#!/usr/bin/env python3
"""FP32 add vectors with expected sums from softfloat"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'chk'))
from mld_chk_ref import fadd  # noqa: E402

SPECIAL = [0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 1, 0x80000001,
           0x7F7FFFFF, 0x00800000, 0x007FFFFF, 0xFF7FFFFF]


def operand(rng):
    choice = rng.random()
    if choice < 0.1:
        return rng.choice(SPECIAL)
    if choice < 0.3:
        return rng.getrandbits(32) & 0x80FFFFFF | (rng.randint(0, 3) << 23)
    return rng.getrandbits(32)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=50000)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    with open(args.out, 'w') as handle:
        for _ in range(args.count):
            a = operand(rng)
            pick = rng.random()
            if pick < 0.3:
                b = (a ^ 0x80000000) ^ rng.getrandbits(rng.randint(0, 24))
            elif pick < 0.5:
                b = (a & 0xFF800000) ^ rng.getrandbits(23) ^ (rng.randint(0, 1) << 31)
            else:
                b = operand(rng)
            handle.write('%08x %08x %08x\n' % (a, b, fadd(a, b)))
    print('[gen] %d adder vectors' % args.count)


if __name__ == '__main__':
    sys.exit(main())
