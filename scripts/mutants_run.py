#!/usr/bin/env python3
"""Apply each planted test bug of the table to a copy of the tree and run its test."""
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
EQUIVALENT = pathlib.Path("dv/mutants/equivalent.tsv")
README = pathlib.Path("README.md")
# A longer limit may be set for a run against another test, whose build can take longer
WALL_LIMIT = int(os.environ.get("MUTANT_LIMIT", "600"))


def equivalent_rows():
    if not EQUIVALENT.exists():
        return set()
    return {line.split("\t")[0] for line in EQUIVALENT.read_text().splitlines()[1:] if line.strip()}


def known_survivors():
    text = README.read_text()
    section = re.search(r"^## Known issues\n(.*?)(?=^## |\Z)", text, re.S | re.M)
    if not section:
        return set()
    return set(re.findall(r"^- `mutant:(M\d+)`", section.group(1), re.M))


def locate(lines, number, old):
    # Find the drawn line near its recorded number, because later edits move lines
    index = number - 1
    for distance in range(0, 200):
        for candidate in (index - distance, index + distance):
            if 0 <= candidate < len(lines) and lines[candidate].strip() == old:
                return candidate
    return None


def run_one(group, test_override=None):
    # A row is one or more table lines with the same id, applied together
    ident, test = group[0][0], test_override or group[0][5]
    # Name the copy after the test too, so a run against another test can go beside the table's run
    work = pathlib.Path("build/mutants") / (f"{ident}-{test}" if test_override else ident)
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    places = []
    for _, path, number, old, new, _ in group:
        target = work / path
        lines = target.read_text().splitlines()
        index = locate(lines, int(number), old)
        if index is None:
            shutil.rmtree(work)
            return ident, "gone", f"{path}: line no longer present"
        lines[index] = lines[index].replace(old, new)
        target.write_text("\n".join(lines) + "\n")
        places.append(f"{path}:{index + 1}")
    path = places[0] if len(places) == 1 else " and ".join(places)
    env = dict(os.environ, JOBS="2")
    process = subprocess.Popen(["make", "--no-print-directory", f"test-{test}"], cwd=work, env=env,
                               stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                               start_new_session=True)
    try:
        process.wait(timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill, only the testbench's own watchdog is
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        shutil.rmtree(work, ignore_errors=True)
        return ident, "timeout", f"{path} ran past {WALL_LIMIT} s in {test}"
    result = work / "build/results" / test
    state = result.read_text().strip() if result.exists() else "missing"
    log = work / "build/logs" / f"{test}.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    # Count only compile errors, because a failing assertion also prints %Error at run time
    compile_error = re.search(r"^%Error: (?!.*(Assertion failed|Verilog \$stop|Verilog \$fatal))", text, re.M)
    built = not compile_error and not re.search(r"\.(cpp|h|c):\d+:\d+: error:", text)

    # Keep the test log beside the copies, so a kill can be traced to the failing check
    kept = pathlib.Path("build/mutants/logs") / f"{ident}-{test}.log"
    kept.parent.mkdir(parents=True, exist_ok=True)
    kept.write_text(text)
    shutil.rmtree(work)
    if state == "fail" and built:
        return ident, "killed", f"{path} by {test}"
    if not built:
        return ident, "no-build", f"{path} did not build"
    if ident in equivalent_rows():
        # A survivor listed as equivalent counts only while its proof still passes
        proof = subprocess.run([sys.executable, "scripts/mutants_eqy.py", ident], capture_output=True, text=True)
        lines = proof.stdout.strip().splitlines()
        verdict = lines[-1].split(": ", 1)[-1] if lines else "no proof output"
        if proof.returncode == 0:
            return ident, "equivalent", f"{path} passes {test}, {verdict}"
        return ident, "survived", f"{path} passes {test}, and its equivalence proof failed: {verdict}"
    return ident, "survived", f"{path} passes {test}"


def main():
    # Name rows to run only those, and --test NAME to run them against another test
    arguments = sys.argv[1:]
    test_override = None
    if "--test" in arguments:
        position = arguments.index("--test")
        test_override = arguments[position + 1]
        del arguments[position:position + 2]
    only = set(arguments)
    groups = {}
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            row = line.split("\t")
            groups.setdefault(row[0], []).append(row)
    rows = [group for ident, group in groups.items() if not only or ident in only]
    workers = int(os.environ.get("MUTANT_WORKERS", max(1, (os.cpu_count() or 2) // 2)))
    against = f" against {test_override}" if test_override else ""
    print(f"[mutants] {len(rows)} planted test bugs{against}, {workers} at a time", flush=True)
    known = known_survivors()
    unexpected = []
    counts = {"killed": 0, "equivalent": 0, "listed": 0}
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            for ident, state, detail in pool.map(lambda group: run_one(group, test_override), rows):
                note = ""
                if state in ("killed", "equivalent"):
                    counts[state] += 1
                    if ident in known:
                        note = " (listed as a known issue, remove it from the list)"
                elif ident in known:
                    counts["listed"] += 1
                    note = " (known issue)"
                else:
                    unexpected.append(ident)
                print(f"[mutants] {ident}: {state}, {detail}{note}", flush=True)
    finally:
        # Print the counts on every run, also when a row fails or the run is stopped
        other = len(rows) - sum(counts.values())
        print(f"[mutants] {len(rows)} rows: {counts['killed']} killed, {counts['equivalent']} proven equivalent, "
              f"{counts['listed']} waived or listed survivors, {other} other", flush=True)
    if unexpected:
        print(f"[mutants] unexpected: {' '.join(unexpected)}")
        sys.exit(1)
    print("[mutants] every planted test bug killed, proven equivalent or listed")


if __name__ == "__main__":
    main()
