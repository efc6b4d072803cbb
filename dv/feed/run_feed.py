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

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..'))

# Build folder and extra Verilator flags, which make coverage sets
BUILD_ROOT = os.path.join(ROOT, os.environ.get('MLD_BUILD', 'build'))
COVER_FLAGS = os.environ.get('MLD_COVER_FLAGS', '').split()
# Allow for the slower coverage build
TIME_LIMIT = 900 if COVER_FLAGS else 300
SIZES = {'reduced': (8, 8, 64), 'full': (32, 32, 512)}
L = 3
ROWS, DCOLS, SPM_KIB = SIZES['reduced']
PCOLS = DCOLS + 3
BUILD = os.path.join(BUILD_ROOT, 'feed', 'unit')


def configure(size):
    global ROWS, DCOLS, SPM_KIB, PCOLS, BUILD
    ROWS, DCOLS, SPM_KIB = SIZES[size]
    PCOLS = DCOLS + 3
    BUILD = os.path.join(BUILD_ROOT, 'feed', 'unit' if size == 'reduced' else size)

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

# Convolution tiles: input H x W x C, kernel, stride, dilation, padding (top, bottom, left, right), the
# tile's first output row and its output rows R
CONV_SETS = {
    'conv_a': [
        dict(fa=fm.INT8, fb=fm.INT8, n=8, n0=0, chk=1, oy0=0, rows=2,
             g=dict(H=30, W=30, C=40, KH=3, KW=3, SH=1, SW=1, DH=1, DW=1, PAD=(1, 1, 1, 1))),
        dict(fa=fm.BF16, fb=fm.BF16, n=5, n0=30, chk=1, oy0=0, rows=1,
             g=dict(H=38, W=38, C=70, KH=1, KW=1, SH=2, SW=2, DH=1, DW=1, PAD=(0, 0, 0, 0))),
        dict(fa=fm.INT8, fb=fm.INT8, n=7, n0=0, chk=0, oy0=3, rows=3,
             g=dict(H=7, W=9, C=8, KH=1, KW=1, SH=1, SW=1, DH=1, DW=1, PAD=(0, 0, 0, 0))),
        dict(fa=fm.INT8, fb=fm.INT8, n=8, n0=16, chk=1, oy0=2, rows=2,
             g=dict(H=6, W=38, C=16, KH=3, KW=3, SH=1, SW=1, DH=1, DW=1, PAD=(0, 2, 1, 1))),
    ],
    'conv_b': [
        dict(fa=fm.E4M3, fb=fm.E4M3, n=8, n0=8, chk=1, oy0=15, rows=2,
             g=dict(H=34, W=34, C=20, KH=5, KW=5, SH=2, SW=2, DH=1, DW=1, PAD=(2, 1, 1, 2))),
        dict(fa=fm.INT8, fb=fm.INT8, n=6, n0=0, chk=1, oy0=26, rows=3,
             g=dict(H=30, W=30, C=8, KH=3, KW=3, SH=1, SW=1, DH=2, DW=2, PAD=(2, 1, 1, 3))),
    ],
    'conv_full': [
        dict(fa=fm.INT8, fb=fm.INT8, n=32, n0=0, chk=1, oy0=13, rows=2,
             g=dict(H=30, W=30, C=40, KH=3, KW=3, SH=2, SW=1, DH=1, DW=2, PAD=(2, 1, 0, 3))),
        dict(fa=fm.BF16, fb=fm.E4M3, n=20, n0=12, chk=1, oy0=0, rows=3,
             g=dict(H=9, W=34, C=64, KH=1, KW=1, SH=1, SW=1, DH=1, DW=1, PAD=(0, 0, 0, 0))),
    ],
    'conv_c': [
        dict(fa=fm.BF16, fb=fm.E5M2, n=8, n0=0, chk=1, oy0=0, rows=1,
             g=dict(H=5, W=34, C=33, KH=3, KW=3, SH=1, SW=1, DH=1, DW=1, PAD=(1, 1, 1, 1))),
        dict(fa=fm.E5M2, fb=fm.E4M3, n=4, n0=3, chk=1, oy0=5, rows=1,
             g=dict(H=20, W=38, C=12, KH=5, KW=5, SH=1, SW=2, DH=2, DW=1, PAD=(3, 4, 0, 2)), special=True),
    ],
}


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


