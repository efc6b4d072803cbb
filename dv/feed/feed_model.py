"""Reference model of the feed streams, check rows and weight sums."""
import struct
from fractions import Fraction

import ml_dtypes
import numpy as np
import softfloatpy as sf

INT8, E4M3, E5M2, BF16 = 0, 1, 2, 3
RK_DATA, RK_DIG0, RK_DIG1, RK_DIG2, RK_MAG, RK_WCHK, RK_WABS = range(7)
ELEM_BYTES = {INT8: 1, E4M3: 1, E5M2: 1, BF16: 2}
DTYPES = {E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2, BF16: ml_dtypes.bfloat16}
MIN_EXP = {E4M3: -6, E5M2: -14, BF16: -126}

# Tile command fields (lsb, width)
TC = {
    'TAG': (0, 1), 'ID': (1, 16), 'FMTA': (17, 2), 'FMTB': (19, 2), 'CHKEN': (21, 1),
    'DUMP': (22, 1), 'LASTT': (23, 1), 'MROWS': (24, 9), 'KLEN': (33, 13), 'NCOLS': (46, 6),
    'ABASE': (52, 20), 'ASTR': (72, 20), 'BBASE': (92, 20), 'BBASE2': (112, 20),
    'BOFF': (132, 5), 'SBASE': (137, 20), 'ABUF': (157, 1), 'BBUF': (158, 2),
    'N0': (160, 16), 'M0': (176, 16), 'ATT': (192, 2), 'OPK': (194, 2), 'IY0': (196, 13), 'IYLO': (209, 12),
}
SIGNED_FIELDS = {'IY0'}
OPK_GEMM, OPK_CONV = 0, 1

# Window geometry record fields (lsb, width)
CC = {
    'OPK': (0, 2), 'AVG': (2, 1), 'H': (3, 12), 'W': (15, 12), 'OW': (27, 9), 'KH': (36, 3), 'KW': (39, 3),
    'SH': (42, 3), 'SW': (45, 3), 'DH': (48, 3), 'DW': (51, 3), 'PL': (54, 3), 'CG': (57, 7), 'CLAST': (64, 6),
}


def pack_fields(table, fields):
    word = 0
    for name, value in fields.items():
        if name not in table:
            continue
        lsb, width = table[name]
        if name in SIGNED_FIELDS and value < 0:
            value += 1 << width
        assert 0 <= value < (1 << width), (name, value)
        word |= value << lsb
    return word


def pack_tile(fields):
    return pack_fields(TC, fields)


def pack_ccfg(geometry):
    return pack_fields(CC, geometry) if geometry else 0


# ---------------------------------------------------------------------------
# FP32 helpers on bit patterns

def f32(bits):
    return sf.Float32.from_bytes(struct.pack('>I', bits))


def bits(value):
    return struct.unpack('>I', value.to_bytes())[0]


def add(a, b, up=False):
    sf.set_rounding_mode(sf.RoundingMode.MAX if up else sf.RoundingMode.NEAR_EVEN)
    result = bits(sf.f32_add(f32(a), f32(b)))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    if (result & 0x7F800000) == 0x7F800000 and (result & 0x7FFFFF):
        result = 0x7FC00000
    return result


def interleaved(values, up=False):
    """Sum (index, fp32 bits) terms into four partial sums, combined as (S0+S1)+(S2+S3)."""
    partial = [0, 0, 0, 0]
    for index, value in values:
        partial[index % 4] = add(partial[index % 4], value, up)
    return add(add(partial[0], partial[1], up), add(partial[2], partial[3], up), up)


def fp32_of_float(value):
    return struct.unpack('>I', struct.pack('>f', value))[0]


def fp32_fraction(word):
    exponent = (word >> 23) & 0xFF
    mantissa = word & 0x7FFFFF
    if exponent == 0:
        return mantissa, -149
    return mantissa | 0x800000, exponent - 150


def abs32(word):
    return word & 0x7FFFFFFF


def is_special32(word):
    return (word & 0x7F800000) == 0x7F800000


# ---------------------------------------------------------------------------
# Elements

