#!/usr/bin/env python3
"""Prove that a planted test bug cannot be seen at the ports of its module."""
import pathlib
import shutil
import subprocess
import sys
import time

PROOF_LIMIT = 600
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


def listing(ident):
    # Method and unmatched names of a row of the equivalence table
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if fields[0] == ident:
                return fields[1], [] if fields[2] == "-" else fields[2].split(",")
    return "eqy", []


def changed_copy(row, work):
    ident, path, number, old, new, _ = row
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # Write the changed copy of the file next to the proof
    lines = pathlib.Path(path).read_text().splitlines()
    index = locate(lines, int(number), old)
    if index is None:
        return None
    lines[index] = lines[index].replace(old, new)
    changed = work / pathlib.Path(path).name
    changed.write_text("\n".join(lines) + "\n")
    return changed


def read_both(path, changed):
    root = pathlib.Path.cwd()
    gold = " ".join(str(root / name) for name in sources())
    gate = " ".join(str(changed.resolve()) if name == path else str(root / name) for name in sources())
    return f"read_slang -I {root / 'rtl/include'}", gold, gate


def prove_eqy(row, work, changed, names):
    ident, path = row[0], row[1]
    module = pathlib.Path(path).stem
    read, gold, gate = read_both(path, changed)

    # Compare the module with its changed copy, both elaborated at their default parameters
    matches = "[match *]\n" + "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n" for name in names) + "\n" if names else ""
    config = work / f"{ident}.eqy"
    config.write_text(f"""[gold]
{read} --top {module} {gold}
prep -top {module}

[gate]
{read} --top {module} {gate}
prep -top {module}

{matches}[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
""")
    try:
        result = subprocess.run(["eqy", "-f", config.name], cwd=work, capture_output=True, text=True,
                                timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        return f"eqy ran past {PROOF_LIMIT} s"
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return None
    return f"not proven, see {work / 'eqy.log'}"


def prove_miter(row, work, changed):
    path = row[1]
    module = pathlib.Path(path).stem
    read, gold, gate = read_both(path, changed)

    # Build the miter of both copies and reduce it to an AIG
    # Every register of both copies starts at zero and the reset input is free in every cycle,
    # because registers without a reset would otherwise start at unrelated values in the two copies.
    script = work / "miter.ys"
    script.write_text(f"""{read} --top {module} {gold}
prep -top {module} -flatten
rename {module} gold
design -stash gold
{read} --top {module} {gate}
prep -top {module} -flatten
rename {module} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
memory_map
opt_clean
setundef -zero -init
formalff -clk2ff
setundef -undriven -anyseq
opt -full
techmap
opt -fast
simplemap
dffunmap
aigmap
opt_clean
write_aiger -zinit miter.aig
""")
    build = subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return f"miter did not build, see {work / 'miter.log'}"

    # Prove that no output of the miter can differ, with signal correspondence and PDR
    try:
        result = subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; print_stats; fold; strash; dprove"],
                                cwd=work, capture_output=True, text=True, timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        return f"dprove ran past {PROOF_LIMIT} s"
    (work / "dprove.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Networks are equivalent" in result.stdout:
        return None
    return f"not proven, see {work / 'dprove.log'}"


def prove(row, forced=None):
    ident = row[0]
    work = WORK / (f"{ident}-{forced}" if forced else ident)
    changed = changed_copy(row, work)
    if changed is None:
        return f"{row[1]}: the drawn line is gone"
    method, names = listing(ident)
    method = forced or method
    if method == "miter":
        return prove_miter(row, work, changed)
    return prove_eqy(row, work, changed, names)


def main():
    # Take the method from the equivalence table, or from --method for a check on another row
    arguments = sys.argv[1:]
    forced = None
    if "--method" in arguments:
        position = arguments.index("--method")
        forced = arguments[position + 1]
        del arguments[position:position + 2]
    only = set(arguments)
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    rows = [row for row in rows if row[0] in only]
    if not rows:
        print("[proof] name the rows to prove")
        sys.exit(1)
    failed = False
    for row in rows:
        if sum(other[0] == row[0] for other in rows) > 1:
            # Both methods compare one changed file, so a row of several lines cannot be proven
            failed = True
            print(f"[proof] {row[0]}: changes several lines, which neither method handles", flush=True)
            break
        method = forced or listing(row[0])[0]
        print(f"[proof] {row[0]}: {row[1]}:{row[2]} by {method}", flush=True)
        start = time.monotonic()
        error = prove(row, forced)
        seconds = time.monotonic() - start
        if error:
            failed = True
            print(f"[proof] {row[0]}: {error} ({seconds:.0f} s)", flush=True)
        else:
            print(f"[proof] {row[0]}: proven equivalent ({seconds:.0f} s)", flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
