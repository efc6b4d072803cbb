#!/usr/bin/env python3
"""Build and run the window stream testbench, and check every beat against the reference model."""
import os
import random
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import win_model as wm  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..'))

# Build folder and extra Verilator flags, which make coverage sets
BUILD_ROOT = os.path.join(ROOT, os.environ.get('MLD_BUILD', 'build'))
COVER_FLAGS = os.environ.get('MLD_COVER_FLAGS', '').split()
# Allow for the slower coverage build
TIME_LIMIT = 1800 if COVER_FLAGS else 600
SIZES = {'reduced': dict(ROWS=8, DCOLS=8, SPM_KIB=64), 'full': dict(ROWS=32, DCOLS=32, SPM_KIB=512)}

# Array tiles that share the activation port: M, K, and the window tile they follow
ARRAY_TILES = [dict(m=30, k=20, after=1), dict(m=12, k=40, after=5), dict(m=40, k=9, after=9), dict(m=25, k=33, after=13)]
ARRAY_SLOT = 3

# Geometry: H, W, C, KH, KW, SH, SW, DH, DW, PT, PB, PL, PR
# Tile: format, kind, checks, first output row, rows, N0 offset in lanes, NCOLS, band hold cycles, special values
CASES = [
    dict(g=(5, 7, 30, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1), fmt=wm.INT8, opk=wm.OPK_DW, chk=1, oy0=0, rows=2, grp=0,
         lane0=24, ncols=8, hold=0),
    dict(g=(9, 9, 34, 3, 3, 2, 2, 1, 1, 1, 1, 1, 1), fmt=wm.BF16, opk=wm.OPK_DW, chk=1, oy0=1, rows=3, grp=1,
         lane0=0, ncols=2, hold=30),
    dict(g=(8, 8, 38, 2, 2, 2, 2, 1, 1, 0, 0, 0, 0), fmt=wm.E4M3, opk=wm.OPK_POOL, chk=1, oy0=0, rows=4, grp=0,
         lane0=8, ncols=8, hold=0),
    dict(g=(7, 6, 38, 3, 3, 1, 1, 2, 2, 2, 2, 2, 2), fmt=wm.E5M2, opk=wm.OPK_DW, chk=1, oy0=2, rows=2, grp=1,
         lane0=0, ncols=6, hold=0, special=True),
    dict(g=(9, 10, 34, 3, 3, 2, 2, 1, 1, 1, 1, 1, 1), fmt=wm.INT8, opk=wm.OPK_POOL, chk=0, oy0=2, rows=2, grp=0,
         lane0=0, ncols=8, hold=5),
    dict(g=(4, 3, 30, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0), fmt=wm.BF16, opk=wm.OPK_DW, chk=1, oy0=1, rows=3, grp=0,
         lane0=16, ncols=8, hold=0),
    dict(g=(6, 6, 30, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1), fmt=wm.E4M3, opk=wm.OPK_DW, chk=0, oy0=3, rows=3, grp=0,
         lane0=0, ncols=5, hold=0),
    dict(g=(6, 33, 38, 2, 2, 2, 2, 1, 1, 0, 0, 0, 0), fmt=wm.INT8, opk=wm.OPK_DW, chk=1, oy0=0, rows=3, grp=1,
         lane0=0, ncols=6, hold=0),
    dict(g=(8, 5, 34, 3, 1, 1, 1, 2, 1, 2, 0, 0, 0), fmt=wm.BF16, opk=wm.OPK_DW, chk=1, oy0=0, rows=4, grp=0,
         lane0=24, ncols=8, hold=0),
    dict(g=(6, 9, 30, 3, 3, 1, 2, 1, 1, 0, 2, 2, 0), fmt=wm.E5M2, opk=wm.OPK_DW, chk=1, oy0=3, rows=3, grp=0,
         lane0=8, ncols=7, hold=0),
    dict(g=(6, 12, 34, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1), fmt=wm.E4M3, opk=wm.OPK_DW, chk=1, oy0=0, rows=6, grp=0,
         lane0=0, ncols=8, hold=12),
    dict(g=(7, 7, 30, 3, 3, 2, 2, 2, 2, 3, 3, 3, 3), fmt=wm.INT8, opk=wm.OPK_DW, chk=1, oy0=0, rows=4, grp=0,
         lane0=16, ncols=8, hold=0),
    dict(g=(5, 6, 38, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1), fmt=wm.E4M3, opk=wm.OPK_POOL, chk=0, oy0=0, rows=5, grp=1,
         lane0=0, ncols=6, hold=0, special=True),
    dict(g=(6, 8, 30, 2, 2, 2, 2, 1, 1, 0, 0, 0, 0), fmt=wm.BF16, opk=wm.OPK_POOL, chk=0, oy0=1, rows=2, grp=0,
         lane0=24, ncols=6, hold=0),
    dict(g=(6, 40, 30, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1), fmt=wm.BF16, opk=wm.OPK_DW, chk=1, oy0=2, rows=2, grp=0,
         lane0=0, ncols=8, hold=0),
    dict(g=(4, 20, 34, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1), fmt=wm.E4M3, opk=wm.OPK_DW, chk=1, oy0=1, rows=2, grp=0,
         lane0=0, ncols=8, hold=0),
    # Rows shorter than the combine, and rows of one pixel whose ends follow each other
    dict(g=(4, 2, 30, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0), fmt=wm.INT8, opk=wm.OPK_DW, chk=1, oy0=0, rows=4, grp=0,
         lane0=0, ncols=8, hold=0),
    dict(g=(5, 1, 30, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0), fmt=wm.BF16, opk=wm.OPK_DW, chk=1, oy0=0, rows=5, grp=0,
         lane0=8, ncols=8, hold=0),
    dict(g=(4, 3, 30, 3, 3, 1, 1, 1, 1, 0, 0, 0, 0), fmt=wm.E5M2, opk=wm.OPK_DW, chk=1, oy0=0, rows=2, grp=0,
         lane0=0, ncols=8, hold=0),
    # 1x1 rows, where a partial sum recurs every fourth beat: INT taps every cycle, FP every second cycle
    dict(g=(3, 13, 34, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0), fmt=wm.INT8, opk=wm.OPK_DW, chk=1, oy0=0, rows=3, grp=0,
         lane0=0, ncols=8, hold=0),
    dict(g=(3, 13, 30, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0), fmt=wm.E4M3, opk=wm.OPK_DW, chk=1, oy0=0, rows=3, grp=0,
         lane0=16, ncols=8, hold=0),
]


