#!/usr/bin/env python3
"""Build and run the feed testbench, and check every stream against the reference model."""
import os
import random
import subprocess
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import feed_model as fm  # noqa: E402

ROWS, DCOLS, SPM_KIB, L = 8, 8, 64, 3
PCOLS = DCOLS + 3
ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..'))
BUILD = os.path.join(ROOT, 'build', 'feed', 'unit')

# Tiles: formats, M_t, K, NCOLS, first column, checks on, nonfinite values allowed
TILES = [
    dict(fa=fm.INT8, fb=fm.INT8, m=30, k=20, n=8, n0=0, chk=1),
    dict(fa=fm.INT8, fb=fm.INT8, m=9, k=40, n=6, n0=16, chk=1),
    dict(fa=fm.E4M3, fb=fm.E5M2, m=13, k=24, n=8, n0=8, chk=1),
    dict(fa=fm.BF16, fb=fm.BF16, m=10, k=17, n=7, n0=28, chk=1),
    dict(fa=fm.INT8, fb=fm.INT8, m=5, k=8, n=8, n0=24, chk=0),
    dict(fa=fm.E5M2, fb=fm.E4M3, m=7, k=12, n=7, n0=27, chk=1, special=True),
    dict(fa=fm.BF16, fb=fm.E4M3, m=3, k=5, n=3, n0=0, chk=1),
    dict(fa=fm.INT8, fb=fm.INT8, m=64, k=64, n=8, n0=0, chk=1),
    dict(fa=fm.E4M3, fb=fm.E4M3, m=34, k=38, n=5, n0=8, chk=1),
    dict(fa=fm.BF16, fb=fm.E5M2, m=38, k=9, n=8, n0=0, chk=0),
]


def random_raw(rng, fmt, special):
    if fmt == fm.INT8:
        return rng.getrandbits(8)
    if fmt == fm.BF16:
        roll = rng.random()
        sign = rng.getrandbits(1) << 15
        if roll < 0.05:
            return sign | rng.getrandbits(7)
        if special and roll < 0.08:
            return sign | 0x7F80 | (rng.getrandbits(1) if rng.random() < 0.5 else 0)
        return sign | (rng.randint(110, 140) << 7) | rng.getrandbits(7)
    while True:
        raw = rng.getrandbits(8)
        element = fm.Element(fmt, raw)
        if element.kind == 'fin' or (special and rng.random() < 0.3):
            return raw


class Image:
    def __init__(self):
        self.mem = bytearray(SPM_KIB * 1024)
        self.next = 0

    def alloc(self, size):
        base = self.next
        self.next = (self.next + size + 63) // 64 * 64
        assert self.next <= len(self.mem), 'scratchpad image full'
        return base


def build_case(seed):
    rng = random.Random(seed)
    image = Image()
    tiles = []
    for index, spec in enumerate(TILES):
        size_a = fm.ELEM_BYTES[spec['fa']]
        size_b = fm.ELEM_BYTES[spec['fb']]
        slices = (spec['k'] + 31) // 32
        # A is [K/32][M][32], B is two column blocks of [K][32]
        astr = spec['m'] * 32 * size_a
        abase = image.alloc(slices * astr)
        block = spec['k'] * 32 * size_b
        bbase = image.alloc(2 * block)
        special = spec.get('special', False)
        for offset in range(0, slices * astr, size_a):
            raw = random_raw(rng, spec['fa'], special)
            image.mem[abase + offset:abase + offset + size_a] = raw.to_bytes(size_a, 'little')
        for offset in range(0, 2 * block, size_b):
            raw = random_raw(rng, spec['fb'], special)
            image.mem[bbase + offset:bbase + offset + size_b] = raw.to_bytes(size_b, 'little')
        fields = dict(TAG=index % 2, ID=index, FMTA=spec['fa'], FMTB=spec['fb'], CHKEN=spec['chk'],
                      MROWS=spec['m'], KLEN=spec['k'], NCOLS=spec['n'], ABASE=abase, ASTR=astr,
                      BBASE=bbase, BBASE2=bbase + block, BOFF=spec['n0'] % 32, ABUF=index % 2,
                      BBUF=index % 3, N0=spec['n0'], M0=0)
        sel = rng.getrandbits(PCOLS * 2)
        tiles.append(fm.Tile(index % 4, fields, sel, image.mem, ROWS, DCOLS))
    return image, tiles


def poison_words(image, tiles):
    """Poison one A word and one B word of the INT8 tile at index 7."""
    tile = tiles[7]
    a_word = (tile.f['ABASE'] + 32 * 32) // 64
    b_word = (tile.f['BBASE'] + 40 * 32) // 64
    return {a_word: 0x0003, b_word: 0x0100}


