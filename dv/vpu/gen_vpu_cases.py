#!/usr/bin/env python3
"""Write post-processor test tiles and their expected staging bytes."""

import argparse
import random
import struct

import numpy as np

import vpu_ref as ref

SLOTS = 4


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
    tile = {
        "slot": slot, "tag": tag, "intm": intm, "n0": n0, "ncols": ncols, "mrows": mrows,
        "dump": dump, "chken": dump or rng.random() < 0.5,
        "sbase": base, "pbase": 0xC000 + slot * 0x800,
        "poison": index % 11 == 5, "mismatch": index % 13 == 7,
    }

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
    if tile["poison"] and fetched:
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

    obytes = ref.OUT_BYTES[ofmt]
    image = mrows * 32 * obytes
    expect = {}
    for r, row in enumerate(rows):
        for j in range(ncols):
            column = n0 + j
            gaddr = tile["pbase"] + (column // 32) * 384 + (column % 32) * 4
            value = ref.lane_result(row[j], params[gaddr], params[gaddr + 128], params[gaddr + 256] & 63,
                                    cfg, intm)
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dcols", type=int, default=8)
    parser.add_argument("--tiles", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    with open(args.out, "w") as out:
        out.write(f"{args.tiles}\n")
        for index in range(args.tiles):
            slot = index % SLOTS
            tag = rng.getrandbits(1)
            base = 0x3000 * slot
            tile, cfg, params, rows, words, expect, regions = make_tile(rng, args.dcols, index, slot, tag, base)
            fields = [slot, tag, int(tile["intm"]), cfg["ofmt"], int(cfg["relu"]), int(cfg["clip"]),
                      cfg["zp"], cfg["clo"], cfg["chi"], tile["pbase"], tile["dbase"], tile["n0"],
                      tile["ncols"], tile["mrows"], tile["sbase"], int(tile["dump"]), int(tile["chken"]),
                      tile["poison_addr"], int(tile["mismatch"]),
                      ref.expected_writes(tile, cfg)]
            out.write(" ".join(str(f) for f in fields) + "\n")
            out.write(f"{regions[0][0]} {regions[0][1]} {regions[1][0]} {regions[1][1]}\n")
            out.write(f"{len(params)}\n")
            for addr in sorted(params):
                out.write(f"{addr} {params[addr]:08x}\n")
            for row in rows:
                out.write(" ".join(f"{v:08x}" for v in row) + "\n")
            out.write(f"{len(words)}\n")
            for word in words:
                out.write(f"{word:08x}\n")
            out.write(f"{len(expect)}\n")
            for addr in sorted(expect):
                out.write(f"{addr} {expect[addr]:02x}\n")
    print(f"wrote {args.tiles} tiles to {args.out}")


if __name__ == "__main__":
    main()
