#!/usr/bin/env python3
"""Prove with eqy that a planted test bug cannot be seen at the ports of its module."""
import pathlib
import shutil
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
EQUIVALENT = pathlib.Path("dv/mutants/equivalent.tsv")
WORK = pathlib.Path("build/mutants_eqy")
SOURCES = pathlib.Path("rtl/mld_top.f")


def sources():
    lines = [line.strip() for line in SOURCES.read_text().splitlines()]
    return [line for line in lines if line and not line.startswith("//")]


def locate(lines, number, old):
    # Find the drawn line near its recorded number, because later edits move lines
    for distance in range(0, 200):
        for candidate in (number - 1 - distance, number - 1 + distance):
            if 0 <= candidate < len(lines) and lines[candidate].strip() == old:
                return candidate
    return None


def unmatched(ident):
    # Names that the change leaves different but that reach no output, such as a loop variable
    if not EQUIVALENT.exists():
        return []
    for line in EQUIVALENT.read_text().splitlines()[1:]:
        fields = line.split("\t")
        if fields[0] == ident and fields[1] != "-":
            return fields[1].split(",")
    return []


def prove(row):
    ident, path, number, old, new, _ = row
    work = WORK / ident
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # Write the changed copy of the file next to the proof
    lines = pathlib.Path(path).read_text().splitlines()
    index = locate(lines, int(number), old)
    if index is None:
        return f"{path}: the drawn line is gone"
    lines[index] = lines[index].replace(old, new)
    changed = work / pathlib.Path(path).name
    changed.write_text("\n".join(lines) + "\n")

    # Compare the module with its changed copy, both elaborated at their default parameters
    root = pathlib.Path.cwd()
    module = pathlib.Path(path).stem
    gold = " ".join(str(root / name) for name in sources())
    gate = " ".join(str(changed.resolve()) if name == path else str(root / name) for name in sources())
    include = root / "rtl/include"
    names = unmatched(ident)
    matches = "[match *]\n" + "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n" for name in names) + "\n" if names else ""
    config = work / f"{ident}.eqy"
    config.write_text(f"""[gold]
read_slang -I {include} --top {module} {gold}
prep -top {module}

[gate]
read_slang -I {include} --top {module} {gate}
prep -top {module}

{matches}[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
""")
    result = subprocess.run(["eqy", "-f", config.name], cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return None
    return f"not proven, see {work / 'eqy.log'}"


def main():
    only = set(sys.argv[1:])
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    rows = [row for row in rows if row[0] in only]
    if not rows:
        print("[eqy] name the rows to prove")
        sys.exit(1)
    failed = False
    for row in rows:
        print(f"[eqy] {row[0]}: {row[1]}:{row[2]}", flush=True)
        error = prove(row)
        if error:
            failed = True
            print(f"[eqy] {row[0]}: {error}", flush=True)
        else:
            print(f"[eqy] {row[0]}: proven equivalent", flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