def expected_poison(tiles, poison):
    events = []
    for tile in tiles:
        f = tile.f
        size_a = fm.ELEM_BYTES[f['FMTA']]
        size_b = fm.ELEM_BYTES[f['FMTB']]
        for pass_index in range(tile.passes()):
            k0 = pass_index * ROWS
            kval = min(ROWS, f['KLEN'] - k0)
            for i in range(ROWS):
                k = k0 + i
                if k >= f['KLEN']:
                    continue
                lanes = {}
                for j in range(f['NCOLS']):
                    column = f['N0'] % 32 + j
                    base = f['BBASE'] if column < 32 else f['BBASE2']
                    address = base + k * 32 * size_b + (column % 32) * size_b
                    lanes.setdefault(address // 64, set()).add((address % 64) // 4)
                for word, used in lanes.items():
                    if poison.get(word, 0) & sum(1 << lane for lane in used):
                        events.append((tile.slot, word * 64))
            for m in range(f['MROWS']):
                lanes = set()
                word = None
                for i in range(kval):
                    k = k0 + i
                    address = f['ABASE'] + (k // 32) * f['ASTR'] + m * 32 * size_a + (k % 32) * size_a
                    word = address // 64
                    lanes.add((address % 64) // 4)
                if poison.get(word, 0) & sum(1 << lane for lane in lanes):
                    events.append((tile.slot, word * 64))
    return sorted(events)


def write_case(case_dir, image, tiles, poison):
    os.makedirs(case_dir, exist_ok=True)
    with open(os.path.join(case_dir, 'mem.hex'), 'w') as handle:
        for word in range(len(image.mem) // 64):
            chunk = image.mem[word * 64:(word + 1) * 64]
            handle.write(int.from_bytes(chunk, 'little').to_bytes(64, 'big').hex() + '\n')
    with open(os.path.join(case_dir, 'poison.hex'), 'w') as handle:
        for word in range(len(image.mem) // 64):
            handle.write(f"{poison.get(word, 0):04x}\n")
    with open(os.path.join(case_dir, 'tiles.txt'), 'w') as handle:
        for tile in tiles:
            handle.write(f"{tile.slot} {fm.pack_tile(tile.f):049x} {tile.sel:x}\n")


def build_sim():
    sources = ['rtl/common/mld_fifo.v'] + sorted(
        os.path.join(d, name) for d in ('rtl/feed', 'rtl/cse') for name in os.listdir(os.path.join(ROOT, d))
        if name.endswith('.v') or name.endswith('.sv'))
    command = ['verilator', '--binary', '--timing', '--assert', '-Wno-fatal', '-Irtl/include',
               '--x-assign', 'unique', '--x-initial', 'unique', '-j', '2', '--build-jobs', '2',
               '--Mdir', BUILD, '--top-module', 'mld_feed_tb'] + sources + ['dv/feed/mld_feed_tb.sv']
    print('[feed] building testbench', flush=True)
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        raise SystemExit('build failed')


def parse_log(path):
    rows, wlds, wsums, poisons, done = [], [], [], [], False
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == 'ROW':
                rows.append((int(parts[1]), int(parts[2], 16), [int(x, 16) for x in parts[3:]]))
            elif parts[0] == 'WLD':
                wlds.append(parts[1:])
            elif parts[0] == 'WSUM':
                wsums.append(parts[1:])
            elif parts[0] == 'POISON':
                poisons.append((int(parts[2]), int(parts[3], 16)))
            elif parts[0] == 'DONE':
                done = True
    return rows, wlds, wsums, poisons, done


def field_list(hex_text, count, width):
    value = int(hex_text, 16)
    return [(value >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def lane_matches(expect, word, int_mode, values):
    got = fm.narrow_decode(word & ((1 << 21) - 1), int_mode)
    if values:
        if expect[0] == 'skip':
            return got == ('skip',)
        if expect[0] == 'special':
            return got[0] in ('nan', 'inf')
        return got[0] == 'fin' and fm.narrow_value(got) == expect[1] and got[2] < 256
    return got == expect


def main():
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    case_dir = os.path.join(BUILD, f'case{seed}')
    image, tiles = build_case(seed)
    poison = poison_words(image, tiles)
    write_case(case_dir, image, tiles, poison)
    print(f'[feed] case with {len(tiles)} tiles written to {case_dir}', flush=True)
    wld_expect, rows_expect, wsum_expect = fm.expected_streams(tiles, ROWS, DCOLS)
    poison_expect = expected_poison(tiles, poison)
    print(f'[feed] model: {len(wld_expect)} weight rows, {len(rows_expect)} array rows, '
          f'{len(poison_expect)} poison reports', flush=True)

    build_sim()
    print('[feed] running simulation', flush=True)
    run = subprocess.run([os.path.join(BUILD, 'Vmld_feed_tb'), f'+case={case_dir}',
                          '+verilator+rand+reset+2', f'+verilator+seed+{seed}'],
                         cwd=ROOT, capture_output=True, text=True, timeout=300)
    print('\n'.join('    ' + line for line in run.stdout.splitlines()[-6:]))
    if run.returncode != 0 or 'Assertion failed' in run.stdout + run.stderr:
        print(run.stderr[-3000:])
        print('TEST FAILED: simulation error')
        return 1
    rows, wlds, wsums, poisons, done = parse_log(os.path.join(case_dir, 'sim.log'))
    errors = []

    # Weight loads
    if len(wlds) != len(wld_expect):
        errors.append(f'{len(wlds)} weight rows loaded, expected {len(wld_expect)}')
    for got, expect in zip(wlds, wld_expect):
        k, buf, int_mode = int(got[1]), int(got[2]), int(got[3])
        narrow = field_list(got[4], DCOLS, 21)
        wide = field_list(got[5], 2, 37)
        sel = int(got[6], 16)
        problems = []
        if (k, buf, int_mode, sel) != (expect['k'], expect['buf'], expect['int'], expect['sel']):
            problems.append(f"k/buf/int/sel {k} {buf} {int_mode} {sel:x}")
        for j in range(DCOLS):
            if fm.narrow_decode(narrow[j], int_mode) != expect['narrow'][j]:
                problems.append(f"column {j} {fm.narrow_decode(narrow[j], int_mode)} != {expect['narrow'][j]}")
        for j in range(2):
            if fm.wide_decode(wide[j], int_mode) != expect['wide'][j]:
                problems.append(f"wide {j} {fm.wide_decode(wide[j], int_mode)} != {expect['wide'][j]}")
        if problems:
            errors.append(f"weight row {expect['where']}: " + '; '.join(problems[:3]))
    print(f'[feed] checked {min(len(wlds), len(wld_expect))} weight rows', flush=True)

    # Array rows
    if len(rows) != len(rows_expect):
        errors.append(f'{len(rows)} array rows, expected {len(rows_expect)}')
    previous = None
    for index, ((cycle, tag, lanes), expect) in enumerate(zip(rows, rows_expect)):
        got_tag = dict(slot=tag & 3, kind=(tag >> 2) & 7, row=(tag >> 5) & 0x1FF, first=bool(tag >> 14 & 1),
                       last=bool(tag >> 15 & 1), intm=bool(tag >> 16 & 1))
        want_tag = {name: expect[name] for name in got_tag}
        problems = []
        if got_tag != want_tag:
            problems.append(f'tag {got_tag} != {want_tag}')
        for lane, word in enumerate(lanes):
            if (word >> 22) & 1 != expect['buf'] or bool((word >> 21) & 1) != expect['magrow']:
                problems.append(f'lane {lane} buffer or magnitude flag')
            if not lane_matches(expect['lanes'][lane], word, expect['intm'], expect['values']):
                problems.append(f"lane {lane} {fm.narrow_decode(word & 0x1FFFFF, expect['intm'])} "
                                f"!= {expect['lanes'][lane]}")
        # Rows of one parity bank never enter back to back
        if previous is not None and cycle == previous[0] + 1 and (previous[1] & 1) == (got_tag['row'] & 1):
            problems.append('same accumulator bank on consecutive cycles')
        previous = (cycle, got_tag['row'])
        if problems:
            errors.append(f'array row {index} (cycle {cycle}): ' + '; '.join(problems[:3]))
    print(f'[feed] checked {min(len(rows), len(rows_expect))} array rows', flush=True)

    # Per-tile weight sums
    if len(wsums) != len(wsum_expect):
        errors.append(f'{len(wsums)} weight sum records, expected {len(wsum_expect)}')
    for got, expect in zip(wsums, wsum_expect):
        slot, nonfinite = int(got[1]), bool(int(got[2]))
        wsum = field_list(got[3], DCOLS + 2, 32)
        wabs = field_list(got[4], DCOLS + 2, 32)
        if (slot, nonfinite) != (expect['slot'], expect['nonfinite']):
            errors.append(f"weight sums slot/nonfinite {slot} {nonfinite} != {expect['slot']} {expect['nonfinite']}")
        if wsum != expect['wsum'] or wabs != expect['wabs']:
            errors.append(f"weight sums of slot {slot}: {[hex(x) for x in wsum]} != {[hex(x) for x in expect['wsum']]}"
                          f" or abs {[hex(x) for x in wabs]} != {[hex(x) for x in expect['wabs']]}")
    print(f'[feed] checked {min(len(wsums), len(wsum_expect))} weight sum records', flush=True)

    # Poison reports
    if sorted(poisons) != poison_expect:
        errors.append(f'poison reports {sorted(poisons)} != {poison_expect}')
    print(f'[feed] checked {len(poisons)} poison reports', flush=True)
    if not done:
        errors.append('simulation did not reach its end')

    for error in errors[:25]:
        print('ERROR', error)
    if errors:
        print(f'TEST FAILED: {len(errors)} errors')
        return 1
    print('TEST PASSED')
    return 0


if __name__ == '__main__':
    sys.exit(main())
