#!/usr/bin/env python3
"""Drop the parameters of block instances from a shell netlist."""

import pathlib
import re
import sys

# A block instance as Yosys writes it, with its parameter list
INSTANCE = r"(\n\s*{name}\s*)#\(\n((?:\s*\.\w+\([^\n]*\),?\n)*)\s*\)(\s*\S+)"


def number(text):
    """Value of a Verilog constant such as 32'b101 or 7."""
    match = re.fullmatch(r"(?:\d+)?'s?([bdho])([0-9a-fA-F_]+)", text.strip())
    if not match:
        return int(text)
    base = {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(1)]
    return int(match.group(2).replace("_", ""), base)


def declared(src, top):
    """Parameters of the RTL module and their defaults (None where not a plain number)."""
    files = list(pathlib.Path(src).rglob(f"{top}.v"))
    if len(files) != 1:
        raise SystemExit(f"[pnr] {top}: expected one {top}.v under {src}, found {len(files)}")
    params = {}
    for name, default in re.findall(r"^\s*parameter\s+(?:integer\s+)?(\w+)\s*=\s*([^;,]+)",
                                    files[0].read_text(), re.M):
        params[name] = int(default) if default.strip().isdigit() else None
    return params


def main(path, src, blocks):
    text = open(path).read()
    failed = False
    for block in blocks:
        top, _, given = block.partition(":")
        routed = declared(src, top)
        for item in given.split(",") if given not in ("", "-") else []:
            name, value = item.split("=")
            routed[name] = int(value)
        pattern = INSTANCE.format(name=re.escape(top))

        # Check every instance against the parameters the block was routed with
        for match in re.finditer(pattern, text):
            values = dict(re.findall(r"\.(\w+)\(([^)]*)\)", match.group(2)))
            for name, expected in routed.items():
                if name not in values or expected is None or number(values[name]) != expected:
                    print(f"[pnr] {top}{match.group(3).rstrip()}: {name} is {values.get(name, 'unset')}, "
                          f"the routed block has {expected}")
                    failed = True

        # Strip them and count the instances left with and without parameters
        text, count = re.subn(pattern, r"\1\3", text)
        plain = len(re.findall(r"\n\s*%s\s+[^\s#(]+\s*\(" % re.escape(top), text))
        left = len(re.findall(r"\n\s*%s\s*#\(" % re.escape(top), text))
        print(f"[pnr] {top}: {plain} instances, parameters removed from {count}, {left} left")
        if plain == 0 or left:
            failed = True
    open(path, "w").write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2], sys.argv[3:]))
