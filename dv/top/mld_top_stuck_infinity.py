#!/usr/bin/env python3
"""Tile of top_rand_stuck_infinity on the reference model"""
import sys

import numpy as np

sys.path.insert(0, "dv/model")
from mld_model_py import FMT_BF16, VC_LOCATED, VC_NAMES, VC_PASS, VRD_ROLE_FAIL_HI, VRD_ROLE_FAIL_LO, \
    VRD_ROW_FAIL, Model  # noqa: E402

# Keep A and the column's weights equal to infinity_gemm in mld_top_rcase_overflow.svh. The other weights
# are drawn here, as the testbench draws its own, and enter only the magnitude column.
ROW_CODES = [0x4480, 0x4000, 0x3C80, 0x3F00, 0x3F00, 0x0000, 0x3F00, 0x3F00]
COLUMN = 3
ROW = 5
BIT = 30


def operands(rows, dcols, seed):
    m, k = len(ROW_CODES), rows
    a = np.array([[code] * k for code in ROW_CODES], dtype=np.uint16)
    a[ROW, 0] = 0x3B80

    # Draw the other columns as BF16 values in [-1, 1], then set the column's weights to 256
    rng = np.random.default_rng(seed)
    b = rng.uniform(-1.0, 1.0, (k, dcols)).astype(np.float32).view(np.uint32) >> 16
    b = b.astype(np.uint16)
    b[:, COLUMN] = 0x4380
    return a, b, m


def as_float(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def check(model, rows, dcols):
    errors = []
    a, b, m = operands(rows, dcols, rows)
    mag_col = dcols + 1
    mag_row = m + 3

    # Run the tile without and with the stuck bit
    model.lib.mld_model_set_stuck(-1, 0, 0, 0)
    clean_class, _, clean, _, _ = model.tile(a, b, FMT_BF16, FMT_BF16, rows=rows, dcols=dcols)
    model.lib.mld_model_set_stuck(COLUMN, BIT, 1, 0xFF)
    stuck_class, _, stuck, _, verdict = model.tile(a, b, FMT_BF16, FMT_BF16, rows=rows, dcols=dcols)
    model.lib.mld_model_set_stuck(-1, 0, 0, 0)
    role_fail = int(verdict[VRD_ROLE_FAIL_LO]) | int(verdict[VRD_ROLE_FAIL_HI]) << 32

    print("[tile] ROWS %d DCOLS %d: fault-free class %s, stuck class %s, role columns 0x%x, row fail %d" %
          (rows, dcols, VC_NAMES[clean_class], VC_NAMES[stuck_class], role_fail, verdict[VRD_ROW_FAIL]))
    print("[tile] column %d without the fault:%s" % (COLUMN, "".join(" %08x" % x for x in clean[:, COLUMN])))
    print("[tile] column %d with the fault:   %s" % (COLUMN, "".join(" %08x" % x for x in stuck[:, COLUMN])))

    # Expect exactly one changed value, the infinity of the chosen row
    changed = list(zip(*np.nonzero(clean != stuck)))
    if changed != [(ROW, COLUMN)]:
        errors.append("the stuck bit changes %s, not only row %d of column %d" % (changed, ROW, COLUMN))
    if np.isfinite(as_float(stuck[ROW, COLUMN])):
        errors.append("row %d of column %d stays finite" % (ROW, COLUMN))
    if not np.isfinite(as_float(clean)).all():
        errors.append("the fault-free tile holds a non-finite value")

    # Expect finite magnitudes well below 2^127 for that row and column
    for name, value in (("magnitude column value of the row", clean[ROW, mag_col]),
                        ("magnitude row value of the column", clean[mag_row, COLUMN])):
        magnitude = float(as_float(value))
        print("[tile] %s: %08x (%g)" % (name, value, magnitude))
        if not np.isfinite(magnitude) or abs(magnitude) >= 2.0 ** 100:
            errors.append("%s is %g" % (name, magnitude))

    # Expect a passing tile and a located fault on the column alone
    if clean_class != VC_PASS:
        errors.append("the fault-free tile ends %s" % VC_NAMES[clean_class])
    if stuck_class != VC_LOCATED or role_fail != 1 << COLUMN or verdict[VRD_ROW_FAIL]:
        errors.append("the stuck tile ends %s with role columns 0x%x" % (VC_NAMES[stuck_class], role_fail))
    return errors


def main():
    model = Model(sys.argv[1])
    errors = []
    for rows, dcols in ((8, 8), (32, 32)):
        errors += check(model, rows, dcols)
    for error in errors:
        print("[tile] ERROR %s" % error)
    print("TEST FAILED" if errors else "TEST PASSED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
