#!/usr/bin/env python3
"""Drop the parameters of block instances from a shell netlist."""

import re
import sys


def main(path, names):
    text = open(path).read()
    pattern = r"(\n\s*(?:%s)\s*)#\(\n(?:\s*\.\w+\([^\n]*\),?\n)*\s*\)" % "|".join(map(re.escape, names))
    text, count = re.subn(pattern, r"\1", text)
    left = len(re.findall(r"\n\s*(?:%s)\s*#\(" % "|".join(map(re.escape, names)), text))
    open(path, "w").write(text)
    print(f"[pnr] removed parameters from {count} block instances, {left} left")
    return 1 if left else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
