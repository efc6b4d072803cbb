#!/usr/bin/env python3
"""Write FP32 add vectors with softfloat results in both rounding modes."""
import random
import struct
import sys

import softfloatpy as sf


def to_f32(bits):
    return sf.Float32.from_bytes(struct.pack('>I', bits))


def to_bits(value):
    return struct.unpack('>I', value.to_bytes())[0]


def operand(rng):
    kind = rng.random()
    if kind < 0.05:
        return rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F7FFFFF, 0xFF7FFFFF, 1, 0x80000001])
    if kind < 0.2:
        return (rng.getrandbits(1) << 31) | rng.getrandbits(23)
    if kind < 0.35:
        return (rng.getrandbits(1) << 31) | (rng.randint(1, 6) << 23) | rng.getrandbits(23)
    return rng.getrandbits(32)


def main():
    out, count, seed = sys.argv[1], int(sys.argv[2]), int(sys.argv[3])
    rng = random.Random(seed)
    lines = []
    for _ in range(count):
        a = operand(rng)
        if rng.random() < 0.3:
            b = operand(rng)
        else:
            # Nearby exponents to exercise cancellation and carries
            shift = rng.randint(-3, 3) << 23
            b = ((a & 0x7F800000) + shift) & 0x7F800000 | rng.getrandbits(23) | (rng.getrandbits(1) << 31)
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        near = to_bits(sf.f32_add(to_f32(a), to_f32(b)))
        sf.set_rounding_mode(sf.RoundingMode.MAX)
        up = to_bits(sf.f32_add(to_f32(a), to_f32(b)))
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        # Any NaN result is canonical in the design
        if (near & 0x7F800000) == 0x7F800000 and (near & 0x7FFFFF):
            near = 0x7FC00000
        if (up & 0x7F800000) == 0x7F800000 and (up & 0x7FFFFF):
            up = 0x7FC00000
        lines.append(f"{a:08x} {b:08x} {near:08x} {up:08x}\n")
    with open(out, 'w') as handle:
        handle.writelines(lines)
    print(f"wrote {count} vectors to {out}")


if __name__ == '__main__':
    main()
