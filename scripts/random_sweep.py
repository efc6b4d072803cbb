#!/usr/bin/env python3
"""Run a range of seeds of one top-level test, several at a time."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

ERROR_LINE = re.compile(r"ERROR|Error|FAILED|(?<!non-)fatal|Assertion|WATCHDOG")


def first_error(log):
    for line in log.read_text(errors="replace").splitlines():
        if ERROR_LINE.search(line):
            return line.strip()
    return "no error line in the log"


def run_seed(args, seed):
    name = f"{args.test}_{seed}" + (f"_{args.jobs}" if args.jobs else "")
    log = pathlib.Path(args.out) / f"{name}.log"
    command = [args.binary, f"+test={args.test}", f"+seed={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}"] + ([f"+jobs={args.jobs}"] if args.jobs else []) + args.plusarg
    start = time.time()
    with log.open("w") as out:
        try:
            rc = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            rc = None
    seconds = time.time() - start

    # Count a seed as passed only with a zero exit and its pass line
    passed = rc == 0 and any(line.startswith("TEST PASSED") for line in log.read_text(errors="replace").splitlines())
    if passed:
        why = ""
    elif rc is None:
        why = f"time-out after {args.timeout} s"
    elif rc < 0:
        why = f"killed by signal {-rc}: {first_error(log)}"
    elif rc == 0:
        why = "exit 0 without the pass line"
    else:
        why = f"rc={rc}: {first_error(log)}"
    return seed, passed, seconds, why, log


def run_seed_report(args, seed, lock):
    result = run_seed(args, seed)
    seed, passed, seconds, why, log = result
    with lock:
        if passed:
            print(f"[sweep] seed {seed}: pass ({seconds:.0f} s)", flush=True)
        else:
            print(f"[sweep] seed {seed}: FAIL ({seconds:.0f} s) {why}", flush=True)
    return result



def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("binary")
    parser.add_argument("first", type=int)
    parser.add_argument("last", type=int)
    parser.add_argument("--jobs", type=int, help="jobs per seed (+jobs)")
    parser.add_argument("--test", default="random")
    parser.add_argument("--par", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per seed in seconds")
    parser.add_argument("--out", default="build/sweep")
    parser.add_argument("--plusarg", action="append", default=[], help="extra plusarg for every run")
    args = parser.parse_args()

    seeds = list(range(args.first, args.last + 1))
    if not seeds:
        sys.exit(f"[sweep] empty seed range {args.first} to {args.last}")
    pathlib.Path(args.out).mkdir(parents=True, exist_ok=True)
    jobs = f", {args.jobs} jobs each" if args.jobs else ""
    print(f"[sweep] {args.test}: seeds {args.first} to {args.last}{jobs}, {args.par} at a time, logs in {args.out}",
          flush=True)

    # Report each seed as it ends
    results = []
    lock = threading.Lock()
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.par)) as pool:
        for seed, passed, seconds, why, log in pool.map(lambda s: run_seed_report(args, s, lock), seeds):
            results.append((seed, passed, seconds, why, log))
    failed = [r for r in results if not r[1]]

    # Write the summary in seed order
    summary = pathlib.Path(args.out) / f"summary_{args.test}_{args.first}_{args.last}.txt"
    with summary.open("w") as out:
        for seed, passed, seconds, why, log in sorted(results):
            out.write(f"{seed} {'pass' if passed else 'FAIL'} {seconds:.0f}s {log} {why}\n")
        out.write(f"total {len(results)} seeds, {len(results) - len(failed)} passed, {len(failed)} failed,"
                  f" {time.time() - start:.0f} s\n")
    print(f"[sweep] {len(results)} seeds, {len(results) - len(failed)} passed, {len(failed)} failed"
          f" in {time.time() - start:.0f} s", flush=True)
    if failed:
        print(f"[sweep] failing seeds: {' '.join(str(r[0]) for r in sorted(failed))}")
    print(f"[sweep] summary in {summary}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
