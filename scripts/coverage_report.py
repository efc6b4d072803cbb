#!/usr/bin/env python3
"""Coverage report from merged Verilator data and the functional coverage files of the tests."""
import collections
import os
import re
import sys

TARGET = 90.0

FORMATS = ["int8", "e4m3", "e5m2", "bf16"]
OUTPUTS = {"int8": 0, "e4m3": 1, "e5m2": 2, "bf16": 3, "int32": 4, "fp32": 5}
POOLING = ("maxpool", "avgpool")

# Lines that the reduced build cannot reach, one a line as PATH:LINE REASON
EXCLUSIONS = "dv/coverage/exclusions.txt"

# Coverage bins that no legal job can reach, with the reason
EXCLUDED_CODES = {
    "validator[0x01]": "CRC (0x01) writes no status record, as the status address is not trusted (doc/cmd.rst, Errors and aborts)",
    "validator[0x0a]": "FETCH (0x0A) writes no status record (doc/interface.rst, Error codes)",
    "bus[0x14]": "XF_WINDOW (0x14) is not reachable from a valid descriptor (doc/interface.rst, Error codes). "
    "Window jobs with input rows of 64 KiB or more, which ended with it before commit 189fe04, end with code 0 "
    "and read their A region in top_row64k_maxpool_full, top_row64k_avgpool_full, top_row64k_dw_full and "
    "top_row64k_conv_full, and every kind of job ends with code 0 with its window closed around its regions "
    "in top_tight_windows and top_tight_windows_full",
}


def read_exclusions(path):
    """Map (file, line) to the reason it is excluded, raising ValueError on a line without a reason."""
    exclusions = {}
    if not os.path.exists(path):
        return exclusions
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(rtl/\S+):(\d+)\s+(\S.*)$", text)
            if not match:
                raise ValueError(f"{path}:{number}: expected PATH:LINE REASON")
            exclusions[match.group(1), int(match.group(2))] = match.group(3)
    return exclusions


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


def parse_cover(path):
    """Read one functional coverage file, raising ValueError on any line it cannot use."""
    samples, bins, outside = {}, {}, {}
    end = None
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            if end is not None:
                raise ValueError(f"{where}: line after the end line")
            fields = text.split()
            try:
                count = int(fields[-1])
            except ValueError:
                count = -1
            if count < 0:
                raise ValueError(f"{where}: unparsed line: {text}")
            if fields[0] == "samples" and len(fields) == 3 and fields[1] not in samples:
                samples[fields[1]] = count
            elif fields[0] == "bin" and len(fields) == 5 and tuple(fields[1:4]) not in bins:
                bins[tuple(fields[1:4])] = count
            elif fields[0] == "outside" and len(fields) == 4 and tuple(fields[1:3]) not in outside:
                outside[tuple(fields[1:3])] = count
            elif fields[0] == "end" and len(fields) == 2:
                end = count
            else:
                raise ValueError(f"{where}: unparsed line: {text}")
    if end is None:
        raise ValueError(f"{path}: no end line, so the file is cut short")
    if end != len(bins) + len(outside):
        raise ValueError(f"{path}: end line gives {end} bin lines, the file holds {len(bins) + len(outside)}")

    # Every sample falls in exactly one bin of a point or outside it
    sums = collections.Counter()
    for (group, point, _), count in bins.items():
        sums[group, point] += count
    for group, point in sums:
        if group not in samples:
            raise ValueError(f"{path}: no sample count for {group}")
        if (group, point) not in outside:
            raise ValueError(f"{path}: no outside count for {group}.{point}")
        total = sums[group, point] + outside[group, point]
        if total != samples[group]:
            raise ValueError(f"{path}: {group}.{point} counts {total} samples, {group} took {samples[group]}")
    return samples, bins, outside


def bin_reason(point, bin_name):
    """Reason why a bin cannot be hit, or None."""
    if "," in bin_name:
        return cross_reason(point, bin_name.split(","))
    if point == "c_code":
        return EXCLUDED_CODES.get(bin_name)
    return None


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
    if name == "c_dimension_size" and bins[0] == "k" and bins[1] == "above_256":
        return "K above 256 exceeds the reduced build's K limit (doc/cmd.rst, Limits)"
    if name == "c_fmt_class" and bins == ["int8", "data_exception"]:
        return "INT8 checks are exact and always evaluable (doc/chk.rst, Verdict)"
    return None