class Element:
    """Decoded storage element: kind is 'int', 'nan', 'inf' or 'fin'."""

    def __init__(self, fmt, raw):
        self.fmt = fmt
        self.raw = raw
        if fmt == INT8:
            self.kind = 'int'
            self.int = raw - 256 if raw & 0x80 else raw
            return
        dtype = DTYPES[fmt]
        width = np.uint16 if fmt == BF16 else np.uint8
        value = float(np.array([raw], dtype=width).view(dtype)[0])
        self.value = value
        if np.isnan(value):
            self.kind = 'nan'
        elif np.isinf(value):
            self.kind = 'inf'
        else:
            self.kind = 'fin'
        self.negative = bool(np.signbit(value))

    def fp32(self):
        if self.kind == 'nan':
            return 0x7FC00000
        return fp32_of_float(self.value)

    def nonfinite(self):
        return self.kind in ('nan', 'inf')


def narrow_expect(element, skip):
    """Expected narrow operand as a comparable tuple."""
    if skip:
        return ('skip',)
    if element.kind == 'int':
        return ('int', element.raw)
    if element.kind == 'nan':
        return ('nan',)
    if element.kind == 'inf':
        return ('inf', element.negative)
    magnitude = abs(Fraction(element.value))
    if magnitude == 0:
        return ('fin', element.negative, 0, MIN_EXP[element.fmt] - 7 + 160)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, MIN_EXP[element.fmt])
    scale = exponent - 7
    significand = magnitude / Fraction(2) ** scale
    assert significand.denominator == 1 and significand < 256
    return ('fin', element.negative, int(significand), scale + 160)


def narrow_decode(word, int_mode):
    if (word >> 20) & 1:
        return ('skip',)
    if int_mode:
        if word >> 8:
            return ('bad', hex(word))
        return ('int', word & 0xFF)
    if (word >> 19) & 1:
        return ('nan',)
    if (word >> 18) & 1:
        return ('inf', bool((word >> 17) & 1))
    return ('fin', bool((word >> 17) & 1), word & 0xFF, (word >> 8) & 0x1FF)


def narrow_value(decoded):
    """Exact value of a finite narrow operand tuple."""
    _, negative, significand, exponent = decoded
    value = Fraction(significand) * Fraction(2) ** (exponent - 160)
    return -value if negative else value


def wide_expect(word32, skip, int_mode, int_value=0):
    if skip:
        return ('skip',)
    if int_mode:
        return ('int', int_value & 0xFFFFFF)
    if is_special32(word32):
        return ('nan',) if word32 & 0x7FFFFF else ('inf', bool(word32 >> 31))
    mantissa, scale = fp32_fraction(word32)
    return ('fin', bool(word32 >> 31), mantissa, scale + 176)


def wide_decode(word, int_mode):
    if (word >> 36) & 1:
        return ('skip',)
    if int_mode:
        if word >> 24:
            return ('bad', hex(word))
        return ('int', word & 0xFFFFFF)
    if (word >> 35) & 1:
        return ('nan',)
    if (word >> 34) & 1:
        return ('inf', bool((word >> 33) & 1))
    return ('fin', bool((word >> 33) & 1), word & 0xFFFFFF, (word >> 24) & 0x1FF)


# ---------------------------------------------------------------------------
# Check row digits

def truncate8(magnitude):
    if magnitude.bit_length() <= 8:
        return magnitude
    shift = magnitude.bit_length() - 8
    return (magnitude >> shift) << shift


def round_up8(magnitude):
    if magnitude.bit_length() <= 8:
        return magnitude
    shift = magnitude.bit_length() - 8
    kept = magnitude >> shift
    if magnitude & ((1 << shift) - 1):
        kept += 1
    return kept << shift


def fp_digits(column_sum):
    """Three exact digits of an FP32 column sum, as values."""
    if is_special32(column_sum):
        return None
    mantissa, scale = fp32_fraction(column_sum)
    sign = -1 if column_sum >> 31 else 1
    digit0 = truncate8(mantissa)
    digit1 = truncate8(mantissa - digit0)
    digit2 = mantissa - digit0 - digit1
    assert digit2 < 256
    unit = Fraction(2) ** scale
    return [sign * digit * unit for digit in (digit0, digit1, digit2)]


def fp_magnitude(magnitude_sum):
    if is_special32(magnitude_sum):
        return None
    mantissa, scale = fp32_fraction(magnitude_sum)
    return round_up8(mantissa) * Fraction(2) ** scale


# ---------------------------------------------------------------------------
# Streams

