#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import pathlib
import shutil
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
WAIVED = pathlib.Path("dv/mutants/waived.tsv")


def main():
    only = set(sys.argv[1:])
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    waived = {}
    if WAIVED.exists():
        for line in WAIVED.read_text().splitlines()[1:]:
            if line.strip():
                ident, reason = line.split("\t", 1)
                waived[ident] = reason
    survivors = []
    for ident, path, number, old, new, test in rows:
        if only and ident not in only:
            continue
        work = pathlib.Path("build/mutants") / ident
        if work.exists():
            shutil.rmtree(work)
        shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
        target = work / path
        lines = target.read_text().splitlines()
        index = int(number) - 1
        if index >= len(lines) or lines[index].strip() != old:
            print(f"[mutants] {ident}: line changed since the draw, not applied")
            survivors.append(ident)
            continue
        lines[index] = lines[index].replace(old, new)
        target.write_text("\n".join(lines) + "\n")
        print(f"[mutants] {ident}: {path}:{number} running {test}")
        subprocess.run(["make", "--no-print-directory", f"test-{test}"], cwd=work,
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
        result = work / "build/results" / test
        state = result.read_text().strip() if result.exists() else "missing"
        log = work / "build/logs" / f"{test}.log"
        built = log.exists() and "%Error" not in log.read_text(errors="replace")
        if state == "fail" and built:
            print(f"[mutants] {ident}: killed")
        elif ident in waived:
            print(f"[mutants] {ident}: survived, waived ({waived[ident]})")
        else:
            print(f"[mutants] {ident}: SURVIVED ({state}, built={built})")
            survivors.append(ident)
        shutil.rmtree(work)
    if survivors:
        print(f"[mutants] survivors: {' '.join(survivors)}")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
