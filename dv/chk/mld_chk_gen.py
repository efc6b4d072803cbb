#!/usr/bin/env python3
"""Build checker test tiles, the rows mld_acc would deliver, and the expected verdicts"""
import argparse
import random
import struct
import sys
from fractions import Fraction

from mld_chk_ref import (QNAN, exact, fadd, fma, fp_check, interleaved_sum,
                         interleaved_sum_up, is_nonfinite, kappa_nterm, keep_bits,
                         from_fraction, to_s32)

ROLE_OFF, ROLE_DATA, ROLE_CSUM, ROLE_MAG, ROLE_MIR, ROLE_WIT = range(6)
RK_DATA, RK_DIG0, RK_DIG1, RK_DIG2, RK_MAG, RK_WCHK, RK_WABS = range(7)
VC_PASS, VC_DATAEXC, VC_LOCATED, VC_UNLOC = range(4)
CLASS_NAMES = ['pass', 'dataexc', 'located', 'unlocated']
NO_ROW = 0x1FF
# Tile record kind field (mld_defs.vh)
OPK_LSB = 194
OPK_DW, OPK_POOL = 2, 3
MASK32 = 0xFFFFFFFF


def bf16(value):
    """BF16 value of a float, cut toward zero, as FP32 bits"""
    return keep_bits(struct.unpack('>I', struct.pack('>f', value))[0], 8)


class Plan:
    """Logical column of every physical column, from its role"""

    def __init__(self, roles, dcols):
        self.roles = roles
        self.dcols = dcols
        self.data = [p for p, role in enumerate(roles) if role == ROLE_DATA]
        self.csum = roles.index(ROLE_CSUM)
        self.mag = roles.index(ROLE_MAG)
        active = [p for p, role in enumerate(roles) if role != ROLE_OFF]
        old_width = min(dcols, len(active) - 2)
        self.logical = {}
        for p, role in enumerate(roles):
            if role == ROLE_DATA:
                self.logical[p] = self.data.index(p)
            elif role == ROLE_CSUM:
                self.logical[p] = dcols
            elif role in (ROLE_MAG, ROLE_MIR):
                self.logical[p] = dcols + 1
            elif role == ROLE_WIT:
                rank = active.index(p)
                if rank < old_width:
                    self.logical[p] = rank
                elif rank == old_width:
                    self.logical[p] = dcols
                else:
                    self.logical[p] = dcols + 1


