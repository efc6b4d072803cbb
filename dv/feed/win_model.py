"""Reference model of the window stream from mld_feed to mld_vpu."""
import struct
from fractions import Fraction

import ml_dtypes
import numpy as np
import softfloatpy as sf

INT8, E4M3, E5M2, BF16 = 0, 1, 2, 3
ELEM_BYTES = {INT8: 1, E4M3: 1, E5M2: 1, BF16: 2}
DTYPES = {E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2, BF16: ml_dtypes.bfloat16}
OPK_GEMM, OPK_CONV, OPK_DW, OPK_POOL = range(4)
WK_DATA, WK_WSUM, WK_WABS, WK_ONES = range(4)
KIND_NAMES = ('data', 'wsum', 'wabs', 'ones')
WOP_W = 37


def decode_element(fmt, raw):
    """Value of one storage element: ('int', n), ('nan',), ('inf', sign) or ('fin', sign, Fraction)."""
    if fmt == INT8:
        return ('int', raw - 256 if raw & 0x80 else raw)
    width = np.uint16 if fmt == BF16 else np.uint8
    value = float(np.array([raw], dtype=width).view(DTYPES[fmt])[0])
    if np.isnan(value):
        return ('nan',)
    sign = int(np.signbit(value))
    if np.isinf(value):
        return ('inf', sign)
    return ('fin', sign, abs(Fraction(value)))


def to_f32(value):
    """FP32 bits of an element value, which every input format fits exactly."""
    if value[0] == 'int':
        return struct.unpack('>I', struct.pack('>f', float(value[1])))[0]
    if value[0] == 'nan':
        return 0x7FC00000
    if value[0] == 'inf':
        return 0xFF800000 if value[1] else 0x7F800000
    word = struct.unpack('>I', struct.pack('>f', float(value[2])))[0]
    assert Fraction(struct.unpack('>f', struct.pack('>I', word))[0]) == value[2]
    return word | (value[1] << 31)


def f32_add(a, b, up):
    sf.set_rounding_mode(sf.RoundingMode.MAX if up else sf.RoundingMode.NEAR_EVEN)
    result = sf.f32_add(sf.Float32.from_bytes(struct.pack('>I', a)), sf.Float32.from_bytes(struct.pack('>I', b)))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return struct.unpack('>I', result.to_bytes())[0]


def f32_value(word):
    exponent = (word >> 23) & 0xFF
    mantissa = word & 0x7FFFFF
    sign = word >> 31
    if exponent == 0xFF:
        return ('nan',) if mantissa else ('inf', sign)
    if exponent == 0:
        return ('fin', sign, Fraction(mantissa, 1 << 149))
    return ('fin', sign, Fraction(mantissa | 0x800000) * Fraction(2) ** (exponent - 150))


def interleaved(terms, up):
    """Sum (ox, fp32) terms in four partial sums by ox mod 4, combined as (S0+S1)+(S2+S3)."""
    partial = [0, 0, 0, 0]
    for ox, word in terms:
        partial[ox % 4] = f32_add(partial[ox % 4], word, up)
    return f32_add(f32_add(partial[0], partial[1], up), f32_add(partial[2], partial[3], up), up)


def decode_wide(word, int_mode):
    """Value of a wide operand from the stream."""
    if (word >> 36) & 1:
        return ('skip',)
    sig = word & 0xFFFFFF
    if int_mode:
        return ('int', sig - (1 << 24) if sig & 0x800000 else sig)
    if (word >> 35) & 1:
        return ('nan',)
    sign = (word >> 33) & 1
    if (word >> 34) & 1:
        return ('inf', sign)
    exponent = (word >> 24) & 0x1FF
    return ('fin', sign, Fraction(sig) * Fraction(2) ** (exponent - 176))


