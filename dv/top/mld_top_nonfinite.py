#!/usr/bin/env python3
"""Tiles of top_nonfinite_data and top_nonfinite_fault on the reference model"""
import sys

import ml_dtypes
import numpy as np

sys.path.insert(0, "dv/model")
from mld_model_py import FMT_BF16, VC_DATAEXC, VC_LOCATED, VC_NAMES, VC_PASS, VRD_ROLE_FAIL_HI, VRD_ROLE_FAIL_LO, \
    VRD_ROW_FAIL, Model  # noqa: E402

# Keep the tiles equal to those of mld_top_rcase_nonfinite.svh. Weights that the testbench draws at random
# are drawn here in the same range.
ROWS, DCOLS = 8, 8
DEPTH, WIDTH = 8, 8
COLUMN = 3
BIT = 30
CONDITIONS = ("row magnitude", "column magnitude row", "cse_wabs")
ROW_KINDS = ["digit 0", "digit 1", "digit 2", "magnitude", "weight check", "magnitude weight check"]


def random_weights(seed):
    rng = np.random.default_rng(seed)
    return rng.uniform(-1.0, 1.0, (DEPTH, WIDTH)).astype(ml_dtypes.bfloat16).astype(np.float32)


def stuck_rows():
    a = np.array([[value] * DEPTH for value in (1024, 2, 2**-6, 0.5, 0.5, 0, 0.5, 0.5)], dtype=np.float32)
    a[5, 0] = 2.0**-8
    return a


def row_magnitude_tile(seed, big):
    a, b = stuck_rows(), random_weights(seed)
    b[:, COLUMN] = 256
    if big:
        a[5, 1] = 2.0**27
        b[1, COLUMN] = 0
        b[1, 6] = 2.0**100
    return a, b


def column_magnitude_tile(seed):
    a, b = stuck_rows(), random_weights(seed)
    b[:, COLUMN] = 2.0**114
    a[5, 0] = 2.0**-114
    return a, b


def weight_magnitude_tile(seed):
    a = np.zeros((3, DEPTH), dtype=np.float32)
    b = np.zeros((DEPTH, WIDTH), dtype=np.float32)
    for k in range(DEPTH):
        a[:, k] = [2.0**(-4 - k % 2), 2.0**(-13 - k % 2), 2.0**(-22 - k % 2)]
    big = [255 * 2.0**102, 255 * 2.0**110, 255 * 2.0**118]
    b[:, COLUMN] = [big[0], -big[0], big[1], -big[1], big[2], -big[2], 1.0, 0.0]
    return a, b


def magnitude_column_tile(seed):
    a = np.zeros((8, DEPTH), dtype=np.float32)
    b = np.zeros((DEPTH, WIDTH), dtype=np.float32)
    a[0, 0] = 2.0**64
    b[0, :] = [2.0**61] * 4 + [-2.0**61] * 4
    return a, b


def magnitude_row_overflow_tile(seed):
    a = np.zeros((8, DEPTH), dtype=np.float32)
    a[:, 0] = [2.0**64, -2.0**64] * 4
    b = random_weights(seed)
    b[0, COLUMN] = 2.0**62
    return a, b


def infinite_weight_tile(seed):
    a, b = column_magnitude_tile(seed)
    b[2, COLUMN] = np.inf
    return a, b


