#!/usr/bin/env python3
"""Compare test results with the README's known-issues list."""
import pathlib
import re
import sys


def known_failures(readme):
    text = pathlib.Path(readme).read_text()
    section = re.search(r"^## Known issues\n(.*?)(?=^## |\Z)", text, re.S | re.M)
    if not section:
        return set()
    return set(re.findall(r"^- `test:([\w.-]+)`", section.group(1), re.M))


def main():
    results, readme, tests = sys.argv[1], sys.argv[2], sys.argv[3:]
    known = known_failures(readme)
    bad = []
    for name in tests:
        path = pathlib.Path(results) / name
        state = path.read_text().strip() if path.exists() else "missing"
        if state == "pass":
            if name in known:
                print(f"[summary] {name}: pass (listed as a known issue, remove it from the list)")
                bad.append(name)
            else:
                print(f"[summary] {name}: pass")
        elif name in known:
            print(f"[summary] {name}: {state}, known issue")
        else:
            print(f"[summary] {name}: {state}")
            bad.append(name)
    if not tests:
        print("[summary] no tests registered")
        sys.exit(1)
    if bad:
        print(f"[summary] {len(bad)} unexpected result(s): {' '.join(bad)}")
        sys.exit(1)
    print(f"[summary] {len(tests)} tests, all as expected")


if __name__ == "__main__":
    main()