def read_defs():
    text = open(os.path.join(ROOT, 'rtl', 'include', 'mld_defs.vh')).read()
    values = {}
    for name, value in re.findall(r'localparam\s+(?:\[[^\]]*\]\s*)?(MLD_\w+)\s*=\s*([^;]+);', text):
        value = value.strip()
        match = re.fullmatch(r"\d+'d(\d+)", value)
        if match:
            values[name] = int(match.group(1))
        elif re.fullmatch(r'\d+', value):
            values[name] = int(value)
    return values


DEFS = read_defs()
TILE_FIELDS = {
    'TAG': (DEFS['MLD_TC_TAG'], 1), 'ID': (DEFS['MLD_TC_ID_LSB'], DEFS['MLD_TC_ID_W']),
    'FMTA': (DEFS['MLD_TC_FMTA_LSB'], 2), 'FMTB': (DEFS['MLD_TC_FMTB_LSB'], 2),
    'CHKEN': (DEFS['MLD_TC_CHKEN'], 1), 'LASTT': (DEFS['MLD_TC_LASTT'], 1),
    'MROWS': (DEFS['MLD_TC_MROWS_LSB'], DEFS['MLD_TC_MROWS_W']),
    'NCOLS': (DEFS['MLD_TC_NCOLS_LSB'], DEFS['MLD_TC_NCOLS_W']),
    'KLEN': (DEFS['MLD_TC_KLEN_LSB'], DEFS['MLD_TC_KLEN_W']),
    'ABASE': (DEFS['MLD_TC_ABASE_LSB'], DEFS['MLD_SPA_W']), 'ASTR': (DEFS['MLD_TC_ASTR_LSB'], DEFS['MLD_SPA_W']),
    'BBASE': (DEFS['MLD_TC_BBASE_LSB'], DEFS['MLD_SPA_W']), 'BBASE2': (DEFS['MLD_TC_BBASE2_LSB'], DEFS['MLD_SPA_W']),
    'BBUF': (DEFS['MLD_TC_BBUF_LSB'], DEFS['MLD_TC_BBUF_W']),
    'ABUF': (DEFS['MLD_TC_ABUF'], 1), 'N0': (DEFS['MLD_TC_N0_LSB'], DEFS['MLD_TC_N0_W']),
    'OPK': (DEFS['MLD_TC_OPK_LSB'], DEFS['MLD_TC_OPK_W']), 'IY0': (DEFS['MLD_TC_IY0_LSB'], DEFS['MLD_TC_IY0_W']),
    'IYLO': (DEFS['MLD_TC_IYLO_LSB'], DEFS['MLD_TC_IYLO_W']),
}
FW = DEFS['MLD_CC_F_W']
GEOM_FIELDS = {
    'OPK': (DEFS['MLD_CC_OPK_LSB'], 2), 'AVG': (DEFS['MLD_CC_AVG'], 1),
    'H': (DEFS['MLD_CC_H_LSB'], DEFS['MLD_CC_HW_W']), 'W': (DEFS['MLD_CC_W_LSB'], DEFS['MLD_CC_HW_W']),
    'OW': (DEFS['MLD_CC_OW_LSB'], DEFS['MLD_CC_OW_W']), 'KH': (DEFS['MLD_CC_KH_LSB'], FW),
    'KW': (DEFS['MLD_CC_KW_LSB'], FW), 'SH': (DEFS['MLD_CC_SH_LSB'], FW), 'SW': (DEFS['MLD_CC_SW_LSB'], FW),
    'DH': (DEFS['MLD_CC_DH_LSB'], FW), 'DW': (DEFS['MLD_CC_DW_LSB'], FW), 'PL': (DEFS['MLD_CC_PADL_LSB'], FW),
    'CG': (DEFS['MLD_CC_CG_LSB'], DEFS['MLD_CC_CG_W']), 'CLAST': (DEFS['MLD_CC_CLAST_LSB'], DEFS['MLD_CC_CLAST_W']),
}


