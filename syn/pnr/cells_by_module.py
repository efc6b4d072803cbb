#!/usr/bin/env python3
"""Cells of a unit by instance, from a Yosys stat report of a hierarchical run."""

import re
import sys

BLOCK = re.compile(r"^=== (\S+)( hierarchy)? ===$")
ROW = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")


def parse(path):
    modules = {}
    name = None
    for line in open(path):
        header = BLOCK.match(line.strip())
        if header and header.group(1) == "design":
            break
        if header:
            name = header.group(1)
            modules[name] = {"cells": 0, "flops": 0, "macros": 0, "children": []}
            continue
        if name is None:
            continue
        row = ROW.match(line.rstrip())
        if not row:
            continue
        count, kind = int(row.group(1)), row.group(3)
        if kind in ("cells", "submodules", "wires", "ports"):
            continue
        if kind.endswith("_ASAP7_75t_R"):
            modules[name]["cells"] += count
            if kind.startswith(("DFF", "DHL", "DLL", "ASYNC_DFF")):
                modules[name]["flops"] += count
        elif kind.startswith(("fakeram7_", "fakeregfile_")):
            modules[name]["macros"] += count
        else:
            modules[name]["children"].append((kind, count))
    return modules


def totals(modules, name, memo):
    if name not in memo:
        own = modules[name]
        cells, flops, macros = own["cells"], own["flops"], own["macros"]
        for child, count in own["children"]:
            if child in modules:
                sub = totals(modules, child, memo)
                cells += count * sub[0]
                flops += count * sub[1]
                macros += count * sub[2]
        memo[name] = (cells, flops, macros)
    return memo[name]


def short(name):
    return name.split("$", 1)[0]


def main(path, top):
    modules = parse(path)
    tops = [m for m in modules if m == top or m.startswith(top + "$")]
    if len(tops) != 1:
        print(f"[cells] top {top} not found once in {path}")
        return 1
    memo = {}
    cells, flops, macros = totals(modules, tops[0], memo)
    print(f"{'instance':48} {'cells':>8} {'flops':>7} {'macros':>6} {'share':>6}")
    print(f"{top:48} {cells:8} {flops:7} {macros:6} {100.0:6.1f}")
    own = modules[tops[0]]
    print(f"{'  (own logic)':48} {own['cells']:8} {own['flops']:7} {own['macros']:6} "
          f"{100.0 * own['cells'] / cells:6.1f}")

    # List each child module once with its instance count, then the largest parts of one instance
    groups = {}
    for child, count in own["children"]:
        if child in modules:
            groups.setdefault(short(child), []).append((child, count))
    for key, members in sorted(groups.items(),
                               key=lambda g: -sum(c * totals(modules, m, memo)[0] for m, c in g[1])):
        instances = sum(count for _, count in members)
        group = [sum(count * totals(modules, m, memo)[i] for m, count in members) for i in range(3)]
        label = f"  {instances} x {key}" if instances > 1 else "  " + members[0][0].split("$", 1)[-1]
        print(f"{label:48} {group[0]:8} {group[1]:7} {group[2]:6} {100.0 * group[0] / cells:6.1f}")
        largest = max(members, key=lambda m: totals(modules, m[0], memo)[0])[0]
        parts = {}
        for grandchild, gcount in modules[largest]["children"]:
            if grandchild not in modules:
                continue
            sub = totals(modules, grandchild, memo)
            entry = parts.setdefault(short(grandchild), [0, 0, 0, 0])
            entry[0] += gcount
            for i in range(3):
                entry[i + 1] += gcount * sub[i]
        for part, (count, pcells, pflops, pmacros) in sorted(parts.items(), key=lambda p: -p[1][1]):
            label = f"    {count} x {part}" + (" (each)" if instances > 1 else "")
            print(f"{label:48} {pcells:8} {pflops:7} {pmacros:6} {100.0 * pcells / cells:6.1f}")
    print(f"[cells] {top}: {cells} cells, {flops} flops, {macros} macros")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