class Tile:
    def __init__(self, fp, a, b, roles, dcols, rows, chken=True, dump=False, ncols=None):
        self.fp = fp
        self.a = a
        self.b = b
        self.mrows = len(a)
        self.klen = len(b)
        self.ncols = ncols if ncols is not None else len(b[0])
        self.roles = roles
        self.dcols = dcols
        self.array_rows = rows
        self.chken = chken
        self.dump = dump
        assert len(roles) == dcols + 3
        self.plan = Plan(roles, dcols)
        self.kappa, self.nterm = kappa_nterm(self.klen, self.mrows, rows)
        self.build()

    # Weight of logical column l at depth k, or None for a masked element
    def weight(self, k, column):
        if column < self.dcols:
            return self.b[k][column] if column < self.ncols else None
        return self.rsum[k] if column == self.dcols else self.mweight[k]

    def build(self):
        fp = self.fp
        k_all = range(self.klen)
        valid = lambda k: [self.b[k][j] for j in range(self.ncols)]
        if fp:
            self.rsum = [interleaved_sum(valid(k)) for k in k_all]
            self.mweight = [interleaved_sum_up([w & 0x7FFFFFFF for w in valid(k)]) for k in k_all]
            colsum = [interleaved_sum([self.a[i][k] for i in range(self.mrows)]) for k in k_all]
            abssum = [interleaved_sum_up([self.a[i][k] & 0x7FFFFFFF for i in range(self.mrows)])
                      for k in k_all]
            digit0 = [keep_bits(s, 8) for s in colsum]
            digit1 = [keep_bits(from_fraction(exact(s) - exact(d)), 8) for s, d in zip(colsum, digit0)]
            digit2 = [from_fraction(exact(s) - exact(d0) - exact(d1))
                      for s, d0, d1 in zip(colsum, digit0, digit1)]
            magrow = [keep_bits(s, 8, round_up=True) for s in abssum]
            one = 0x3F800000
            self.check_rows = [(RK_DIG0, digit0), (RK_DIG1, digit1), (RK_DIG2, digit2),
                               (RK_MAG, magrow), (RK_WCHK, [one] * self.klen),
                               (RK_WABS, [one] * self.klen)]
        else:
            self.rsum = [sum(valid(k)) for k in k_all]
            self.mweight = [sum(abs(w) for w in valid(k)) for k in k_all]
            colsum = [sum(self.a[i][k] for i in range(self.mrows)) for k in k_all]
            low = [((s & 0xFF) ^ 0x80) - 0x80 for s in colsum]
            high = [(s - lo) // 256 for s, lo in zip(colsum, low)]
            self.check_rows = [(RK_DIG0, low), (RK_DIG1, high), (RK_WCHK, [1] * self.klen),
                               (RK_WABS, [1] * self.klen)]
        self.cse_nonfinite = fp and any(is_nonfinite(v) for row in self.a for v in row) or \
            fp and any(is_nonfinite(v) for row in self.b for v in row[:self.ncols])

        # Rows as the array and accumulator deliver them
        self.rows = []
        for i in range(self.mrows):
            self.rows.append([RK_DATA, i, self.lane_values(self.a[i], False), [0] * len(self.roles)])
        if self.chken:
            for offset, (kind, acts) in enumerate(self.check_rows):
                self.rows.append([kind, self.mrows + offset, self.lane_values(acts, kind in (RK_MAG, RK_WABS)),
                                  [0] * len(self.roles)])

        # Weight sums of mld_cse per logical column
        self.wsum = []
        self.wabs = []
        for column in range(self.dcols + 2):
            weights = [self.weight(k, column) for k in k_all]
            weights = [w for w in weights if w is not None]
            if fp:
                self.wsum.append(interleaved_sum(weights))
                self.wabs.append(interleaved_sum_up([w & 0x7FFFFFFF for w in weights]))
            else:
                self.wsum.append(sum(weights) & MASK32)
                self.wabs.append(sum(abs(w) for w in weights) & MASK32)

    def lane_values(self, acts, magnitude_row):
        values = []
        for p, role in enumerate(self.roles):
            if role == ROLE_OFF:
                values.append(0)
                continue
            column = self.plan.logical[p]
            absolute_a = (column == self.dcols + 1)
            total = None
            for start in range(0, self.klen, self.array_rows):
                partial = 0
                for k in range(start, min(start + self.array_rows, self.klen)):
                    w = self.weight(k, column)
                    if w is None:
                        continue
                    act = acts[k]
                    if self.fp:
                        if absolute_a:
                            act &= 0x7FFFFFFF
                        if magnitude_row:
                            w &= 0x7FFFFFFF
                        partial = fma(act, w, partial)
                    else:
                        if absolute_a:
                            act = abs(act)
                        if magnitude_row:
                            w = abs(w)
                        partial = (partial + act * w) & MASK32
                if total is None:
                    total = partial
                else:
                    total = fadd(total, partial) if self.fp else (total + partial) & MASK32
            values.append(total)
        return values

    def row(self, kind, index=None):
        for row in self.rows:
            if row[0] == kind and (index is None or row[1] == index):
                return row
        raise KeyError(kind)


def check_kind(tile, p):
    role = tile.roles[p]
    if role == ROLE_OFF:
        return 'none'
    corner = tile.plan.logical[p] == tile.dcols + 1
    if corner:
        return 'corner' if tile.fp else 'none'
    return 'digit'


def good_magnitude(bits):
    """Finite and below 2^127"""
    return ((bits >> 23) & 0xFF) < 254


def located_nonfinite(tile, p):
    """Non-finite value in column p that only a fault explains (doc/numerics.rst, Exceptions)"""
    if tile.cse_nonfinite:
        return False
    magrow = tile.row(RK_MAG)[2][p]
    wabs = tile.wabs[tile.plan.logical[p]]
    for kind, _, values, _ in tile.rows:
        if not is_nonfinite(values[p]) or not good_magnitude(values[tile.plan.mag]):
            continue
        if not good_magnitude(magrow):
            continue
        if kind in (RK_WCHK, RK_WABS) and not good_magnitude(wabs):
            continue
        return True
    return False


def model_verdict(tile):
    """Expected verdict, written from the checker rules"""
    pcols = len(tile.roles)
    result = dict(cls=VC_PASS, role_fail=0, obs_fail=0, obs_eval=0, first_row=NO_ROW, exc=0)
    if not tile.chken:
        return result
    fp = tile.fp
    plan = tile.plan
    rows = tile.rows
    data_rows = [r for r in rows if r[0] == RK_DATA]
    by_kind = {r[0]: r for r in rows if r[0] != RK_DATA}

    # Row checks
    row_fail = False
    exc = 0
    for kind, index, values, _ in rows:
        if kind in (RK_MAG, RK_WABS):
            continue
        logical = [values[p] for p in plan.data] + [0] * (tile.dcols - len(plan.data))
        if fp:
            evaluable, passed = fp_check(interleaved_sum(logical), values[plan.csum], values[plan.mag],
                                         tile.kappa, tile.nterm)
        else:
            evaluable, passed = True, (sum(logical) & MASK32) == values[plan.csum]
        if not evaluable:
            exc += 1
        elif not passed:
            if not row_fail:
                result['first_row'] = index
            row_fail = True

    # Column checks
    fail32 = [False] * pcols
    wide_fail = [False] * pcols
    col_eval = [True] * pcols
    w_eval = [True] * pcols
    nonfinite = [False] * pcols
    for p in range(pcols):
        if tile.roles[p] == ROLE_OFF:
            continue
        kind = check_kind(tile, p)
        column = [r[2][p] for r in data_rows]
        r0 = by_kind[RK_DIG0][2][p]
        r1 = by_kind[RK_DIG1][2][p]
        wchk = by_kind[RK_WCHK][2][p]
        wabs_row = by_kind[RK_WABS][2][p]
        dbe = any(r[3][p] for r in rows)
        failed = dbe
        if fp:
            r2 = by_kind[RK_DIG2][2][p]
            magrow = by_kind[RK_MAG][2][p]
            colsum = interleaved_sum(column)
            recomb = fadd(fadd(r0, r1), r2)
            if kind == 'digit':
                col_eval[p], ok = fp_check(colsum, recomb, magrow, tile.kappa, tile.nterm)
                failed |= col_eval[p] and not ok
            elif kind == 'corner':
                col_eval[p], ok = fp_check(colsum, magrow, magrow, tile.kappa, tile.nterm, True)
                failed |= col_eval[p] and not ok
            log = plan.logical[p]
            signed_eval, signed_ok = fp_check(wchk, tile.wsum[log], tile.wabs[log], tile.kappa, tile.nterm)
            abs_eval, abs_ok = fp_check(wabs_row, tile.wabs[log], tile.wabs[log], tile.kappa, tile.nterm)
            w_eval[p] = signed_eval and abs_eval
            failed |= (signed_eval and not signed_ok) or (abs_eval and not abs_ok)
            nonfinite[p] = located_nonfinite(tile, p)
        else:
            colsum = sum(column) & MASK32
            recomb = (256 * r1 + r0) & MASK32
            if kind == 'digit':
                failed |= colsum != recomb
            failed |= wchk != tile.wsum[plan.logical[p]]
            failed |= wabs_row != tile.wabs[plan.logical[p]]
            wide = sum(to_s32(v) for v in column)
            wide_fail[p] = kind == 'digit' and wide != 256 * to_s32(r1) + to_s32(r0)
        fail32[p] = failed
    for p in range(pcols):
        if nonfinite[p]:
            fail32[p] = True

    is_role = [r in (ROLE_DATA, ROLE_CSUM, ROLE_MAG) for r in tile.roles]
    is_obs = [r in (ROLE_MIR, ROLE_WIT) for r in tile.roles]
    any_role32 = any(f and r for f, r in zip(fail32, is_role))
    count = 0
    for p in range(pcols):
        if is_role[p]:
            if fail32[p] or (row_fail and not any_role32 and wide_fail[p]):
                result['role_fail'] |= 1 << p
                count += 1
            exc += (not col_eval[p]) + (not w_eval[p])
        if is_obs[p]:
            failed = fail32[p] or wide_fail[p]
            if failed:
                result['obs_fail'] |= 1 << p
            if failed or (col_eval[p] and w_eval[p]):
                result['obs_eval'] |= 1 << p
    if count > 2:
        result['cls'] = VC_UNLOC
    elif count:
        result['cls'] = VC_LOCATED
    elif row_fail:
        result['cls'] = VC_UNLOC
    elif exc:
        result['cls'] = VC_DATAEXC
    result['exc'] = min(exc, 0xFFFF)
    return result


def dump_words(tile):
    """Checksum dump in index order"""
    plan = tile.plan
    data_rows = [r for r in tile.rows if r[0] == RK_DATA]
    by_kind = {r[0]: r for r in tile.rows if r[0] != RK_DATA}
    words = [r[2][plan.csum] for r in data_rows] + [r[2][plan.mag] for r in data_rows]

    def recomb(p):
        r0 = by_kind[RK_DIG0][2][p]
        r1 = by_kind[RK_DIG1][2][p]
        if tile.fp:
            return fadd(fadd(r0, r1), by_kind[RK_DIG2][2][p])
        return (256 * r1 + r0) & MASK32

    def magrow(p):
        return by_kind[RK_MAG][2][p] if tile.fp else 0
    columns = plan.data[:tile.ncols]
    words += [recomb(p) for p in columns] + [recomb(plan.csum)]
    words += [magrow(p) for p in columns] + [magrow(plan.csum), magrow(plan.mag)]
    return words


def pack_tile(tile, tag, ident):
    fmt = 3 if tile.fp else 0
    value = tag | (ident << 1) | (fmt << 17) | (fmt << 19) | (int(tile.chken) << 21)
    value |= int(tile.dump) << 22 | tile.mrows << 24 | tile.klen << 33 | tile.ncols << 46
    return value


def pack_lanes(values, width=32):
    packed = 0
    for index, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (index * width)
    return packed


class WindowTile:
    """Depthwise or pooling tile, issued to the checker but never run on the array"""

    def __init__(self, opk, dcols):
        self.opk = opk
        self.roles = full_roles(dcols)

    def pack(self, ident):
        # CHKEN and DUMP are set so that a captured window tile would show up
        value = (ident << 1) | (3 << 17) | (3 << 19) | (1 << 21) | (1 << 22) | (8 << 24)
        return value | (32 << 33) | (8 << 46) | (self.opk << OPK_LSB)


class Writer:
    def __init__(self, dcols):
        self.dcols = dcols
        self.stim = []
        self.expect = []
        self.kappa = 0
        self.nterm = 0
        self.count = 0

    def group(self, tiles, names, gap=40):
        slots = []
        for tile in tiles:
            slot = self.count % 4
            slots.append(slot)
            roles = pack_lanes(tile.roles, 3)
            if isinstance(tile, WindowTile):
                self.stim.append('I %x %x %x' % (slot, tile.pack(self.count), roles))
                self.count += 1
                continue
            self.stim.append('I %x %x %x' % (slot, pack_tile(tile, self.count & 1, self.count), roles))
            self.stim.append('W %x %x %x %x' % (slot, int(tile.cse_nonfinite),
                                                 pack_lanes(tile.wsum), pack_lanes(tile.wabs)))
            self.count += 1
        # Keep the ends of every other checked tile PCOLS cycles apart, as the array's pass
        # rules do, because each snapshot bank is walked one column per cycle
        clock = 0
        checked_ends = []
        for tile, slot, name in zip(tiles, slots, names):
            if isinstance(tile, WindowTile):
                print('[gen] %-28s slot %d -> no rows, no verdict' % (name, slot))
                continue
            end = clock + len(tile.rows)
            if tile.chken and len(checked_ends) >= 2 and end - checked_ends[-2] < self.dcols + 3:
                wait = checked_ends[-2] + self.dcols + 3 - end
                self.stim.append('G %x' % wait)
                clock += wait
                end += wait
            clock = end
            if tile.chken:
                checked_ends.append(end)
            for number, (kind, index, values, dbe) in enumerate(tile.rows):
                tag = slot | kind << 2 | index << 5 | 1 << 15 | (0 if tile.fp else 1 << 16)
                last = int(number == len(tile.rows) - 1)
                self.stim.append('R %x %x %x %x' % (tag, pack_lanes(dbe, 1), pack_lanes(values), last))
            verdict = model_verdict(tile)
            if tile.fp and tile.chken:
                self.kappa, self.nterm = tile.kappa, tile.nterm
            self.expect.append('V %x %x %x %x %x %x %x %x %x %s' % (
                slot, verdict['cls'], verdict['role_fail'], verdict['obs_fail'], verdict['obs_eval'],
                verdict['first_row'], verdict['exc'], self.kappa, self.nterm, name.replace(' ', '_')))
            print('[gen] %-28s slot %d -> %s role_fail %x obs_fail %x first_row %x exc %d' % (
                name, slot, CLASS_NAMES[verdict['cls']], verdict['role_fail'], verdict['obs_fail'],
                verdict['first_row'], verdict['exc']))
            if tile.dump and tile.chken:
                for index, word in enumerate(dump_words(tile)):
                    self.expect.append('D %x %x %x' % (slot, index, word))
        self.stim.append('G %x' % gap)

    def save(self, stem):
        with open(stem + '.stim', 'w') as handle:
            handle.write('\n'.join(self.stim) + '\nE 0\n')
        with open(stem + '.exp', 'w') as handle:
            handle.write('\n'.join(self.expect) + '\nE 0\n')


def full_roles(dcols):
    return [ROLE_DATA] * dcols + [ROLE_CSUM, ROLE_MAG, ROLE_MIR]


def random_int(rng, m, k, n, low=-128, high=127):
    return [[rng.randint(low, high) for _ in range(k)] for _ in range(m)], \
           [[rng.randint(low, high) for _ in range(n)] for _ in range(k)]


def random_fp(rng, m, k, n, span=1.0):
    return [[bf16(rng.uniform(-span, span)) for _ in range(k)] for _ in range(m)], \
           [[bf16(rng.uniform(-span, span)) for _ in range(n)] for _ in range(k)]


def edge_wsum(tile, lane, inside):
    """Move one weight sum to just inside or just outside its bound"""
    log = tile.plan.logical[lane]
    x = tile.row(RK_WCHK)[2][lane]
    limit = exact(x) + Fraction(tile.kappa, 1 << 24) * abs(exact(tile.wabs[log])) + \
        Fraction(tile.nterm, 1 << 149)
    # Step in value order, which runs against the bit order for negative values
    order = from_fraction_near(limit)
    order = -(order & 0x7FFFFFFF) if order >> 31 else order
    while exact(from_order(order)) > limit:
        order -= 1
    while exact(from_order(order + 1)) <= limit:
        order += 1
    tile.wsum[log] = from_order(order if inside else order + 1)
    return exact(tile.wsum[log]) - exact(x)


def from_order(order):
    return 0x80000000 | -order if order < 0 else order


def from_fraction_near(value):
    return struct.unpack('>I', struct.pack('>f', float(value)))[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--dcols', type=int, default=8)
    parser.add_argument('--rows', type=int, default=8)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    dcols, rows = args.dcols, args.rows
    out = Writer(dcols)
    full = full_roles(dcols)

    # Fault-free tiles back to back
    a, b = random_int(rng, 12, 3 * rows, dcols)
    int_pass = Tile(False, a, b, full, dcols, rows)
    a, b = random_fp(rng, 10, 2 * rows + 3, dcols)
    fp_pass = Tile(True, a, b, full, dcols, rows)
    a, b = random_fp(rng, 5, rows, dcols, 100.0)
    fp_wide = Tile(True, a, b, full, dcols, rows)
    out.group([int_pass, fp_pass, fp_wide], ['int pass', 'fp pass', 'fp pass range 100'])

    # INT single fault, three faults, compensating pair
    a, b = random_int(rng, 9, 2 * rows, dcols)
    tile = Tile(False, a, b, full, dcols, rows)
    tile.row(RK_DATA, 4)[2][3] = (tile.row(RK_DATA, 4)[2][3] + 1000) & MASK32
    many = Tile(False, a, b, full, dcols, rows)
    for lane in (0, 2, 5):
        many.row(RK_DATA, 1)[2][lane] ^= 0x40
    pair = Tile(False, a, b, full, dcols, rows)
    pair.row(RK_DATA, 2)[2][2] = (pair.row(RK_DATA, 2)[2][2] + 77) & MASK32
    pair.row(RK_DATA, 5)[2][2] = (pair.row(RK_DATA, 5)[2][2] - 77) & MASK32
    out.group([tile, many, pair], ['int one fault', 'int three faults', 'int cancelling pair'])

    # Sign bits stuck at 0 that cancel modulo 2^32
    a = [[-1], [-1], [3]]
    b = [[1] + [0] * (dcols - 1)]
    stuck = Tile(False, a, b, full, dcols, rows, ncols=1)
    for index in range(3):
        stuck.row(RK_DATA, index)[2][0] &= 0x7FFFFFFF
    out.group([stuck], ['int sign bits stuck'])

    # Accumulator double-bit error, a disabled column, a failing witness
    a, b = random_int(rng, 6, rows, dcols)
    dbe = Tile(False, a, b, full, dcols, rows)
    dbe.row(RK_DATA, 3)[3][4] = 1
    dbe.row(RK_DATA, 3)[2][4] ^= 0x3
    off_roles = [ROLE_DATA] * 2 + [ROLE_OFF] + [ROLE_DATA] * (dcols - 2) + [ROLE_CSUM, ROLE_MAG]
    masked = Tile(False, a, b, off_roles, dcols, rows)
    for row in masked.rows:
        row[2][2] = rng.getrandbits(32)
        row[3][2] = 1
    wit_roles = [ROLE_DATA] * 2 + [ROLE_WIT] + [ROLE_DATA] * (dcols - 2) + [ROLE_CSUM, ROLE_MAG]
    witness = Tile(False, a, b, wit_roles, dcols, rows)
    witness.row(RK_DATA, 1)[2][2] ^= 0x100
    two_off = [ROLE_DATA, ROLE_OFF] + [ROLE_DATA] * 3 + [ROLE_OFF] + [ROLE_DATA] * (dcols - 5) + \
        [ROLE_CSUM, ROLE_MAG]
    a7, b7 = random_fp(rng, 7, rows, dcols - 1)
    narrowed = Tile(True, a7, b7, two_off, dcols, rows)
    out.group([dbe, masked, witness], ['int double-bit error', 'disabled column masked',
                                       'failing witness'])
    out.group([narrowed], ['fp narrowed map'])

    # FP data exceptions
    a, b = random_fp(rng, 6, rows, dcols)
    a[2][3] = QNAN
    nan_tile = Tile(True, a, b, full, dcols, rows)
    a, b = random_fp(rng, 6, rows, dcols)
    b[1][2] = 0x7F800000
    inf_tile = Tile(True, a, b, full, dcols, rows)
    a = [[bf16(2.0 ** 60) if k == 0 else 0 for k in range(rows)] for _ in range(4)]
    b = [[bf16((-1) ** j * 2.0 ** 66) for j in range(dcols)] if k == 0 else [0] * dcols
         for k in range(rows)]
    big = Tile(True, a, b, full, dcols, rows)
    out.group([nan_tile, inf_tile, big], ['fp nan in A', 'fp infinity in B', 'fp magnitude overflow'])

    # FP faults: infinity from a fault, inflated magnitude column, wrong data value
    a, b = random_fp(rng, 8, 2 * rows, dcols)
    inf_fault = Tile(True, a, b, full, dcols, rows)
    inf_fault.row(RK_DATA, 5)[2][1] = 0x7F800000
    corner = Tile(True, a, b, full, dcols, rows)
    for index in range(8):
        value = corner.row(RK_DATA, index)[2][dcols + 1]
        corner.row(RK_DATA, index)[2][dcols + 1] = fma(value, 0x40800000, 0)
    wrong = Tile(True, a, b, full, dcols, rows)
    wrong.row(RK_DATA, 6)[2][6] = fadd(wrong.row(RK_DATA, 6)[2][6], 0x3E800000)
    out.group([inf_fault, corner, wrong], ['fp infinity from fault', 'fp corner check',
                                           'fp wrong value'])

    # Non-finite values against the magnitudes that bound them. Weights of 2^126 in one column
    # overflow its weight check rows and the magnitude column's, while tiny A keeps the corner small.
    mag_lane = full.index(ROLE_MAG)
    a = [[bf16(2.0 ** -100 * rng.uniform(0.5, 1.0)) for _ in range(rows)] for _ in range(4)]
    b = [[bf16(2.0 ** 126) if j == 3 else bf16(rng.uniform(-1, 1)) for j in range(dcols)]
         for _ in range(rows)]
    overflow = Tile(True, a, b, full, dcols, rows)
    assert is_nonfinite(overflow.row(RK_WCHK)[2][3]) and is_nonfinite(overflow.row(RK_WCHK)[2][mag_lane])
    assert not is_nonfinite(overflow.row(RK_MAG)[2][mag_lane])
    a, b = random_fp(rng, 6, 2 * rows, dcols)
    weight_fault = Tile(True, a, b, full, dcols, rows)
    weight_fault.row(RK_WCHK)[2][2] = 0x7F800000
    big_wabs = Tile(True, a, b, full, dcols, rows)
    big_wabs.row(RK_WCHK)[2][2] = 0x7F800000
    big_wabs.row(RK_WABS)[2][2] = 0x7F000000
    big_wabs.wabs[big_wabs.plan.logical[2]] = 0x7F000000
    for tile, cls in ((overflow, VC_DATAEXC), (weight_fault, VC_LOCATED), (big_wabs, VC_DATAEXC)):
        assert model_verdict(tile)['cls'] == cls
    out.group([overflow, weight_fault, big_wabs], ['fp weight row overflow', 'fp infinity on weight row',
                                                   'fp infinity large wabs'])

    # The same fault under the encoder's non-finite flag, in the mirror, and under a large magnitude row
    a, b = random_fp(rng, 6, rows, dcols)
    flagged = Tile(True, a, b, full, dcols, rows)
    flagged.row(RK_DATA, 3)[2][1] = 0x7F800000
    flagged.cse_nonfinite = True
    mirror = Tile(True, a, b, full, dcols, rows)
    mirror.row(RK_DATA, 2)[2][full.index(ROLE_MIR)] = 0xFF800000
    big_magrow = Tile(True, a, b, full, dcols, rows)
    big_magrow.row(RK_DATA, 1)[2][4] = 0x7FC00000
    big_magrow.row(RK_MAG)[2][4] = 0x7F000000
    for tile, cls in ((flagged, VC_DATAEXC), (mirror, VC_PASS), (big_magrow, VC_DATAEXC)):
        assert model_verdict(tile)['cls'] == cls
    assert model_verdict(mirror)['obs_fail'] == 1 << full.index(ROLE_MIR)
    out.group([flagged, mirror, big_magrow], ['fp infinity with cse flag', 'fp infinity in mirror',
                                              'fp nan large magrow'])

    # Weight errors that cancel over the passes on the weight check row but not on its magnitude row
    a, b = random_int(rng, 6, 2 * rows, dcols)
    cancel_int = Tile(False, a, b, full, dcols, rows)
    cancel_int.row(RK_WABS)[2][2] = (cancel_int.row(RK_WABS)[2][2] + 32) & MASK32
    a, b = random_fp(rng, 6, 2 * rows, dcols)
    cancel_fp = Tile(True, a, b, full, dcols, rows)
    cancel_fp.row(RK_WABS)[2][2] = fadd(cancel_fp.row(RK_WABS)[2][2], 0x3F800000)
    out.group([cancel_int, cancel_fp], ['int magnitude weight error', 'fp magnitude weight error'])

    # FP threshold edges on a weight check
    a, b = random_fp(rng, 4, rows, dcols)
    inside = Tile(True, a, b, full, dcols, rows)
    margin_in = edge_wsum(inside, 5, True)
    outside = Tile(True, a, b, full, dcols, rows)
    margin_out = edge_wsum(outside, 5, False)
    print('[gen] edge difference inside %.6g, outside %.6g' % (float(margin_in), float(margin_out)))
    tiny_a = [[bf16(2.0 ** -70 * rng.uniform(-1, 1)) for _ in range(rows)] for _ in range(4)]
    tiny_b = [[bf16(2.0 ** -70 * rng.uniform(-1, 1)) for _ in range(dcols)] for _ in range(rows)]
    tiny = Tile(True, tiny_a, tiny_b, full, dcols, rows)
    out.group([inside, outside, tiny], ['fp edge inside', 'fp edge outside', 'fp subnormal range'])

    # The same edges on the magnitude column, whose bound uses the magnitude weight sum
    mag_inside = Tile(True, a, b, full, dcols, rows)
    margin_in = edge_wsum(mag_inside, mag_lane, True)
    mag_outside = Tile(True, a, b, full, dcols, rows)
    margin_out = edge_wsum(mag_outside, mag_lane, False)
    print('[gen] magnitude edge difference inside %.6g, outside %.6g' % (
        float(margin_in), float(margin_out)))
    out.group([mag_inside, mag_outside], ['fp magnitude edge inside', 'fp magnitude edge outside'])

    # Products that round away in the subnormal range, where n = b alone is too small
    a = [[from_fraction(Fraction(1, 1 << 21))] * 32 for _ in range(32)]
    b = [[from_fraction(Fraction(13, 1 << 133))] * dcols for _ in range(32)]
    vanish = Tile(True, a, b, full, dcols, rows)
    expected = model_verdict(vanish)
    new_nterm = vanish.nterm
    vanish.nterm = kappa_nterm(32, 32, rows, old_rule=True)[1]
    old = model_verdict(vanish)
    vanish.nterm = new_nterm
    print('[gen] vanishing products: n %d gives %s, n = b = %d would give %s' % (
        new_nterm, CLASS_NAMES[expected['cls']], kappa_nterm(32, 32, rows, old_rule=True)[1],
        CLASS_NAMES[old['cls']]))
    assert expected['cls'] == VC_PASS and old['cls'] == VC_UNLOC
    out.group([vanish], ['fp vanishing products'])

    # Checking off, then the dumps
    a, b = random_int(rng, 5, rows, dcols)
    off = Tile(False, a, b, full, dcols, rows, chken=False)
    off.row(RK_DATA, 2)[2][1] ^= 1
    out.group([off], ['checks off'])
    small = Tile(False, [[1, 2], [3, 4]], [[5, 6] + [0] * (dcols - 2), [7, 8] + [0] * (dcols - 2)],
                 full, dcols, rows, dump=True, ncols=2)
    words = dump_words(small)
    assert words[0:2] == [41, 93] and words[4:7] == [62, 72, 134], words
    # Leave room for the dump, which starts DCOLS + 17 cycles after the tile's last row
    dump_wait = dcols + 4
    out.group([small], ['int 2x2 dump'], gap=60 + dump_wait)
    a, b = random_fp(rng, 6, rows, dcols)
    fp_dump = Tile(True, a, b, full, dcols, rows, dump=True)
    out.group([fp_dump], ['fp dump'], gap=100 + dump_wait)

    # A narrowed map moves the data lanes, and the dump follows the logical columns
    narrowed_dump = Tile(True, a7, b7, two_off, dcols, rows, dump=True)
    out.group([narrowed_dump], ['fp narrowed dump'], gap=100 + dump_wait)

    # Window tiles take a slot each but send no rows
    a, b = random_fp(rng, 5, rows, dcols)
    before = Tile(True, a, b, full, dcols, rows)
    a, b = random_int(rng, 5, rows, dcols)
    after = Tile(False, a, b, full, dcols, rows)
    after.row(RK_DATA, 3)[2][2] ^= 0x10
    out.group([before, WindowTile(OPK_DW, dcols), WindowTile(OPK_POOL, dcols), after],
              ['fp before window tiles', 'depthwise tile', 'pooling tile', 'int after window tiles'])

    # Put an infinity from a fault in a row whose magnitude column value is just 2^127 or overflowed. Column
    # 3 weighs 2^100 at k 0, and A row 2 is 2^27 or 2^29 there, so only that row's magnitude is large.
    def row_magnitude_tile(scale):
        a, b = random_fp(rng, 6, rows, dcols)
        a[2][0] = bf16(2.0 ** scale)
        b[0][3] = bf16(2.0 ** 100)
        tile = Tile(True, a, b, full, dcols, rows)
        tile.row(RK_DATA, 2)[2][1] = 0x7F800000
        return tile

    near = row_magnitude_tile(27)
    assert (near.row(RK_DATA, 2)[2][mag_lane] >> 23) & 0xFF == 254
    over = row_magnitude_tile(29)
    assert is_nonfinite(over.row(RK_DATA, 2)[2][mag_lane])
    a, b = random_fp(rng, 6, 2 * rows, dcols)
    nan_fault = Tile(True, a, b, full, dcols, rows)
    nan_fault.row(RK_DATA, 5)[2][1] = QNAN
    for tile in (near, over):
        assert good_magnitude(tile.row(RK_MAG)[2][1])
        assert model_verdict(tile)['cls'] == VC_DATAEXC and model_verdict(tile)['role_fail'] == 0
    assert model_verdict(nan_fault)['cls'] == VC_LOCATED
    out.group([near, over, nan_fault], ['fp infinity row mag 2^127', 'fp infinity row mag inf',
                                        'fp nan from fault'])

    # Repeat it on the weight check rows. The overflowed weight check row of a 2^126 column gets an infinity
    # in another column, and a magnitude weight check row gets one beside a cse_wabs of 2^127.
    weight_over = Tile(True, overflow.a, overflow.b, full, dcols, rows)
    weight_over.row(RK_WCHK)[2][2] = 0x7F800000
    assert is_nonfinite(weight_over.row(RK_WCHK)[2][mag_lane])
    assert good_magnitude(weight_over.row(RK_MAG)[2][2])
    assert good_magnitude(weight_over.wabs[weight_over.plan.logical[2]])
    a, b = random_fp(rng, 6, 2 * rows, dcols)
    wabs_row = Tile(True, a, b, full, dcols, rows)
    wabs_row.row(RK_WABS)[2][2] = 0x7F800000
    wabs_row.wabs[wabs_row.plan.logical[2]] = 0x7F000000
    for tile in (weight_over, wabs_row):
        assert model_verdict(tile)['cls'] == VC_DATAEXC and model_verdict(tile)['role_fail'] == 0
    out.group([weight_over, wabs_row], ['fp infinity weight row mag', 'fp infinity wabs row'])
    out.save(args.out)
    print('[gen] wrote %d stimulus lines, %d expected lines' % (len(out.stim), len(out.expect)))


if __name__ == '__main__':
    sys.exit(main())
