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
        blocks.append((name, top, unit, int(count)))
    return blocks


def read_summary(name):
    path = out / name / "summary.txt"
    if not path.exists():
        return None
    return dict(item.split("=", 1) for item in path.read_text().split())


def read_endpoints(name):
    text = (out / name / "sta.rpt").read_text()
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
    lines = ["Full-size synthesis at 2500 ps, slow corner (SS, RVT), data pins only", ""]
    lines.append(f"{'block':16} {'unit':5} {'count':>5} {'cells':>9} {'area_um2':>10} {'wns_ps':>8} {'tns_ps':>10}")
    units = {}
    endpoints = []
    missing = []
    for name, top, unit, count in blocks:
        summary = read_summary(name)
        if summary is None:
            missing.append(name)
            lines.append(f"{name:16} {unit:5} {count:>5} {'not run':>9}")
            continue
        cells = int(summary["cells"])
        area = float(summary["area_um2"])
        wns = float(summary["wns_ps"])
        lines.append(f"{name:16} {unit:5} {count:>5} {cells:>9} {area:>10.1f} {wns:>8.1f} {float(summary['tns_ps']):>10.1f}")
        total = units.setdefault(unit, [0, 0.0, None])
        total[0] += cells * count
        total[1] += area * count
        total[2] = wns if total[2] is None else min(total[2], wns)
        endpoints += read_endpoints(name)

    lines += ["", "Per unit (blocks multiplied by their instance count)", ""]
    lines.append(f"{'unit':5} {'cells':>10} {'area_um2':>11} {'wns_ps':>8}")
    for unit, (cells, area, wns) in units.items():
        lines.append(f"{unit:5} {cells:>10} {area:>11.1f} {wns:>8.1f}")
    lines.append(f"{'total':5} {sum(u[0] for u in units.values()):>10} {sum(u[1] for u in units.values()):>11.1f}")

    lines += ["", "Ten worst endpoints", ""]
    for slack, name, endpoint in sorted(endpoints)[:10]:
        lines.append(f"{slack:>8.1f}  {name:16} {endpoint}")
    if missing:
        lines += ["", "Blocks without results: " + " ".join(missing)]

    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
