#!/usr/bin/env python3
"""Write an array test program with a cycle schedule and expected results."""

import argparse
import random

import pea_ref as ref
from gen_pe import CORNERS
from pea_ref import BF16, E4M3, E5M2, FP32, INT8, INT16

FP_NARROW = [E4M3, E5M2, BF16]
SEL_P0, SEL_M1, SEL_M2, SEL_P1 = 0, 1, 2, 3

# Row kinds in the tag, and the check rows of each mode in issue order
KIND_LSB = 2
KIND_MASK = 0x7 << KIND_LSB
DIG0, DIG1, DIG2, MAG, WCHK, WABS = 1, 2, 3, 4, 5, 6
CHECKS_INT = [DIG0, DIG1, WCHK, WABS]
CHECKS_FP = [DIG0, DIG1, DIG2, MAG, WCHK, WABS]

# Check row timing after the last data row of a pass, and the earliest next data row beside FP checks
CHECK_READY_INT = 1
CHECK_READY_FP = 14
NEXT_DATA_FP = 10


def logical_col(p, sel, dcols):
    """Logical column that physical column p takes with select sel, or None."""
    offset = {SEL_P0: 0, SEL_M1: -1, SEL_M2: -2, SEL_P1: 1}[sel]
    if sel == SEL_P1 and p not in (dcols - 1, dcols):
        return None
    col = p + offset
    return col if 0 <= col <= dcols + 1 else None


def element(rng, fmt):
    """A stored element, mostly of moderate magnitude so that sums stay finite."""
    r = rng.random()
    if r < 0.08:
        return rng.choice(CORNERS[fmt])
    if r < 0.3 or fmt in (INT8, INT16):
        return rng.getrandbits(ref.STORAGE_BITS[fmt])
    sign = rng.getrandbits(1)
    if fmt == E4M3:
        return (sign << 7) | (rng.randint(4, 10) << 3) | rng.getrandbits(3)
    if fmt == E5M2:
        return (sign << 7) | (rng.randint(10, 20) << 2) | rng.getrandbits(2)
    if fmt == BF16:
        return (sign << 15) | (rng.randint(110, 140) << 7) | rng.getrandbits(7)
    return (sign << 31) | (rng.randint(110, 140) << 23) | rng.getrandbits(23)


def select_map(rng, pcols, dcols, style):
    if style == "identity":
        return [SEL_P0] * (dcols + 2) + [SEL_M1]
    if style == "shift":
        fault = rng.randrange(pcols)
        sel = []
        for p in range(pcols):
            sel.append(SEL_P0 if p < fault else SEL_M1)
        return sel
    sel = []
    for p in range(pcols):
        codes = [SEL_P0, SEL_M1, SEL_M2]
        if p in (dcols - 1, dcols):
            codes.append(SEL_P1)
        sel.append(rng.choice(codes))
    return sel


def make_pass(rng, rows, dcols, index, check_rows, max_rows):
    pcols = dcols + 3
    int_mode = rng.random() < 0.3
    if int_mode:
        fa, fb, fw = INT8, INT8, INT16
    else:
        fa, fb, fw = rng.choice(FP_NARROW), rng.choice(FP_NARROW), FP32
    style = ["identity", "shift", "random", "random"][index % 4]
    sel = select_map(rng, pcols, dcols, style)
    narrow = [[(int(rng.random() < 0.05), element(rng, fb)) for _ in range(dcols)] for _ in range(rows)]
    wide = [[(int(rng.random() < 0.05), element(rng, fw)) for _ in range(2)] for _ in range(rows)]
    nrows = rng.randint(1, max_rows)
    data = []
    for _ in range(nrows):
        tag = rng.getrandbits(17) & ~KIND_MASK
        magrow = int(rng.random() < 0.2)
        acts = [(int(rng.random() < 0.05), element(rng, fa)) for _ in range(rows)]
        data.append([tag, magrow, acts])
    checks = []
    if check_rows:
        for kind in CHECKS_INT if int_mode else CHECKS_FP:
            tag = (rng.getrandbits(17) & ~KIND_MASK) | (kind << KIND_LSB)
            acts = [(int(rng.random() < 0.05), element(rng, fa)) for _ in range(rows)]
            checks.append([tag, int(kind in (MAG, WABS)), acts])
    return dict(int_mode=int(int_mode), fa=fa, fb=fb, fw=fw, sel=sel, narrow=narrow, wide=wide, rows=data,
                checks=checks)


