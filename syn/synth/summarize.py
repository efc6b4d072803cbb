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


def main():
    blocks = read_blocks()
    check_cover(blocks)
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
        wns = float(summary["wns_ps"])
        commits.add(summary["commit"])
        lines.append(f"{name:16} {unit:5} {count:>5} {summary['commit']:12} {cells:>9} {area:>10.1f} "
                     f"{wns:>8.1f} {float(summary['tns_ps']):>10.1f} {summary['runtime_s']:>9}")
        total = units.setdefault(unit, [0, 0.0, None])
        total[0] += cells * count
        total[1] += area * count
        total[2] = wns if total[2] is None else min(total[2], wns)
        endpoints.setdefault(unit, []).extend(read_endpoints(name))

    lines += ["", "Per unit (blocks multiplied by their instance count)", ""]
    lines.append(f"{'unit':5} {'cells':>10} {'area_um2':>11} {'wns_ps':>8}")
    for unit, (cells, area, wns) in units.items():
        lines.append(f"{unit:5} {cells:>10} {area:>11.1f} {wns:>8.1f}")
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
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