class Tile:
    """One issued tile. geometry is None for GEMM, else the convolution of doc/conv.rst with keys
    H, W, C, OW, KH, KW, SH, SW, DH, DW, PL and CG."""

    def __init__(self, slot, fields, sel, mem, rows, dcols, geometry=None):
        self.slot = slot
        self.f = fields
        self.sel = sel
        self.mem = mem
        self.rows = rows
        self.dcols = dcols
        self.geometry = geometry

    def element(self, fmt, address):
        if ELEM_BYTES[fmt] == 2:
            return Element(fmt, self.mem[address] | (self.mem[address + 1] << 8))
        return Element(fmt, self.mem[address])

    def k_valid(self, k):
        """Whether reduction index k is a real term: below K, and for a convolution a channel below C."""
        if k >= self.f['KLEN']:
            return False
        g = self.geometry
        if g is None:
            return True
        group = (k // 32) % g['CG']
        return group * 32 + k % 32 < g['C']

    def a_address(self, m, k):
        """Byte address of A element (m, k), or None when it lies in the padding."""
        f = self.f
        size = ELEM_BYTES[f['FMTA']]
        g = self.geometry
        if g is None:
            return f['ABASE'] + (k // 32) * f['ASTR'] + m * 32 * size + (k % 32) * size
        slice_index = k // 32
        group = slice_index % g['CG']
        tap = slice_index // g['CG']
        kh, kw = tap // g['KW'], tap % g['KW']
        oy, ox = m // g['OW'], m % g['OW']
        iy = f['IY0'] + oy * g['SH'] + kh * g['DH']
        ix = ox * g['SW'] - g['PL'] + kw * g['DW']
        if not (0 <= iy < g['H'] and 0 <= ix < g['W']):
            return None
        assert iy >= f['IYLO']
        return f['ABASE'] + group * f['ASTR'] + ((iy - f['IYLO']) * g['W'] + ix) * 32 * size + (k % 32) * size

    def a_element(self, m, k):
        """A element of row m and index k, or None when it is masked."""
        if not self.k_valid(k):
            return None
        address = self.a_address(m, k)
        if address is None:
            return None
        return self.element(self.f['FMTA'], address)

    def b_element(self, k, j):
        f = self.f
        size = ELEM_BYTES[f['FMTB']]
        column = (f['N0'] % 32) + j
        base = f['BBASE'] if column < 32 else f['BBASE2']
        return self.element(f['FMTB'], base + k * 32 * size + (column % 32) * size)

    def passes(self):
        return (self.f['KLEN'] + self.rows - 1) // self.rows


def expected_streams(tiles, rows, dcols):
    """Return expected weight loads, rows and per-tile sums, in order."""
    wld, row_list, wsums = [], [], []
    global_pass = 0
    for tile in tiles:
        f = tile.f
        int_mode = f['FMTA'] == INT8
        mrows, ncols = f['MROWS'], f['NCOLS']
        column_terms = [[] for _ in range(dcols + 2)]
        column_abs = [[] for _ in range(dcols + 2)]
        int_sums = [0] * (dcols + 2)
        int_abs = [0] * (dcols + 2)
        nonfinite = False
        passes = tile.passes()
        for pass_index in range(passes):
            buf = global_pass % 2
            global_pass += 1
            first, last = pass_index == 0, pass_index == passes - 1
            # Weight rows
            for i in range(rows):
                k = pass_index * rows + i
                narrow, terms, abs_terms, isum, imag = [], [], [], 0, 0
                for j in range(dcols):
                    skip = j >= ncols or not tile.k_valid(k)
                    element = None if skip else tile.b_element(k, j)
                    narrow.append(narrow_expect(element, skip) if element else ('skip',))
                    if skip:
                        continue
                    nonfinite |= element.kind in ('nan', 'inf')
                    if int_mode:
                        isum += element.int
                        imag += abs(element.int)
                        int_sums[j] += element.int
                        int_abs[j] += abs(element.int)
                    else:
                        terms.append((j, element.fp32()))
                        abs_terms.append((j, abs32(element.fp32())))
                        column_terms[j].append((k, element.fp32()))
                        column_abs[j].append((k, abs32(element.fp32())))
                row_skip = not tile.k_valid(k)
                if int_mode:
                    r_word, m_word = 0, 0
                    if not row_skip:
                        int_sums[dcols] += isum
                        int_abs[dcols] += abs(isum)
                        int_sums[dcols + 1] += imag
                        int_abs[dcols + 1] += imag
                else:
                    r_word = interleaved(terms)
                    m_word = interleaved(abs_terms, up=True)
                    if not row_skip:
                        column_terms[dcols].append((k, r_word))
                        column_abs[dcols].append((k, abs32(r_word)))
                        column_terms[dcols + 1].append((k, m_word))
                        column_abs[dcols + 1].append((k, abs32(m_word)))
                wide = [wide_expect(r_word, row_skip, int_mode, isum), wide_expect(m_word, row_skip, int_mode, imag)]
                wld.append(dict(k=i, buf=buf, int=int(int_mode), narrow=narrow, wide=wide, sel=tile.sel,
                                where=f"slot {tile.slot} pass {pass_index} row {i}"))
            # Data rows
            lane_terms = [[] for _ in range(rows)]
            lane_abs = [[] for _ in range(rows)]
            lane_int = [0] * rows
            valid = [False] * rows
            for m in range(mrows):
                lanes = []
                for i in range(rows):
                    k = pass_index * rows + i
                    element = tile.a_element(m, k)
                    if element is None:
                        lanes.append(('skip',))
                        continue
                    valid[i] = True
                    lanes.append(narrow_expect(element, False))
                    nonfinite |= element.nonfinite()
                    if int_mode:
                        lane_int[i] += element.int
                    else:
                        lane_terms[i].append((m, element.fp32()))
                        lane_abs[i].append((m, abs32(element.fp32())))
                row_list.append(dict(slot=tile.slot, kind=RK_DATA, row=m, first=first, last=last, intm=int_mode,
                                     buf=buf, magrow=False, lanes=lanes, values=None))
            # Check rows
            # A check row lane is skipped when no data row of the pass has a term in it, and a weight
            # check lane only when it has no weight
            weighted = [tile.k_valid(pass_index * rows + i) for i in range(rows)]
            if f['CHKEN']:
                if int_mode:
                    low = [(s & 0xFF) - 256 if s & 0x80 else s & 0xFF for s in lane_int]
                    high = [(s - lo) // 256 for s, lo in zip(lane_int, low)]
                    assert all(-128 <= h < 128 for h in high)
                    kinds = [(RK_DIG0, [('int', lo & 0xFF) for lo in low]), (RK_DIG1, [('int', h & 0xFF) for h in high]),
                             (RK_WCHK, [('int', 1)] * rows), (RK_WABS, [('int', 1)] * rows)]
                    for index, (kind, lanes) in enumerate(kinds):
                        present = weighted if kind in (RK_WCHK, RK_WABS) else valid
                        lanes = [lane if present[i] else ('skip',) for i, lane in enumerate(lanes)]
                        row_list.append(dict(slot=tile.slot, kind=kind, row=mrows + index, first=first, last=last,
                                             intm=True, buf=buf, magrow=kind == RK_WABS, lanes=lanes, values=None))
                else:
                    sums = [interleaved(lane_terms[i]) for i in range(rows)]
                    mags = [interleaved(lane_abs[i], up=True) for i in range(rows)]
                    digits = [fp_digits(s) for s in sums]
                    magnitudes = [fp_magnitude(x) for x in mags]
                    rows_out = []
                    # A nonfinite sum travels in digit 0 and leaves the other digits zero
                    for d in range(3):
                        rows_out.append((RK_DIG0 + d, [('val', digits[i][d]) if digits[i] is not None
                                                       else (('special',) if d == 0 else ('val', Fraction(0)))
                                                       for i in range(rows)]))
                    rows_out.append((RK_MAG, [('val', magnitudes[i]) if magnitudes[i] is not None else ('special',)
                                              for i in range(rows)]))
                    rows_out.append((RK_WCHK, [('val', Fraction(1))] * rows))
                    rows_out.append((RK_WABS, [('val', Fraction(1))] * rows))
                    for index, (kind, lanes) in enumerate(rows_out):
                        present = weighted if kind in (RK_WCHK, RK_WABS) else valid
                        lanes = [lane if present[i] else ('skip',) for i, lane in enumerate(lanes)]
                        row_list.append(dict(slot=tile.slot, kind=kind, row=mrows + index, first=first, last=last,
                                             intm=False, buf=buf, magrow=kind in (RK_MAG, RK_WABS), lanes=lanes, values=True))
        # Per-tile weight sums
        if int_mode:
            wsum = [s & 0xFFFFFFFF for s in int_sums]
            wabs = [s & 0xFFFFFFFF for s in int_abs]
        else:
            wsum = [interleaved(column_terms[j]) for j in range(dcols + 2)]
            wabs = [interleaved(column_abs[j], up=True) for j in range(dcols + 2)]
        wsums.append(dict(slot=tile.slot, nonfinite=nonfinite, wsum=wsum, wabs=wabs))
    return wld, row_list, wsums
