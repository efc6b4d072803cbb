#!/usr/bin/env python3
"""Coverage report from a merged Verilator coverage data file."""
import collections
import os
import re
import sys

TARGET = 90.0

FORMATS = ["int8", "e4m3", "e5m2", "bf16"]
OUTPUTS = {"int8": 0, "e4m3": 1, "e5m2": 2, "bf16": 3, "int32": 4, "fp32": 5}
POOLING = ("maxpool", "avgpool")

# Coverage bins that no legal job can reach, with the reason
EXCLUDED_CODES = {
    "validator[9]": "FETCH (0x0A) writes no status record (doc/interface.rst, Error codes)",
    "bus[4]": "XF_WINDOW (0x14) is not reachable from a valid descriptor (doc/interface.rst, Error codes)",
}


def parse(path):
    """Yield the fields and count of every coverage point."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def cross_reason(name, bins):
    """Reason why a cross bin is illegal, or None."""
    if name == "c_op_fmt_ofmt":
        op, fmt, out = bins
        if op in POOLING and OUTPUTS[out] != FORMATS.index(fmt):
            return "pooling gives its output in the input format (doc/conv.rst, Validation)"
        if fmt == "int8" and out not in ("int8", "int32"):
            return "INT8 operands give INT8 or raw INT32 output (doc/cmd.rst, Limits)"
        if fmt != "int8" and out in ("int8", "int32"):
            return "FP operands give FP8, BF16 or raw FP32 output (doc/cmd.rst, Limits)"
    if name == "c_fmt_pair":
        if (bins[0] == "int8") != (bins[1] == "int8"):
            return "INT8 pairs only with INT8 (doc/cmd.rst, Limits)"
    if name == "c_dimension_size" and bins[0] in ("dim[2]",) and bins[1] == "above_256":
        return "K above 256 exceeds the reduced build's K limit (doc/cmd.rst, Limits)"
    return None


def main():
    if len(sys.argv) < 2:
        print("usage: coverage_report.py MERGED.dat [DATA_DIR]")
        return 1
    merged, data_dir = sys.argv[1], sys.argv[2] if len(sys.argv) > 2 else None
    failed = False

    # Say which tests gave data and which did not
    if data_dir:
        tests = sorted(f[:-4] for f in os.listdir(data_dir) if f.endswith(".dat"))
        print(f"Coverage data from {len(tests)} tests: {' '.join(tests)}")
        missing_file = os.path.join(data_dir, "missing.txt")
        if os.path.exists(missing_file):
            with open(missing_file) as handle:
                missing = handle.read().split()
            print(f"No coverage data from {len(missing)} tests: {' '.join(missing)}")
            failed = True

    # Collect code points by unit and functional bins by group
    code = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    groups = collections.defaultdict(list)
    cover_properties = []
    for fields, count in parse(merged):
        kind = fields.get("t", "")
        path = fields.get("f", "")
        if kind in ("line", "branch"):
            match = re.search(r"(?:^|/)rtl/([^/]+)/", path)
            if not match:
                continue
            unit = match.group(1)
            code[unit][kind][0] += count > 0
            code[unit][kind][1] += 1
            files[path][kind][0] += count > 0
            files[path][kind][1] += 1
        elif kind == "covergroup":
            group = fields.get("page", "").split("/")[-1]
            groups[group].append((fields.get("h", ""), fields, count))
        elif kind == "user":
            cover_properties.append((fields.get("h", ""), count))

    if not code:
        print("No line or branch points of rtl/ in the data")
        return 1

    print()
    print(f"Line and branch coverage by unit (target {TARGET:.0f}% each, no exclusions)")
    print(f"{'unit':<8} {'lines':>14} {'line %':>7} {'branches':>14} {'branch %':>8}  verdict")
    for unit in sorted(code):
        line_hit, line_all = code[unit]["line"]
        branch_hit, branch_all = code[unit]["branch"]
        line_pct = 100.0 * line_hit / line_all if line_all else 100.0
        branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
        verdict = "meets" if line_pct >= TARGET and branch_pct >= TARGET else "MISSES"
        failed |= verdict != "meets"
        print(f"{unit:<8} {line_hit:>6}/{line_all:<7} {line_pct:>6.1f}% {branch_hit:>6}/{branch_all:<7} "
              f"{branch_pct:>7.1f}%  {verdict}")

    print()
    print("Files below the target")
    below = 0
    for path in sorted(files):
        line_hit, line_all = files[path]["line"]
        branch_hit, branch_all = files[path]["branch"]
        line_pct = 100.0 * line_hit / line_all if line_all else 100.0
        branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
        if line_pct < TARGET or branch_pct < TARGET:
            print(f"  {path}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
            below += 1
    if not below:
        print("  none")

    # Functional cover points of the testbenches
    print()
    print("Functional coverage (bins hit of bins counted)")
    print("  Not valid with Verilator 5.052, which leaves covergroup bin counters uninitialised, so a bin")
    print("  never sampled can show a count. The figures below are listed only to show the bins.")
    excluded = []
    for group in sorted(groups):
        hit = total = 0
        unhit = []
        for name, fields, count in groups[group]:
            parts = name.split(".")
            point = parts[1] if len(parts) > 2 else name
            bin_name = fields.get("bin", parts[-1])
            reason = None
            if "Cb" in fields:
                reason = cross_reason(point, fields["Cb"].split(","))
            elif point == "c_code":
                reason = EXCLUDED_CODES.get(bin_name)
            if reason:
                excluded.append(f"{group}.{point}.{bin_name}: {reason}")
                continue
            total += 1
            if count > 0:
                hit += 1
            else:
                unhit.append(f"{point}.{bin_name}")
        pct = 100.0 * hit / total if total else 0.0
        print(f"  {group}: {hit}/{total} ({pct:.1f}%)")
        for item in unhit[:40]:
            print(f"    not hit: {item}")
        if len(unhit) > 40:
            print(f"    ... {len(unhit) - 40} more bins not hit")
    if not groups:
        print("  no covergroup data (the random test did not run)")
        failed = True
    for name, count in cover_properties:
        print(f"  cover property {name}: {count}")

    print()
    print(f"Excluded bins ({len(excluded)})")
    for item in excluded:
        print(f"  {item}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
