#!/usr/bin/env python3
"""Unit layout results table."""

import pathlib
import sys

root = pathlib.Path(__file__).resolve().parents[2]
out = root / "build" / "pnr"
COLUMNS = ["cells", "macros", "area_um2", "wc_wns", "wc_tns", "bc_wns", "bc_tns",
           "wc_hold", "bc_hold", "drc", "unrouted", "runtime_s"]


def verdict(row):
    worst = min(float(row[k]) for k in ("wc_wns", "bc_wns", "wc_hold", "bc_hold"))
    clean = int(row["drc"]) == 0 and int(row["unrouted"]) == 0
    return "clean" if worst >= 0 and clean else "fails"


def main(units):
    lines = [f"{'unit':10} " + " ".join(f"{c:>9}" for c in COLUMNS) + "  verdict"]
    missing = []
    failing = []
    for unit in units:
        path = out / unit / "summary.txt"
        if not path.exists():
            missing.append(unit)
            lines.append(f"{unit:10} not run or not finished")
            continue
        row = dict(item.split("=", 1) for item in path.read_text().split())
        result = verdict(row)
        if result != "clean":
            failing.append(unit)
        lines.append(f"{unit:10} " + " ".join(f"{row[c]:>9}" for c in COLUMNS) + f"  {result}")
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if missing:
        print(f"[pnr] no summary: {' '.join(missing)}")
    if failing:
        print(f"[pnr] not clean: {' '.join(failing)}")
    return 1 if missing or failing else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
