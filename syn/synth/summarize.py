#!/usr/bin/env python3
"""Full-size synthesis summary."""

import pathlib
import re
import sys

root = pathlib.Path(__file__).resolve().parents[2]
out = root / "build" / "synth"


def read_blocks():
    blocks = []
    for line in (root / "syn" / "synth" / "blocks.txt").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, top, params, blackboxes, unit, count = line.split()
        boxes = [] if blackboxes == "-" else blackboxes.split(",")
        blocks.append((name, top, boxes, unit, int(count)))
    return blocks


def check_cover(blocks):
    """Every black box of one block must be synthesized as a block of its own"""
    tops = {top for _, top, _, _, _ in blocks}
    holes = sorted({box for _, _, boxes, _, _ in blocks for box in boxes} - tops)
    if holes:
        raise SystemExit(f"[synth] black boxes without a block: {' '.join(holes)}")
    if "mld_top" not in tops:
        raise SystemExit("[synth] no block holds the top level")


def read_summary(name):
    path = out / name / "summary.txt"
    if not path.exists():
        return None
    return dict(item.split("=", 1) for item in path.read_text().split())


def read_endpoints(name):
    text = (out / name / "sta.rpt").read_text()
    if "section: worst_endpoints" not in text or "section: critical_path" not in text:
        raise SystemExit(f"[synth] {name}: endpoint section missing in sta.rpt")
    section = text.split("section: worst_endpoints", 1)[1].split("section: critical_path", 1)[0]
    rows = []
    for line in section.splitlines():
        match = re.match(r"^(\S+)\s+\(([^)]*)\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)", line)
        if match:
            rows.append((float(match.group(5)), name, match.group(1)))
    if not rows:
        raise SystemExit(f"[synth] {name}: no endpoints in the worst_endpoints section")
    return rows


def read_parts(blocks):
    """Parts of the area table, each a list of blocks and counts"""
    counts = {name: count for name, _, _, _, count in blocks}
    parts = {}
    used = {}
    for line in (root / "syn" / "synth" / "parts.txt").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        part, block, count, kind = line.split()
        if block not in counts:
            raise SystemExit(f"[synth] part {part}: block {block} is not in blocks.txt")
        used[block] = used.get(block, 0) + int(count)
        if used[block] > counts[block]:
            raise SystemExit(f"[synth] block {block} is counted {used[block]} times in parts.txt, "
                             f"{counts[block]} in blocks.txt")
        parts.setdefault((part, kind), []).append((block, int(count)))
    return parts


