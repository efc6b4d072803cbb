#!/usr/bin/env python3
"""Accumulator test passes and the rows expected from them"""
import argparse
import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'chk'))
from mld_chk_ref import fadd  # noqa: E402

MASK32 = 0xFFFFFFFF
RK_DATA = 0
CHECK_KINDS = [1, 2, 3, 4, 5]


def random_value(rng, fp):
    if not fp:
        return rng.getrandbits(32)
    choice = rng.random()
    if choice < 0.02:
        return rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00000001])
    value = rng.uniform(-4.0, 4.0) * 2.0 ** rng.randint(-20, 20)
    return struct.unpack('>I', struct.pack('>f', value))[0]


class Writer:
    def __init__(self, pcols, dcols):
        self.pcols = pcols
        self.dcols = dcols
        self.stim = []
        self.fin = []
        self.out = []
        self.corrections = 0
        self.job_corrections = [0, 0]
        self.issues = 0
        self.job_map = {}
        self.lane_map = {}
        self.rows_sent = 0

    def pack(self, values, width=32):
        packed = 0
        for index, value in enumerate(values):
            packed |= (value & ((1 << width) - 1)) << (index * width)
        return packed

    def issue(self, slot, rng):
        lanes = [rng.randint(0, 2) for _ in range(self.dcols)]
        self.lane_map[slot] = lanes

        # Give the slot's tile a job tag that changes every third issue, so each slot sees both tags
        self.job_map[slot] = (self.issues // 3) % 2
        self.issues += 1
        self.stim.append('L %x %x %x' % (slot, self.pack(lanes, 2), self.job_map[slot]))

    def gap(self, cycles):
        if cycles:
            self.stim.append('G %x' % cycles)

    def tile(self, rng, slot, fp, mrows, checks, passes, gaps, inject=None):
        """Send every pass of one tile, return the rows it leaves"""
        rows = mrows + checks
        kinds = [RK_DATA] * mrows + CHECK_KINDS[:checks]
        state = [None] * rows
        dbe = [[0] * self.pcols for _ in range(rows)]
        for number in range(passes):
            first = number == 0
            last = number == passes - 1
            if inject and number == inject['pass']:
                self.gap(12)
                row = inject['row']
                self.stim.append('X %x %x %x %x' % (row & 1, row >> 1, inject['lane'], inject['mask']))
                if bin(inject['mask']).count('1') == 1:
                    self.corrections += 1
                    self.job_corrections[self.job_map[slot]] += 1
                else:
                    dbe[row][inject['lane']] = 1
                self.gap(2)
            for row in range(rows):
                values = [random_value(rng, fp) for _ in range(self.pcols)]
                tag = slot | kinds[row] << 2 | row << 5 | int(first) << 14 | int(last) << 15 | \
                    (0 if fp else 1 << 16)
                self.stim.append('R %x %x' % (tag, self.pack(values)))
                self.rows_sent += 1
                if first:
                    state[row] = values
                else:
                    add = (lambda x, y: fadd(x, y)) if fp else (lambda x, y: (x + y) & MASK32)
                    state[row] = [add(old, new) for old, new in zip(state[row], values)]
                if last:
                    self.fin.append('F %x %x %x' % (tag, self.pack(dbe[row], 1), self.pack(state[row])))
                    if kinds[row] == RK_DATA:
                        lanes = self.lane_map[slot]
                        remapped = [state[row][j + lanes[j]] for j in range(self.dcols)]
                        mask = [dbe[row][j + lanes[j]] for j in range(self.dcols)]
                        self.out.append('O %x %x %x' % (tag, self.pack(mask, 1), self.pack(remapped)))
                if gaps and rng.random() < gaps:
                    self.gap(rng.randint(1, 3))
            if rows % 2:
                self.gap(1)
            if gaps and rng.random() < 0.5:
                self.gap(rng.randint(0, 5))

    def save(self, stem):
        with open(stem + '.stim', 'w') as handle:
            handle.write('\n'.join(self.stim) + '\nE 0\n')
        with open(stem + '.exp', 'w') as handle:
            handle.write('\n'.join(self.fin + self.out) + '\nC %x\nJ %x %x\nE 0\n' %
                         (self.corrections, self.job_corrections[0], self.job_corrections[1]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--dcols', type=int, default=8)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    pcols = args.dcols + 3
    out = Writer(pcols, args.dcols)
    slot = 0

    def next_slot():
        nonlocal slot
        slot = (slot + 1) % 4
        out.issue(slot, rng)
        return slot

    # Short passes, so rows come back two cycles apart and need forwarding
    for mrows, checks in ((1, 0), (2, 0), (1, 3), (3, 0), (1, 5)):
        for fp in (False, True):
            out.tile(rng, next_slot(), fp, mrows, checks, 6, 0)
    print('[gen] short passes: %d rows' % out.rows_sent)

    # Random tiles with gaps inside and between passes
    for _ in range(40):
        fp = rng.random() < 0.5
        out.tile(rng, next_slot(), fp, rng.randint(1, 24), rng.choice([0, 3 if not fp else 5]),
                 rng.randint(1, 5), 0.15)
    print('[gen] random tiles: %d rows' % out.rows_sent)

    # Single and double bit errors in stored words
    out.tile(rng, next_slot(), False, 10, 3, 3, 0, {'pass': 1, 'row': 4, 'lane': 2, 'mask': 1 << 7})
    out.tile(rng, next_slot(), True, 10, 5, 3, 0, {'pass': 2, 'row': 7, 'lane': 5, 'mask': 1 << 35})
    out.tile(rng, next_slot(), True, 10, 5, 4, 0, {'pass': 1, 'row': 3, 'lane': 1, 'mask': 0x5})
    out.tile(rng, next_slot(), False, 6, 3, 2, 0, {'pass': 1, 'row': 8, 'lane': pcols - 1, 'mask': 0x3 << 30})
    print('[gen] ECC injections: %d corrections expected' % out.corrections)

    # Many middle passes at the full row count
    out.tile(rng, next_slot(), False, 255, 3, 24, 0.02)
    print('[gen] long tile done: %d rows in total' % out.rows_sent)
    out.save(args.out)


if __name__ == '__main__':
    sys.exit(main())