def pack(fields, layout):
    word = 0
    for name, value in fields.items():
        lsb, width = layout[name]
        value &= (1 << width) - 1
        word |= value << lsb
    return word


def random_raw(rng, fmt, special):
    if fmt == wm.INT8:
        return rng.getrandbits(8)
    roll = rng.random()
    if fmt == wm.BF16:
        sign = rng.getrandbits(1) << 15
        if roll < 0.05:
            return sign | rng.getrandbits(7)
        if roll < 0.08:
            return sign
        if special and roll < 0.11:
            return sign | 0x7F80 | (rng.getrandbits(1) if rng.random() < 0.5 else 0)
        return sign | (rng.randint(100, 150) << 7) | rng.getrandbits(7)
    while True:
        raw = rng.getrandbits(8)
        value = wm.decode_element(fmt, raw)
        if value[0] == 'fin' or (special and rng.random() < 0.3):
            return raw


def build_case(seed, dcols, spm_kib):
    """Place every tile's band in a scratchpad image and pack the tile records."""
    rng = random.Random(seed)
    mem = bytearray(spm_kib * 1024)
    next_free = 0
    tiles = []
    lines = []
    for index, spec in enumerate(CASES):
        H, W, C, KH, KW, SH, SW, DH, DW, PT, PB, PL, PR = spec['g']
        geom = dict(H=H, W=W, C=C, KH=KH, KW=KW, SH=SH, SW=SW, DH=DH, DW=DW, PT=PT, PB=PB, PL=PL, PR=PR)
        # Reduced lanes stay reduced, full lanes follow the build
        lane0 = spec['lane0'] if spec['lane0'] + dcols <= 32 else 0
        ncols = min(spec['ncols'], dcols) if spec['ncols'] < 8 else dcols
        n0 = spec['grp'] * 32 + lane0
        tag = index % 2
        tile = wm.WindowTile(slot=index % ARRAY_SLOT, tag=tag, fmt=spec['fmt'], opk=spec['opk'], chken=spec['chk'],
                             geom=geom, oy0=spec['oy0'], rows=spec['rows'], n0=n0, ncols=ncols, abase=0,
                             abuf=0, mem=mem)
        size = tile.band_bytes()
        tile.abase = next_free
        next_free = (next_free + size + 63) // 64 * 64
        assert next_free <= len(mem), 'scratchpad image full'
        for offset in range(0, size, tile.esize):
            raw = random_raw(rng, spec['fmt'], spec.get('special', False))
            mem[tile.abase + offset:tile.abase + offset + tile.esize] = raw.to_bytes(tile.esize, 'little')
        record = pack(dict(TAG=tag, ID=index, FMTA=spec['fmt'], FMTB=spec['fmt'], CHKEN=spec['chk'],
                           LASTT=int(index == len(CASES) - 1), MROWS=tile.rows * tile.ow, NCOLS=ncols,
                           ABASE=tile.abase, ASTR=size, ABUF=tile.abuf, N0=n0, OPK=spec['opk'], IY0=tile.iy0,
                           IYLO=tile.iylo), TILE_FIELDS)
        record_geom = pack(dict(OPK=spec['opk'], AVG=0, H=H, W=W, OW=tile.ow, KH=KH, KW=KW, SH=SH, SW=SW, DH=DH,
                                DW=DW, PL=PL, CG=tile.cg, CLAST=tile.clast), GEOM_FIELDS)
        tiles.append(tile)
        lines.append(f"{tile.slot} {record:x} {record_geom:x} {spec['hold']}")
        for array in (a for a in ARRAY_TILES if a['after'] == index):
            base, next_free = array_tile(rng, mem, next_free, array, dcols)
            lines.append(f"{ARRAY_SLOT} {base:x} 0 0")
    return mem, tiles, lines