def geometry_of(spec):
    """Output size, band and K of a convolution tile, and its geometry record."""
    g = dict(spec['g'])
    pt, pb, pl, pr = g.pop('PAD')
    oh = (g['H'] + pt + pb - g['DH'] * (g['KH'] - 1) - 1) // g['SH'] + 1
    ow = (g['W'] + pl + pr - g['DW'] * (g['KW'] - 1) - 1) // g['SW'] + 1
    assert spec['oy0'] + spec['rows'] <= oh and spec['rows'] * ow <= 256
    iy0 = spec['oy0'] * g['SH'] - pt
    iylo = max(0, iy0)
    band_end = min(g['H'] - 1, iy0 + (spec['rows'] - 1) * g['SH'] + (g['KH'] - 1) * g['DH'])
    groups = (g['C'] + 31) // 32
    g.update(OW=ow, PL=pl, CG=groups, CLAST=g['C'] - 32 * (groups - 1), OPK=fm.OPK_CONV)
    return g, iy0, iylo, band_end - iylo + 1


def build_conv_case(seed, specs):
    rng = random.Random(seed)
    image = Image()
    tiles = []
    for index, spec in enumerate(specs):
        size_a = fm.ELEM_BYTES[spec['fa']]
        size_b = fm.ELEM_BYTES[spec['fb']]
        geometry, iy0, iylo, band_rows = geometry_of(spec)
        klen = geometry['KH'] * geometry['KW'] * geometry['CG'] * 32
        # A is the band [CG][rows][W][32], B two column blocks of [K][32]
        astr = band_rows * geometry['W'] * 32 * size_a
        abase = image.alloc(geometry['CG'] * astr)
        block = klen * 32 * size_b
        bbase = image.alloc(2 * block if spec['n0'] % 32 + spec['n'] > 32 else block)
        special = spec.get('special', False)
        for offset in range(0, geometry['CG'] * astr, size_a):
            raw = random_raw(rng, spec['fa'], special)
            image.mem[abase + offset:abase + offset + size_a] = raw.to_bytes(size_a, 'little')
        for offset in range(0, image.next - bbase, size_b):
            raw = random_raw(rng, spec['fb'], special)
            image.mem[bbase + offset:bbase + offset + size_b] = raw.to_bytes(size_b, 'little')
        fields = dict(TAG=index % 2, ID=index, FMTA=spec['fa'], FMTB=spec['fb'], CHKEN=spec['chk'],
                      MROWS=spec['rows'] * geometry['OW'], KLEN=klen, NCOLS=spec['n'], ABASE=abase, ASTR=astr,
                      BBASE=bbase, BBASE2=bbase + block, BOFF=spec['n0'] % 32, ABUF=index % 2,
                      BBUF=index % 3, N0=spec['n0'], M0=0, OPK=fm.OPK_CONV, IY0=iy0, IYLO=iylo)
        sel = rng.getrandbits(PCOLS * 2)
        model_geometry = dict(geometry, C=spec['g']['C'])
        tiles.append(fm.Tile(index % 4, fields, sel, image.mem, ROWS, DCOLS, model_geometry))
    return image, tiles