def codes(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def as_float(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def good(bits):
    return (int(bits) >> 23 & 0xFF) < 254


class Tile:
    def __init__(self, model, a, b, stuck):
        model.lib.mld_model_set_stuck(COLUMN if stuck else -1, BIT, 1, 0xFF)
        self.cls, _, self.fin, self.cse, verdict = model.tile(codes(a), codes(b), FMT_BF16, FMT_BF16, rows=ROWS,
                                                              dcols=DCOLS)
        model.lib.mld_model_set_stuck(-1, 0, 0, 0)
        self.role_fail = int(verdict[VRD_ROLE_FAIL_LO]) | int(verdict[VRD_ROLE_FAIL_HI]) << 32
        self.row_fail = int(verdict[VRD_ROW_FAIL])
        self.m = a.shape[0]
        self.nonfinite_operand = int(self.cse[2 * (DCOLS + 2)])

    def row_name(self, row):
        return "row %d" % row if row < self.m else ROW_KINDS[row - self.m] + " row"

    # Magnitudes that the rule reads for one value, with the checksum and magnitude columns at DCOLS and DCOLS + 1
    def conditions(self, row, column):
        logical = min(column, DCOLS + 1)
        weight_row = row >= self.m + 4
        held = []
        if not good(self.fin[row, DCOLS + 1]):
            held.append("row magnitude")
        if not good(self.fin[self.m + 3, column]):
            held.append("column magnitude row")
        if weight_row and not good(self.cse[DCOLS + 2 + logical]):
            held.append("cse_wabs")
        return held

    def nonfinite(self):
        rows, columns = np.nonzero(~np.isfinite(as_float(self.fin)))
        return list(zip(rows.tolist(), columns.tolist()))


def fault_case(model, name, tile, condition):
    errors = []
    a, b = tile
    clean, stuck = Tile(model, a, b, False), Tile(model, a, b, True)
    changed = list(zip(*[x.tolist() for x in np.nonzero(clean.fin != stuck.fin)]))
    print("[tile] %s: fault-free class %s, stuck class %s, role columns 0x%x, changed %s" %
          (name, VC_NAMES[clean.cls], VC_NAMES[stuck.cls], stuck.role_fail,
           ", ".join("%s of column %d" % (stuck.row_name(r), c) for r, c in changed)))
    if clean.cls != VC_PASS or clean.nonfinite():
        errors.append("%s: the fault-free tile ends %s" % (name, VC_NAMES[clean.cls]))
    if len(changed) != 1 or changed[0][1] != COLUMN or np.isfinite(as_float(stuck.fin[changed[0]])):
        errors.append("%s: the stuck bit changes %s, not one value of column %d to infinity" % (name, changed, COLUMN))
        return errors
    row = changed[0][0]
    held = stuck.conditions(row, COLUMN)
    print("[tile] %s: %s of column %d held back by %s, row magnitude %08x, column magnitude row %08x" %
          (name, stuck.row_name(row), COLUMN, held or "nothing", stuck.fin[row, DCOLS + 1],
           stuck.fin[stuck.m + 3, COLUMN]))

    # Expect exactly the named condition to hold the infinity back, or none for the located tile
    want_class = VC_DATAEXC if condition else VC_LOCATED
    if held != ([condition] if condition else []) or stuck.nonfinite_operand:
        errors.append("%s: held back by %s, not by %s" % (name, held, condition or "nothing"))
    if stuck.cls != want_class or stuck.row_fail or stuck.role_fail != (0 if condition else 1 << COLUMN):
        errors.append("%s: the stuck tile ends %s with role columns 0x%x" % (name, VC_NAMES[stuck.cls],
                                                                           stuck.role_fail))
    return errors


def data_case(model, name, tile, want_class):
    errors = []
    a, b = tile
    result = Tile(model, a, b, False)
    values = result.nonfinite()
    print("[tile] %s: class %s, non-finite operand %d, role columns 0x%x" %
          (name, VC_NAMES[result.cls], result.nonfinite_operand, result.role_fail))
    for column in sorted({c for _, c in values}):
        rows = [r for r, c in values if c == column]
        held = [["cse_nonfinite"] * result.nonfinite_operand + result.conditions(r, column) for r in rows]
        common = [name for name in held[0] if all(name in each for each in held)]
        print("[tile] %s: column %d holds %d non-finite value(s) (%s), each held back by %s" %
              (name, column, len(rows), ", ".join(result.row_name(r) for r in rows[:3]) + (", ..." if len(rows) > 3
                                                                                        else ""), common))
        for row, reasons in zip(rows, held):
            if not reasons:
                errors.append("%s: %s of column %d is not held back" % (name, result.row_name(row), column))
    if result.cls != want_class or result.role_fail:
        errors.append("%s: the tile ends %s" % (name, VC_NAMES[result.cls]))
    if want_class == VC_DATAEXC and not values:
        errors.append("%s: no non-finite value" % name)
    return errors


def main():
    model = Model(sys.argv[1])
    errors = []
    for seed in range(4):
        print("[tile] other weights drawn with seed %d" % seed)
        errors += fault_case(model, "row magnitude 2^127", row_magnitude_tile(seed, True), "row magnitude")
        errors += fault_case(model, "column magnitude row 2^127", column_magnitude_tile(seed), "column magnitude row")
        errors += fault_case(model, "cse_wabs 2^127", weight_magnitude_tile(seed), "cse_wabs")
        errors += fault_case(model, "every magnitude small", row_magnitude_tile(seed, False), None)
        errors += data_case(model, "magnitude column overflow", magnitude_column_tile(seed), VC_DATAEXC)
        errors += data_case(model, "magnitude row overflow", magnitude_row_overflow_tile(seed), VC_DATAEXC)
        errors += data_case(model, "infinite weight", infinite_weight_tile(seed), VC_DATAEXC)
    for error in errors:
        print("[tile] ERROR %s" % error)
    print("TEST FAILED" if errors else "TEST PASSED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