def array_tile(rng, mem, next_free, array, dcols):
    """Place a random INT8 GEMM tile (A slices, one B block) and pack its record, tag 1 and A buffer 1."""
    slices = (array['k'] + 31) // 32
    astr = array['m'] * 32
    abase = next_free
    bbase = (abase + slices * astr + 63) // 64 * 64
    next_free = (bbase + array['k'] * 32 + 63) // 64 * 64
    assert next_free <= len(mem), 'scratchpad image full'
    for offset in range(abase, next_free):
        mem[offset] = rng.getrandbits(8)
    record = pack(dict(TAG=1, ID=0, FMTA=wm.INT8, FMTB=wm.INT8, CHKEN=1, MROWS=array['m'], KLEN=array['k'],
                       NCOLS=dcols, ABASE=abase, ASTR=astr, BBASE=bbase, BBASE2=bbase, ABUF=1, BBUF=3, N0=0,
                       OPK=wm.OPK_GEMM), TILE_FIELDS)
    return record, next_free


def array_rows(rows):
    """Data rows the array tiles must issue: MROWS per pass of ROWS k."""
    return sum(a['m'] * ((a['k'] + rows - 1) // rows) for a in ARRAY_TILES)


def choose_poison(rng, tiles):
    """Poison a 32-bit word that holds a used element, in a few words of the bands of two tiles."""
    poison = {}
    for tile in (tiles[3], tiles[10]):
        words = range(tile.abase // 64, (tile.abase + tile.band_bytes() + 63) // 64)
        lanes = [lane for lane in range(tile.ncols) if tile.lane_valid(lane)]
        for word in rng.sample(list(words), 4):
            byte = rng.randrange(2) * 32 * (tile.esize == 1) + (tile.channel(rng.choice(lanes)) % 32) * tile.esize
            poison[word] = 1 << (byte // 4)
    return poison


def expected_poison(tiles, poison, dcols):
    """Reports in read order: every read of a word whose poisoned 32-bit word holds a used element."""
    reports = []
    for tile in tiles:
        for row in range(tile.rows):
            for ox in range(tile.ow):
                for kh, kw in tile.taps():
                    iy, ix, inside = tile.position(tile.oy0 + row, ox, kh, kw)
                    if not inside:
                        continue
                    address = tile.abase + ((iy - tile.iylo) * tile.g['W'] + ix) * 32 * tile.esize
                    used = 0
                    for lane in range(dcols):
                        if tile.lane_valid(lane):
                            byte = address % 64 + (tile.channel(lane) % 32) * tile.esize
                            used |= 1 << (byte // 4)
                    if poison.get(address // 64, 0) & used:
                        reports.append((tile.slot, address // 64 * 64))
    return reports


def merged_reports(inputs, slots):
    """Reports that leave mld_feed for the reader reports of each cycle, by the merge rules of doc/feed.rst.

    One entry waits per slot. A new report opens the entry of its slot unless that entry waits, and in one
    cycle the array row reader comes first, then the window unit, then the weight reader. One open entry
    leaves per cycle, the first in slot order from the slot after the one sent last, and it appears on
    feed_poison_valid in the next cycle.
    """
    by_cycle = {}
    for cycle, source, slot, address in inputs:
        by_cycle.setdefault(cycle, []).append((('row', 'win', 'wgt').index(source), slot, address))
    waiting = {}
    next_slot = 0
    reports = []
    cycle = min(by_cycle, default=0)
    last = max(by_cycle, default=-1)
    while cycle <= last or waiting:
        entries = dict(waiting)
        for _, slot, address in sorted(by_cycle.get(cycle, [])):
            entries.setdefault(slot, address)
        for offset in range(slots):
            candidate = (next_slot + offset) % slots
            if candidate in entries:
                reports.append((candidate, entries.pop(candidate), cycle + 1))
                next_slot = (candidate + 1) % slots
                break
        waiting = entries
        cycle += 1
    return reports


def write_case(case_dir, mem, lines, poison):
    os.makedirs(case_dir, exist_ok=True)
    with open(os.path.join(case_dir, 'poison.hex'), 'w') as handle:
        for word in range(len(mem) // 64):
            handle.write(f'{poison.get(word, 0):04x}\n')
    with open(os.path.join(case_dir, 'mem.hex'), 'w') as handle:
        for word in range(len(mem) // 64):
            chunk = mem[word * 64:(word + 1) * 64]
            handle.write(int.from_bytes(chunk, 'little').to_bytes(64, 'big').hex() + '\n')
    with open(os.path.join(case_dir, 'tiles.txt'), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')


def build_sim(build, size):
    params = SIZES[size]
    sources = ['rtl/common/mld_fifo.v', 'rtl/common/mld_ram_dp.v', 'rtl/common/mld_fifo_ram.v',
               'rtl/common/mld_fifo_ram_chk_bind.sv'] + sorted(
        os.path.join(d, name) for d in ('rtl/feed', 'rtl/cse') for name in os.listdir(os.path.join(ROOT, d))
        if name.endswith('.v') or name.endswith('.sv'))
    command = ['verilator', '--binary', '--timing', '--assert', '-Wno-fatal', '-Irtl/include',
               '--x-assign', 'unique', '--x-initial', 'unique', '-j', '2', '--build-jobs', '2',
               '--output-split', '20000', '--output-split-cfuncs', '2000',
               '--Mdir', build, '--top-module', 'mld_feed_win_tb'] + [f'-G{k}={v}' for k, v in params.items()]
    command += COVER_FLAGS
    command += sources + ['dv/feed/mld_feed_win_tb.sv']
    print(f'[feed_win] building the {size} testbench', flush=True)
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        return False
    return True


def compare(tiles, dcols, path):
    errors = []
    got = []
    done = False
    rows_seen = None
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == 'B':
                got.append(parts[1:])
            elif parts[0] == 'ROWS':
                rows_seen = int(parts[1])
            elif parts[0] == 'DONE':
                done = int(parts[1])
    if not done:
        errors.append('simulation did not finish')
    position = 0
    counts = {}
    for number, tile in enumerate(tiles):
        expect = wm.expected_beats(tile, dcols)
        int_mode = tile.fmt == wm.INT8
        for beat, (kind, tap, plast, rlast, tlast, lanes) in enumerate(expect):
            counts[wm.KIND_NAMES[kind]] = counts.get(wm.KIND_NAMES[kind], 0) + 1
            if position >= len(got):
                errors.append(f'tile {number}: stream ended at beat {beat} of {len(expect)}')
                break
            fields = got[position]
            position += 1
            head = tuple(int(x) for x in fields[:6])
            if head != (tile.slot, kind, tap, plast, rlast, tlast):
                errors.append(f'tile {number} beat {beat}: slot, kind, tap, plast, rlast, tlast {head}, '
                              f'expected {(tile.slot, kind, tap, plast, rlast, tlast)}')
                continue
            word = int(fields[6], 16)
            for lane in range(dcols):
                value = wm.decode_wide((word >> (lane * wm.WOP_W)) & ((1 << wm.WOP_W) - 1), int_mode)
                if not wm.same_value(value, lanes[lane]):
                    errors.append(f'tile {number} beat {beat} ({wm.KIND_NAMES[kind]} tap {tap}) lane {lane}: '
                                  f'{value}, expected {lanes[lane]}')
        if len(errors) > 20:
            break
    if position != len(got) and len(errors) <= 20:
        errors.append(f'{len(got) - position} beats beyond the expected stream')
    return errors, counts, len(got), done, rows_seen


def run_size(size, seed):
    params = SIZES[size]
    build = os.path.join(BUILD_ROOT, 'feed', f'win_{size}')
    case_dir = os.path.join(build, f'case{seed}')
    mem, tiles, lines = build_case(seed, params['DCOLS'], params['SPM_KIB'])
    poison = choose_poison(random.Random(seed + 1), tiles)
    poison_expect = expected_poison(tiles, poison, params['DCOLS'])
    write_case(case_dir, mem, lines, poison)
    print(f'[feed_win] {size}: {len(tiles)} tiles written to {case_dir}', flush=True)
    if not build_sim(build, size):
        return ['testbench build failed']
    errors = []
    for mode in ('random', 'full_rate', 'paced', 'collide'):
        print(f'[feed_win] {size}: running simulation with {mode.replace("_", " ")} ports', flush=True)
        plusargs = {'random': [], 'full_rate': ['+full_rate'], 'paced': ['+paced'], 'collide': ['+collide']}[mode]
        # Give each run its own coverage file, as the runs share the working directory
        if COVER_FLAGS:
            plusargs.append(f'+verilator+coverage+file+coverage_win_{size}_{mode}.dat')
        try:
            run = subprocess.run([os.path.join(build, 'Vmld_feed_win_tb'), f'+case={case_dir}',
                                  '+verilator+rand+reset+2', f'+verilator+seed+{seed}'] + plusargs,
                                 cwd=ROOT, capture_output=True, text=True, timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            return errors + [f'{mode}: simulation ran past the wall-clock limit']
        shown = [line for line in run.stdout.splitlines() if 'both waiting' in line] + run.stdout.splitlines()[-3:]
        print('\n'.join('    ' + line for line in shown), flush=True)
        if run.returncode != 0 or 'Assertion failed' in run.stdout + run.stderr or 'TEST FAILED' in run.stdout:
            print(run.stdout[-2000:], run.stderr[-2000:])
            return errors + [f'{mode}: simulation error']
        found, counts, beats, cycles, rows_seen = compare(tiles, params['DCOLS'],
                                                          os.path.join(case_dir, 'beats.txt'))
        errors += [f'{mode}: {error}' for error in found]
        summary = ', '.join(f'{count} {name}' for name, count in sorted(counts.items()))
        print(f'[feed_win] {size}: {beats} beats in {cycles} cycles compared ({summary})', flush=True)
        expect_rows = array_rows(params['ROWS'])
        if rows_seen != expect_rows:
            errors.append(f'{mode}: {rows_seen} array data rows issued, expected {expect_rows}')
        print(f'[feed_win] {size}: {rows_seen} array data rows of {len(ARRAY_TILES)} array tiles issued beside the '
              f'window tiles', flush=True)
        lines = open(os.path.join(case_dir, 'beats.txt')).read().splitlines()
        sent = [(int(line.split()[1]), int(line.split()[2], 16), int(line.split()[3]))
                for line in lines if line.startswith('P ')]
        inputs = [(int(line.split()[4]), line.split()[1], int(line.split()[2]), int(line.split()[3], 16))
                  for line in lines if line.startswith('R ')]
        marker = params['SPM_KIB'] * 1024 - 1
        window = [(slot, address) for _, source, slot, address in inputs if source == 'win']
        others = [report for report in inputs if report[1] != 'win' and report[3] != marker]
        injected = [report for report in inputs if report[3] == marker]
        collisions = sum(int(line.split()[1]) for line in lines if line.startswith('COLLISIONS '))
        # The window unit reports every poisoned read, and only window reads carry poison in this case
        if window != poison_expect:
            errors.append(f'{mode}: window poison reports {window}, expected {poison_expect}')
        if others:
            errors.append(f'{mode}: unexpected reader reports {others[:5]}')
        if len(injected) != collisions or any(source != 'row' for _, source, _, _ in injected):
            errors.append(f'{mode}: {len(injected)} injected reports at the merge, {collisions} injected')
        if mode == 'collide' and collisions == 0:
            errors.append(f'{mode}: no window poison report to collide with')
        if mode != 'collide' and injected:
            errors.append(f'{mode}: {len(injected)} reports with the marker address')
        # Every report that leaves must be the one the merge rules give, in the same cycle
        expect_sent = merged_reports(inputs, DEFS['MLD_SLOTS'])
        if sent != expect_sent:
            wrong = next(index for index in range(min(len(sent), len(expect_sent)) + 1)
                         if index >= min(len(sent), len(expect_sent)) or sent[index] != expect_sent[index])
            errors.append(f'{mode}: {len(sent)} reports sent, {len(expect_sent)} expected, first difference at '
                          f'report {wrong}: {sent[wrong:wrong + 3]} against {expect_sent[wrong:wrong + 3]}')
        reports = [(slot, address) for slot, address, _ in sent if address != marker]
        if mode == 'collide':
            print(f'[feed_win] {size}: {collisions} array reports injected beside window reports, '
                  f'{len(sent) - len(reports)} sent and {sum(1 for report in expect_sent if report[1] == marker)} '
                  f'expected after merging, {len(reports)} window reports sent', flush=True)
        elif reports != poison_expect:
            errors.append(f'{mode}: poison reports {reports}, expected {poison_expect}')
        print(f'[feed_win] {size}: {len(reports)} poison reports compared', flush=True)
        if mode == 'full_rate':
            report_rate(tiles, params['DCOLS'], run.stdout)
            errors += [f'{mode}: {error}' for error in check_sum_rate(run.stdout)]
        if mode == 'paced':
            report_tails(run.stdout)
    return errors


def report_rate(tiles, dcols, log):
    """Print each tile's beats per cycle from its first to its last beat with ports at full rate."""
    spans = [(int(a), int(b)) for a, b in re.findall(r'tile \d+ from cycle (\d+) to (\d+)', log)]
    for number, (tile, (start, end)) in enumerate(zip(tiles, spans)):
        beats = len(wm.expected_beats(tile, dcols))
        kind = {wm.OPK_DW: 'dw', wm.OPK_POOL: 'pool'}[tile.opk]
        print(f'[feed_win] rate tile {number:2d} {kind:4s} T={len(tile.taps())} OW={tile.ow:2d} '
              f'rows={tile.rows} checks={int(tile.chken and tile.opk == wm.OPK_DW)}: '
              f'{beats} beats in {end - start} cycles ({beats / (end - start):.3f} per cycle)', flush=True)


def report_tails(log):
    """Print the cycles from the last data beat of a row to its last beat, with FP taps every third cycle."""
    tails = {}
    for taps, fmt, cycles in re.findall(r'row wait \d+ cycles, (\d+) taps, (\w+), tail (\d+)', log):
        tails.setdefault((fmt, int(taps)), []).append(int(cycles))
    for (fmt, taps), values in sorted(tails.items()):
        print(f'[feed_win] paced row tail {fmt:4s} T={taps}: {min(values)} to {max(values)} cycles over '
              f'{len(values)} rows', flush=True)


def check_sum_rate(log):
    """Print the row-end waits for the window sums, and check the closest spacing of the beats they take."""
    errors = []
    waits = {}
    for cycles, taps, fmt in re.findall(r'row wait (\d+) cycles, (\d+) taps, (\w+),', log):
        waits.setdefault((fmt, int(taps)), []).append(int(cycles))
    for (fmt, taps), values in sorted(waits.items()):
        print(f'[feed_win] row-end wait {fmt:4s} T={taps}: {min(values)} to {max(values)} cycles over '
              f'{len(values)} rows', flush=True)
    if not waits:
        errors.append('no row-end wait measured')
    match = re.search(r'INT every (\d+), FP every (\d+) cycles at the closest, (\d+) INT data waits', log)
    if not match:
        return errors + ['no beat spacing reported']
    int_gap, fp_gap, int_waits = (int(x) for x in match.groups())
    print(f'[feed_win] window sum beats: INT every {int_gap}, FP every {fp_gap} cycles at the closest', flush=True)
    if int_gap != 1 or int_waits != 0:
        errors.append(f'INT data beats every {int_gap} cycles with {int_waits} waits, expected every cycle')
    if fp_gap != 2:
        errors.append(f'FP data beats every {fp_gap} cycles at the closest, expected 2')
    return errors


def main():
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    sizes = sys.argv[2:] or ['reduced']
    failed = False
    for size in sizes:
        errors = run_size(size, seed)
        for error in errors[:20]:
            print(f'[feed_win] {size}: {error}')
        failed = failed or bool(errors)
    if failed:
        print('TEST FAILED')
        return 1
    print('TEST PASSED')
    return 0


if __name__ == '__main__':
    sys.exit(main())