def build_case(seed, specs):
    rng = random.Random(seed)
    image = Image()
    tiles = []
    for index, spec in enumerate(specs):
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
            for i in range(ROWS):
                k = k0 + i
                if not tile.k_valid(k):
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
                for k in range(k0, k0 + ROWS):
                    address = tile.a_address(m, k) if tile.k_valid(k) else None
                    if address is None:
                        continue
                    word = address // 64
                    lanes.add((address % 64) // 4)
                if word is not None and poison.get(word, 0) & sum(1 << lane for lane in lanes):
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
            handle.write(f"{tile.slot} {fm.pack_tile(tile.f):x} {tile.sel:x} {fm.pack_ccfg(tile.geometry):x}\n")


def build_sim():
    sources = ['rtl/common/mld_fifo.v', 'rtl/common/mld_ram_dp.v', 'rtl/common/mld_fifo_ram.v',
               'rtl/common/mld_fifo_ram_chk_bind.sv'] + sorted(
        os.path.join(d, name) for d in ('rtl/feed', 'rtl/cse') for name in os.listdir(os.path.join(ROOT, d))
        if name.endswith('.v') or name.endswith('.sv'))
    command = ['verilator', '--binary', '--timing', '--assert', '-Wno-fatal', '-Irtl/include',
               '--x-assign', 'unique', '--x-initial', 'unique', '-j', '2', '--build-jobs', '2',
               '--Mdir', BUILD, '--top-module', 'mld_feed_tb', f'-GROWS={ROWS}', f'-GDCOLS={DCOLS}',
               f'-GSPM_KIB={SPM_KIB}'] + COVER_FLAGS + sources + ['dv/feed/mld_feed_tb.sv']
    os.makedirs(BUILD, exist_ok=True)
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


def conv_poison(tiles):
    """Poison channels 0 to 7 of pixel 5 of the first band row and one B word of the first tile."""
    tile = tiles[0]
    a_address = tile.f['ABASE'] + 5 * 32 * fm.ELEM_BYTES[tile.f['FMTA']]
    lane = (a_address % 64) // 4
    b_word = (tile.f['BBASE'] + 40 * 32) // 64
    return {a_address // 64: 0x3 << lane, b_word: 0x0100}


def run_set(name, seed, image, tiles, poison, plusargs):
    case_dir = os.path.join(BUILD, f'{name}{seed}')
    write_case(case_dir, image, tiles, poison)
    print(f'[feed] {name}: {len(tiles)} tiles written to {case_dir}', flush=True)
    wld_expect, rows_expect, wsum_expect = fm.expected_streams(tiles, ROWS, DCOLS)
    poison_expect = expected_poison(tiles, poison)
    print(f'[feed] {name}: model has {len(wld_expect)} weight rows, {len(rows_expect)} array rows, '
          f'{len(poison_expect)} poison reports', flush=True)
    print(f'[feed] {name}: running simulation', flush=True)
    # Give each run its own coverage file, as the runs share the working directory
    cover_file = []
    if COVER_FLAGS:
        cover_file = [f'+verilator+coverage+file+coverage_{os.path.basename(BUILD)}_{name}.dat']
    run = subprocess.run([os.path.join(BUILD, 'Vmld_feed_tb'), f'+case={case_dir}',
                          '+verilator+rand+reset+2', f'+verilator+seed+{seed}'] + plusargs + cover_file,
                         cwd=ROOT, capture_output=True, text=True, timeout=TIME_LIMIT)
    print('\n'.join('    ' + line for line in run.stdout.splitlines()[-6:]))
    if run.returncode != 0 or 'Assertion failed' in run.stdout + run.stderr:
        print(run.stderr[-3000:])
        return ['simulation error']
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
    print(f'[feed] {name}: checked {min(len(wlds), len(wld_expect))} weight rows', flush=True)

    # Array rows
    if len(rows) != len(rows_expect):
        errors.append(f'{len(rows)} array rows, expected {len(rows_expect)}')
    # Check rows may be issued among the next pass's data rows, so each kind keeps its own order
    def is_data(tag):
        return (tag >> 2) & 7 == fm.RK_DATA

    previous = None
    for cycle, tag, _ in rows:
        row = (tag >> 5) & 0x1FF
        # Rows of one parity bank never enter back to back
        if previous is not None and cycle == previous[0] + 1 and (previous[1] & 1) == (row & 1):
            errors.append(f'same accumulator bank on consecutive cycles at cycle {cycle}')
        previous = (cycle, row)
    rows = [row for row in rows if is_data(row[1])] + [row for row in rows if not is_data(row[1])]
    rows_expect = ([row for row in rows_expect if row['kind'] == fm.RK_DATA]
                   + [row for row in rows_expect if row['kind'] != fm.RK_DATA])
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
        if problems:
            errors.append(f'array row {index} (cycle {cycle}): ' + '; '.join(problems[:3]))
    print(f'[feed] {name}: checked {min(len(rows), len(rows_expect))} array rows', flush=True)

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
    print(f'[feed] {name}: checked {min(len(wsums), len(wsum_expect))} weight sum records', flush=True)

    # Poison reports
    if sorted(poisons) != poison_expect:
        errors.append(f'poison reports {sorted(poisons)} != {poison_expect}')
    print(f'[feed] {name}: checked {len(poisons)} poison reports', flush=True)

    # Issue cycles per pass, from the first row to the last
    if plusargs and rows:
        passes = sum(tile.passes() for tile in tiles)
        span = max(row[0] for row in rows) - min(row[0] for row in rows) + 1
        print(f'[feed] {name}: {span} cycles for {passes} passes of {tiles[0].f["MROWS"]} data rows, '
              f'{span / passes:.1f} cycles per pass', flush=True)
    if not done:
        errors.append('simulation did not reach its end')

    return errors


# GEMM tiles of the full-size build
FULL_TILES = [
    dict(fa=fm.INT8, fb=fm.INT8, m=30, k=70, n=32, n0=0, chk=1),
    dict(fa=fm.BF16, fb=fm.E5M2, m=34, k=40, n=31, n0=1, chk=1, special=True),
    dict(fa=fm.E4M3, fb=fm.E4M3, m=7, k=32, n=20, n0=20, chk=0),
]

# Throughput tiles, two alike per set, with the ports and credits at full rate
PERF = {
    'reduced': [('int8', fm.INT8, 64, 64), ('e4m3', fm.E4M3, 64, 64), ('short', fm.INT8, 8, 64)],
    'full': [('int8', fm.INT8, 256, 256), ('e4m3', fm.E4M3, 256, 256), ('short', fm.INT8, 32, 256)],
}


def perf_specs(fmt, m, k, chk):
    return [dict(fa=fmt, fb=fmt, m=m, k=k, n=DCOLS, n0=0, chk=chk) for _ in range(2)]


def first_tile_poison(tiles):
    """Poison the word of A row 5 and one B word of the first tile."""
    tile = tiles[0]
    if tile.geometry:
        return conv_poison(tiles)
    a_address = tile.f['ABASE'] + 5 * 32 * fm.ELEM_BYTES[tile.f['FMTA']]
    return {a_address // 64: 0x3 << ((a_address % 64) // 4), (tile.f['BBASE'] + 40 * 32) // 64: 0x0100}


def main():
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    size = sys.argv[2] if len(sys.argv) > 2 else 'reduced'
    configure(size)
    print(f'[feed] {size} build: ROWS {ROWS}, DCOLS {DCOLS}, {SPM_KIB} KiB', flush=True)
    build_sim()
    failed = 0
    sets = []
    if size == 'reduced':
        image, tiles = build_case(seed, TILES)
        sets.append(('gemm', image, tiles, poison_words(image, tiles), []))
        conv_names = ['conv_a', 'conv_b', 'conv_c']
    else:
        image, tiles = build_case(seed, FULL_TILES)
        sets.append(('gemm', image, tiles, first_tile_poison(tiles), []))
        conv_names = ['conv_full']
    for name in conv_names:
        image, tiles = build_conv_case(seed, CONV_SETS[name])
        sets.append((name, image, tiles, conv_poison(tiles), []))
    for label, fmt, m, k in PERF[size]:
        for chk in (1, 0):
            image, tiles = build_case(seed, perf_specs(fmt, m, k, chk))
            sets.append((f'perf_{label}_chk{chk}', image, tiles, {}, ['+full_rate', '+fixed_latency']))
    for name, image, tiles, poison, plusargs in sets:
        errors = run_set(name, seed, image, tiles, poison, plusargs)
        for error in errors[:25]:
            print(f'ERROR {name}:', error)
        print(f'[feed] {name}: {"pass" if not errors else f"{len(errors)} errors"}', flush=True)
        failed += bool(errors)
    if failed:
        print(f'TEST FAILED: {failed} of {len(sets)} case sets')
        return 1
    print('TEST PASSED')
    return 0


if __name__ == '__main__':
    sys.exit(main())