def expected_row(ps, row, rows, dcols):
    pcols = dcols + 3
    _, magrow, acts = row
    out = []
    for p in range(pcols):
        col = logical_col(p, ps["sel"][p], dcols)
        acc = 0
        for k in range(rows):
            askip, abits = acts[k]
            if col is None:
                skip, fb, bbits = True, ps["fb"], 0
            elif col < dcols:
                wskip, bbits = ps["narrow"][k][col]
                skip, fb = askip or wskip, ps["fb"]
            else:
                wskip, bbits = ps["wide"][k][col - dcols]
                skip, fb = askip or wskip, ps["fw"]
            absa = col == dcols + 1
            acc = ref.mac(ps["int_mode"], ps["fa"], abits, fb, bbits, absa, magrow, skip, acc)
        out.append(acc)
    return out


def row_gap(rng):
    return 1 + (rng.randint(1, 3) if rng.random() < 0.15 else 0)


def place_rows(rng, ps, t, prev, ready, shared):
    """Cycles of a pass's data rows from t, with the check rows of the previous pass placed from ready.

    Check rows go ahead of data rows once they are ready, and the last data row waits for them.
    """
    data, checks = [], []
    pending = len(prev["checks"]) if shared else 0
    cycle = t
    while len(data) < len(ps["rows"]) or len(checks) < pending:
        if len(checks) < pending and cycle >= ready:
            checks.append(cycle)
            cycle += 1
        elif len(data) < len(ps["rows"]) and (len(data) < len(ps["rows"]) - 1 or len(checks) == pending):
            data.append(cycle)
            cycle += row_gap(rng)
        else:
            cycle = max(cycle, ready)
    return data, checks


def schedule(rng, passes, rows, hazard=None):
    """Cycle of each weight row and row under the load timing rules, or breaking them once.

    The check rows of an FP pass can enter among the data rows of the next FP pass.
    """
    cycle_w = 4
    last_row = [-1, -1]
    prev_last = -1
    shared_count = [0, 0]
    for i, ps in enumerate(passes):
        buf = i % 2
        tight = rng.random() < 0.6
        w0 = max(cycle_w, last_row[buf] + 1) + (0 if tight else rng.randint(1, 4))
        if hazard == "early" and i == 5:
            w0 = last_row[buf] - 1
            assert w0 >= cycle_w, "no room for an early load"
        if hazard == "check" and i == 5:
            w0 = passes[i - 2]["check_cycles"][0] - rows
            assert w0 > passes[i - 1]["cycles"][0], "no data row of pass 4 ahead of the early load"
            assert w0 >= cycle_w, "no room for an early load"
        t = max(w0 + rows, prev_last + 1) + (0 if tight else rng.randint(0, 3))
        if hazard == "late" and i == 5:
            w0 = max(w0, prev_last - rows + 2)
            t = w0 + rows - 1
            assert t > prev_last, "no room for a late row"

        # Place the previous pass's check rows before or among this pass's data rows
        prev = passes[i - 1] if i > 0 else None
        ready, shared = 0, False
        if prev is not None and prev["checks"]:
            fp_pair = not prev["int_mode"] and not ps["int_mode"]
            shared = fp_pair and rng.random() < 0.8
            ready = prev_last + (CHECK_READY_INT if prev["int_mode"] else CHECK_READY_FP)
            if hazard == "check" and i == 4:
                # Hold the check rows of pass 3 back until the whole load of pass 5 fits between
                # them and the first data rows of pass 4, so that only the pass count can see it
                ready += rows
            if shared:
                t = max(t, prev_last + NEXT_DATA_FP)
            else:
                prev["check_cycles"] = list(range(ready, ready + len(prev["checks"])))
                t = max(t, ready + len(prev["checks"]))
        cycles, check_cycles = place_rows(rng, ps, t, prev, ready, shared)
        if shared:
            prev["check_cycles"] = check_cycles
            if check_cycles[0] > cycles[0]:
                shared_count[1 - buf] += 1
        if prev is not None and prev["checks"]:
            last_row[1 - buf] = prev["check_cycles"][-1]

        ps["buf"], ps["w0"], ps["cycles"], ps["check_cycles"] = buf, w0, cycles, []
        cycle_w = w0 + rows
        last_row[buf] = cycles[-1]
        prev_last = cycles[-1]

    # Check rows of the last pass
    last = passes[-1]
    if last["checks"]:
        ready = prev_last + (CHECK_READY_INT if last["int_mode"] else CHECK_READY_FP)
        last["check_cycles"] = list(range(ready, ready + len(last["checks"])))
    return shared_count


