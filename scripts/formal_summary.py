#!/usr/bin/env python3
"""Summarize SymbiYosys results and fail on any proof that did not pass."""
import pathlib
import re
import sys


def bounded(workdir):
    """Name the depth of a bounded run, which is no proof."""
    config = workdir / "config.sby"
    if not config.exists():
        return ""
    text = config.read_text()
    mode = re.search(r"^mode\s+(\w+)", text, re.M)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    if mode and mode.group(1) == "bmc":
        return f", bounded to {depth.group(1) if depth else 'the default'} cycles"
    return ""


def wall_seconds(workdir, fallback):
    """Read the wall-clock time of a run from its log, else keep the status field."""
    log = workdir / "logfile.txt"
    if log.exists():
        found = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log.read_text())
        if found:
            return found.group(1)
    return fallback


def main():
    build, names = pathlib.Path(sys.argv[1]), sys.argv[2:]
    if not names:
        print("[formal] no proofs registered")
        sys.exit(1)
    bad = []
    for name in names:
        status = build / name / "status"
        if not status.exists():
            print(f"[formal] {name}: no status file, the proof did not run")
            bad.append(name)
            continue
        fields = status.read_text().split()
        verdict = fields[0] if fields else "EMPTY"
        seconds = wall_seconds(build / name, fields[2] if len(fields) > 2 else "?")
        if verdict == "PASS":
            print(f"[formal] {name}: pass{bounded(build / name)} ({seconds} s)")
        else:
            # UNKNOWN, FAIL, ERROR and TIMEOUT are never a pass
            print(f"[formal] {name}: {verdict} ({seconds} s), see {build / name}/logfile.txt")
            bad.append(name)
    if bad:
        print(f"[formal] {len(bad)} of {len(names)} proofs did not pass: {' '.join(bad)}")
        sys.exit(1)
    print(f"[formal] {len(names)} proofs, all passed")


if __name__ == "__main__":
    main()
