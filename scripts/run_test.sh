#!/usr/bin/env bash
# Run one test command and record its result
set -u
name="$1"
shift
mkdir -p build/results build/logs
log="build/logs/${name}.log"
echo "[test] ${name}: start"
start=$(date +%s)
if "$@" > "${log}" 2>&1; then
  rc=0
else
  rc=$?
fi
# Require an explicit pass line so that a silent exit is never a pass
if [ "${rc}" -eq 0 ] && grep -q "^TEST PASSED" "${log}"; then
  echo pass > "build/results/${name}"
  echo "[test] ${name}: pass ($(( $(date +%s) - start )) s)"
else
  echo fail > "build/results/${name}"
  echo "[test] ${name}: FAIL rc=${rc} ($(( $(date +%s) - start )) s), last lines of ${log}:"
  tail -n 15 "${log}" | sed 's/^/    /'
  exit 1
fi