def data_columns():
    for line in (root / "syn" / "synth" / "blocks.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) > 2 and fields[1] == "mld_pea":
            match = re.search(r"DCOLS=(\d+)", fields[2])
            if match:
                return int(match.group(1))
    raise SystemExit("[synth] no DCOLS for mld_pea in blocks.txt")


def area_table(blocks):
    """Area of the data columns beside the checking logic"""
    parts = read_parts(blocks)
    dcols = data_columns()
    lines = [f"Area of the {dcols} data columns and of the checking logic", ""]
    lines.append(f"{'part':14} {'kind':5} {'cells':>10} {'area_um2':>11} {'per_dcol':>9}  blocks")
    totals = {"data": [0, 0.0], "check": [0, 0.0]}
    check_rows = []
    incomplete = []
    for (part, kind), members in parts.items():
        cells = 0
        area = 0.0
        names = []
        for block, count in members:
            summary = read_summary(block)
            if summary is None:
                incomplete.append(block)
                names.append(f"{count}x{block}@not-run")
                continue
            cells += int(summary["cells"]) * count
            area += float(summary["area_um2"]) * count
            names.append(f"{count}x{block}@{summary['commit']}")
        totals[kind][0] += cells
        totals[kind][1] += area
        if kind == "check":
            check_rows.append((area, part))
        lines.append(f"{part:14} {kind:5} {cells:>10} {area:>11.1f} {area / dcols:>9.1f}  {' '.join(names)}")
    for kind, (cells, area) in totals.items():
        lines.append(f"{'total ' + kind:20} {cells:>10} {area:>11.1f} {area / dcols:>9.1f}")
    if totals["data"][1] > 0:
        lines.append(f"checking logic over data columns: {totals['check'][1] / totals['data'][1]:.3f}")
    lines += ["", "Largest checking parts: " + ", ".join(
        f"{part} {area / dcols:.1f} um2 per data column" for area, part in sorted(check_rows, reverse=True)[:3])]
    if incomplete:
        lines += ["", "Parts without results for: " + " ".join(sorted(set(incomplete)))]
    return lines, bool(incomplete)


def main():
    blocks = read_blocks()
    check_cover(blocks)

    # Write only the area table when asked, from the blocks of the part list
    if "--area" in sys.argv[1:]:
        area_lines, incomplete = area_table(blocks)
        (out / "area.txt").write_text("\n".join(area_lines) + "\n")
        print("\n".join(area_lines))
        return 1 if incomplete else 0

    print(f"[synth] {len(blocks)} blocks, {sum(b[4] for b in blocks)} block instances in the design")
    lines = ["Full-size synthesis at 2500 ps, slow corner (SS, RVT), data pins only", ""]
    lines.append(f"{'block':16} {'unit':5} {'count':>5} {'commit':12} {'cells':>9} {'area_um2':>10} "
                 f"{'wns_ps':>8} {'tns_ps':>10} {'runtime_s':>9}")
    units = {}
    endpoints = {}
    missing = []
    commits = set()
    for name, top, boxes, unit, count in blocks:
        summary = read_summary(name)
        if summary is None:
            missing.append(name)
            lines.append(f"{name:16} {unit:5} {count:>5} {'-':12} {'not run':>9}")
            continue
        cells = int(summary["cells"])
        area = float(summary["area_um2"])
        commits.add(summary["commit"])
        total = units.setdefault(unit, [0, 0.0, None])
        total[0] += cells * count
        total[1] += area * count
        # Skip the slack of a block without registers or port-to-port paths
        if summary["wns_ps"] == "untimed":
            lines.append(f"{name:16} {unit:5} {count:>5} {summary['commit']:12} {cells:>9} {area:>10.1f} "
                         f"{'untimed':>8} {'untimed':>10} {summary['runtime_s']:>9}")
            continue
        wns = float(summary["wns_ps"])
        lines.append(f"{name:16} {unit:5} {count:>5} {summary['commit']:12} {cells:>9} {area:>10.1f} "
                     f"{wns:>8.1f} {float(summary['tns_ps']):>10.1f} {summary['runtime_s']:>9}")
        total[2] = wns if total[2] is None else min(total[2], wns)
        endpoints.setdefault(unit, []).extend(read_endpoints(name))

    lines += ["", "Per unit (blocks multiplied by their instance count)", ""]
    lines.append(f"{'unit':5} {'cells':>10} {'area_um2':>11} {'wns_ps':>8}")
    for unit, (cells, area, wns) in units.items():
        slack = "untimed" if wns is None else f"{wns:.1f}"
        lines.append(f"{unit:5} {cells:>10} {area:>11.1f} {slack:>8}")
    lines.append(f"{'total':5} {sum(u[0] for u in units.values()):>10} "
                 f"{sum(u[1] for u in units.values()):>11.1f}")

    for unit, rows in endpoints.items():
        lines += ["", f"Ten worst endpoints of {unit}", ""]
        for slack, name, endpoint in sorted(rows)[:10]:
            lines.append(f"{slack:>8.1f}  {name:16} {endpoint}")
    if len(commits) > 1:
        lines += ["", "Blocks come from more than one commit: " + " ".join(sorted(commits))]
    if missing:
        lines += ["", "Blocks without results: " + " ".join(missing)]

    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))

    # Write the area table of the checking logic beside the summary
    area_lines, incomplete = area_table(blocks)
    (out / "area.txt").write_text("\n".join(area_lines) + "\n")
    print()
    print("\n".join(area_lines))
    return 1 if missing or incomplete else 0


if __name__ == "__main__":
    sys.exit(main())