def check_rules(passes, rows, hazard):
    """Fail on a legal program that breaks a load timing rule, or on a hazard program that keeps them."""
    broken = []
    for i, ps in enumerate(passes):
        readers = ps["cycles"] + ps["check_cycles"]
        if i >= 2:
            earlier = passes[i - 2]
            if ps["w0"] < max(earlier["cycles"] + earlier["check_cycles"]):
                broken.append(f"pass {i} loads before the last row of pass {i - 2}")
        if min(readers) < ps["w0"] + rows:
            broken.append(f"pass {i} reads before its last weight row")
        if max(ps["cycles"]) > min(ps["check_cycles"], default=max(ps["cycles"]) + 1):
            broken.append(f"pass {i} has a check row ahead of a data row")
    if hazard and not broken:
        raise SystemExit(f"[gen_array] the {hazard} hazard program keeps the load timing rules")
    if not hazard and broken:
        raise SystemExit("[gen_array] " + ", ".join(broken))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--rows", type=int, default=8)
    parser.add_argument("--dcols", type=int, default=8)
    parser.add_argument("--passes", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--hazard", choices=["early", "late", "check"],
                        help="break the load timing rule in pass 5 (check: load ahead of the check rows of pass 3)")
    parser.add_argument("--check-rows", action="store_true", help="follow every pass with its check rows")
    parser.add_argument("--max-rows", type=int, default=12, help="most data rows in a pass")
    args = parser.parse_args()
    if args.hazard == "check" and not args.check_rows:
        parser.error("--hazard check needs --check-rows")
    rng = random.Random(args.seed)
    rows, dcols = args.rows, args.dcols
    passes = [make_pass(rng, rows, dcols, i, args.check_rows, args.max_rows) for i in range(args.passes)]
    if args.hazard:
        for ps in passes:
            ps["rows"] = (ps["rows"] * 12)[:12]
    shared = schedule(rng, passes, rows, args.hazard)
    check_rules(passes, rows, args.hazard)
    if args.check_rows:
        print(f"[gen_array] check rows among the next pass's data rows: {shared[0]} passes on buffer 0, "
              f"{shared[1]} on buffer 1")
        if not args.hazard and min(shared) < 2:
            raise SystemExit("[gen_array] fewer than two passes on a buffer share their check rows, pick another seed")
    total_rows = 0
    with open(args.out, "w") as f:
        f.write(f"{rows} {dcols} {len(passes)}\n")
        for i, ps in enumerate(passes):
            f.write(f"{ps['w0']} {ps['buf']} {ps['int_mode']} {ps['fa']} {ps['fb']} {ps['fw']} "
                    f"{len(ps['rows']) + len(ps['checks'])}\n")
            f.write(" ".join(str(s) for s in ps["sel"]) + "\n")
            for k in range(rows):
                items = [f"{s} {b:x}" for s, b in ps["narrow"][k]] + [f"{s} {b:x}" for s, b in ps["wide"][k]]
                f.write(" ".join(items) + "\n")
            for cycle, row in zip(ps["cycles"] + ps["check_cycles"], ps["rows"] + ps["checks"]):
                tag, magrow, acts = row
                exp = expected_row(ps, row, rows, dcols)
                f.write(f"{cycle} {tag:x} {magrow} " + " ".join(f"{s} {b:x}" for s, b in acts) + " " +
                        " ".join(f"{e:x}" for e in exp) + "\n")
                total_rows += 1
            if (i + 1) % 10 == 0:
                print(f"[gen_array] {i + 1} passes written")
    print(f"[gen_array] {args.out}: {len(passes)} passes, {total_rows} rows, {rows}x{dcols + 3}")


if __name__ == "__main__":
    main()