def main():
    if len(sys.argv) < 2 or (sys.argv[1] == "--functional" and len(sys.argv) != 3):
        print("usage: coverage_report.py MERGED.dat [DATA_DIR]")
        print("       coverage_report.py --functional DATA_DIR")
        return 1
    merged, data_dir = sys.argv[1], sys.argv[2] if len(sys.argv) > 2 else None
    failed = False
    covergroup_points = 0
    cover_properties = []
    if merged == "--functional":
        merged = None
        print("Functional coverage only, no line or branch data read")

    if merged is not None:
        # Say which tests gave data and which did not
        if data_dir:
            tests = sorted(f[:-4] for f in os.listdir(data_dir) if f.endswith(".dat"))
            print(f"Coverage data from {len(tests)} tests: {' '.join(tests)}")
            # Tests that simulate no RTL, or build their own testbench without the coverage options
            missing = sorted(f[:-5] for f in os.listdir(data_dir) if f.endswith(".none"))
            if missing:
                print(f"No coverage data from {len(missing)} tests: {' '.join(missing)}")

        # Collect code points by source position, hit when any instance hit them
        exclusions = read_exclusions(EXCLUSIONS)
        points = {}
        instances = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
        for fields, count in parse(merged):
            kind = fields.get("t", "")
            path = fields.get("f", "")
            if kind in ("line", "branch"):
                match = re.search(r"(?:^|/)(rtl/([^/]+)/.*)$", path)
                if not match:
                    continue
                path, unit = match.group(1), match.group(2)
                key = (unit, path, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
                points[key] = points.get(key, 0) + count
                instances[unit][kind][0] += count > 0
                instances[unit][kind][1] += 1
            elif kind == "covergroup":
                covergroup_points += 1
            elif kind == "user":
                cover_properties.append((fields.get("h", ""), count))

        if not points:
            print("No line or branch points of rtl/ in the data")
            return 1

        # Take out the excluded lines, each with its reason
        code = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
        files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
        missed = collections.defaultdict(set)
        excluded_code = collections.defaultdict(lambda: [0, 0])
        for (unit, path, line, _, kind, _), count in sorted(points.items()):
            if (path, line) in exclusions:
                excluded_code[path, line][0] += 1
                excluded_code[path, line][1] += count > 0
                continue
            code[unit][kind][0] += count > 0
            code[unit][kind][1] += 1
            files[path][kind][0] += count > 0
            files[path][kind][1] += 1
            if not count:
                missed[path].add(line)

        print()
        print(f"Line and branch coverage by unit (target {TARGET:.0f}% each)")
        print("A point is a line block or branch of the source, hit when any instance ran it. The last")
        print("columns count every instance's points apart, for information.")
        print(f"{'unit':<8} {'lines':>14} {'line %':>7} {'branches':>14} {'branch %':>8}  verdict "
              f"  {'instance lines':>14} {'instance branches':>17}")
        for unit in sorted(code):
            line_hit, line_all = code[unit]["line"]
            branch_hit, branch_all = code[unit]["branch"]
            line_pct = 100.0 * line_hit / line_all if line_all else 100.0
            branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
            verdict = "meets" if line_pct >= TARGET and branch_pct >= TARGET else "MISSES"
            failed |= verdict != "meets"
            each = instances[unit]
            each_line = 100.0 * each["line"][0] / each["line"][1] if each["line"][1] else 100.0
            each_branch = 100.0 * each["branch"][0] / each["branch"][1] if each["branch"][1] else 100.0
            print(f"{unit:<8} {line_hit:>6}/{line_all:<7} {line_pct:>6.1f}% {branch_hit:>6}/{branch_all:<7} "
                  f"{branch_pct:>7.1f}%  {verdict:<7} {each_line:>13.1f}% {each_branch:>16.1f}%")

        print()
        print(f"Excluded lines ({len(exclusions)} in {EXCLUSIONS})")
        for (path, line), reason in sorted(exclusions.items()):
            total, hit = excluded_code.get((path, line), (0, 0))
            mark = ""
            if hit:
                mark = " HIT, BUT EXCLUDED"
                failed = True
            elif not total:
                mark = " (no coverage point on this line)"
            print(f"  {path}:{line}: {reason}{mark}")
        if not exclusions:
            print("  none")

        print()
        print("Files below the target, with the lines that hold a missed point")
        below = 0
        for path in sorted(files):
            line_hit, line_all = files[path]["line"]
            branch_hit, branch_all = files[path]["branch"]
            line_pct = 100.0 * line_hit / line_all if line_all else 100.0
            branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
            if line_pct < TARGET or branch_pct < TARGET:
                print(f"  {path}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
                print(f"    missed at {' '.join(str(line) for line in sorted(missed[path]))}")
                below += 1
        if not below:
            print("  none")

    # Merge the functional coverage files, which must all hold the same bins
    print()
    cover_files = sorted(f for f in os.listdir(data_dir) if f.endswith(".cover")) if data_dir else []
    print(f"Functional coverage from {len(cover_files)} tests: {' '.join(f[:-6] for f in cover_files)}")
    samples, bins, outside = collections.Counter(), {}, collections.Counter()
    try:
        for name in cover_files:
            path = os.path.join(data_dir, name)
            file_samples, file_bins, file_outside = parse_cover(path)
            if bins and list(file_bins) != list(bins):
                raise ValueError(f"{path}: the bins differ from those of the other files")
            for key, count in file_bins.items():
                bins[key] = bins.get(key, 0) + count
            samples.update(file_samples)
            outside.update(file_outside)
    except (OSError, ValueError) as error:
        print(f"  cannot read the functional coverage: {error}")
        bins = {}
        failed = True
    if not cover_files:
        print("  no functional coverage file (no top-level test ran with coverage)")
        failed = True
    if covergroup_points:
        print(f"  {covergroup_points} covergroup points in the Verilator data are not used, because their counts are not valid")

    # Report every bin
    excluded = []
    unhit = []
    points = collections.defaultdict(list)
    for (group, point, bin_name), count in bins.items():
        points[group, point].append((bin_name, count))
    unhit_total = 0
    for group in dict.fromkeys(group for group, _ in points):
        group_hit = group_total = 0
        lines = []
        for (point_group, point), point_bins in points.items():
            if point_group != group:
                continue
            hit = total = 0
            rows = []
            for bin_name, count in point_bins:
                reason = bin_reason(point, bin_name)
                mark = ""
                if reason and count:
                    mark = "HIT, BUT EXCLUDED"
                    failed = True
                elif reason:
                    mark = "excluded"
                    excluded.append(f"{group}.{point}.{bin_name}: {reason}")
                else:
                    total += 1
                    hit += count > 0
                    mark = "" if count else "NOT HIT"
                    if not count:
                        unhit.append(f"{group}.{point}.{bin_name}")
                rows.append(f"      {bin_name:<28} {count:>8}  {mark}".rstrip())
            group_hit += hit
            group_total += total
            unhit_total += total - hit
            lines.append(f"    {point}: {hit}/{total} bins hit, {outside[group, point]} samples outside every bin")
            lines.extend(rows)
        pct = 100.0 * group_hit / group_total if group_total else 0.0
        print(f"  {group}: {samples[group]} samples, {group_hit}/{group_total} bins hit ({pct:.1f}%)")
        for line in lines:
            print(line)
    if unhit_total:
        print(f"  {unhit_total} bins without an exclusion reason are not hit")
        failed = True
    for name, count in cover_properties:
        print(f"  cover property {name}: {count}")

    print()
    print(f"Bins not hit ({len(unhit)})")
    for item in unhit:
        print(f"  {item}")
    if not unhit:
        print("  none")

    print()
    print(f"Excluded bins ({len(excluded)})")
    for item in excluded:
        print(f"  {item}")
    print()
    scope = "Coverage" if merged is not None else "Functional coverage"
    print(f"{scope} target {'missed' if failed else 'met'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