class WindowTile:
    """One window tile: geometry, band placement and the elements it reads."""

    def __init__(self, slot, tag, fmt, opk, chken, geom, oy0, rows, n0, ncols, abase, abuf, mem):
        self.slot, self.tag, self.fmt, self.opk, self.chken = slot, tag, fmt, opk, chken
        self.g = geom
        self.oy0, self.rows, self.n0, self.ncols = oy0, rows, n0, ncols
        self.abase, self.abuf, self.mem = abase, abuf, mem
        g = geom
        self.ow = (g['W'] + g['PL'] + g['PR'] - g['DW'] * (g['KW'] - 1) - 1) // g['SW'] + 1
        self.oh = (g['H'] + g['PT'] + g['PB'] - g['DH'] * (g['KH'] - 1) - 1) // g['SH'] + 1
        assert oy0 + rows <= self.oh
        self.iy0 = oy0 * g['SH'] - g['PT']
        self.iylo = max(0, self.iy0)
        self.iyhi = min(g['H'] - 1, self.iy0 + (rows - 1) * g['SH'] + (g['KH'] - 1) * g['DH'])
        self.cg = (g['C'] + 31) // 32
        self.clast = g['C'] - 32 * (self.cg - 1)
        self.esize = ELEM_BYTES[fmt]

    def band_bytes(self):
        return (self.iyhi - self.iylo + 1) * self.g['W'] * 32 * self.esize

    def channel(self, lane):
        return self.n0 + lane

    def lane_valid(self, lane):
        return lane < self.ncols and self.channel(lane) < self.g['C']

    def element(self, iy, ix, lane):
        address = self.abase + ((iy - self.iylo) * self.g['W'] + ix) * 32 * self.esize
        address += (self.channel(lane) % 32) * self.esize
        raw = int.from_bytes(self.mem[address:address + self.esize], 'little')
        return decode_element(self.fmt, raw)

    def taps(self):
        g = self.g
        return [(kh, kw) for kh in range(g['KH']) for kw in range(g['KW'])]

    def position(self, oy, ox, kh, kw):
        g = self.g
        iy = oy * g['SH'] - g['PT'] + kh * g['DH']
        ix = ox * g['SW'] - g['PL'] + kw * g['DW']
        inside = 0 <= iy < g['H'] and 0 <= ix < g['W']
        return iy, ix, inside


def expected_beats(tile, dcols):
    """Every beat of the tile in stream order: (kind, tap, plast, rlast, tlast, lanes)."""
    beats = []
    int_mode = tile.fmt == INT8
    taps = tile.taps()
    checks = tile.opk == OPK_DW and tile.chken
    for row in range(tile.rows):
        oy = tile.oy0 + row
        pixels = []
        sums = {}
        for ox in range(tile.ow):
            lanes_of_taps = []
            for t, (kh, kw) in enumerate(taps):
                iy, ix, inside = tile.position(oy, ox, kh, kw)
                lanes = []
                for lane in range(dcols):
                    if not (inside and tile.lane_valid(lane)):
                        lanes.append(('skip',))
                        continue
                    value = tile.element(iy, ix, lane)
                    lanes.append(value)
                    sums.setdefault((lane, t), []).append((ox, value))
                lanes_of_taps.append(lanes)
            pixels.append((WK_DATA, lanes_of_taps))
        if checks:
            for kind in ([WK_WSUM] if int_mode else [WK_WSUM, WK_WABS]) + [WK_ONES]:
                lanes_of_taps = []
                for t in range(len(taps)):
                    lanes = []
                    for lane in range(dcols):
                        if not tile.lane_valid(lane):
                            lanes.append(('skip',))
                        elif kind == WK_ONES:
                            lanes.append(('int', 1) if int_mode else ('fin', 0, Fraction(1)))
                        elif int_mode:
                            lanes.append(('int', sum(v[1] for _, v in sums.get((lane, t), []))))
                        else:
                            terms = [(ox, to_f32(v)) for ox, v in sums.get((lane, t), [])]
                            if kind == WK_WABS:
                                terms = [(ox, word & 0x7FFFFFFF) for ox, word in terms]
                            lanes.append(f32_value(interleaved(terms, kind == WK_WABS)))
                    lanes_of_taps.append(lanes)
                pixels.append((kind, lanes_of_taps))
        for index, (kind, lanes_of_taps) in enumerate(pixels):
            for t, lanes in enumerate(lanes_of_taps):
                plast = t == len(taps) - 1
                rlast = plast and index == len(pixels) - 1
                tlast = rlast and row == tile.rows - 1
                beats.append((kind, t, int(plast), int(rlast), int(tlast), lanes))
    return beats


def same_value(got, expect):
    """Exact comparison of two lane values, with the sign of zero and any NaN alike."""
    if expect[0] in ('skip', 'nan'):
        return got[0] == expect[0]
    return got == expect
