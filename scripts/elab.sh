#!/usr/bin/env bash
# Elaborate mld_top with Yosys and fail on latches, loops and driver faults
# Drivers are checked before any optimization, latches after dead logic is removed,
# so a loop variable that keeps its last value is not counted as a latch
set -euo pipefail
out="$1"
export TMPDIR=/tmp
files=$(grep -v '^\s*//' rtl/mld_top.f | grep -v '^\s*$' | tr '\n' ' ')
sizes="${ELAB_SIZES:-8:8:64}"
for size in ${sizes}; do
  set -- ${size//:/ }
  tag="r$1c$2"
  echo "[elab] rows=$1 dcols=$2 spm=$3 KiB"
  cat > "${out}/elab_${tag}.ys" <<YS
read_slang -I rtl/include --top mld_top -G ROWS=$1 -G DCOLS=$2 -G SPM_KIB=$3 -G AW=40 ${files}
hierarchy -check -top mld_top
proc
check -assert
opt_clean
tee -o ${out}/latches_${tag}.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
YS
  if ! yosys -q -l "${out}/elab_${tag}.log" -s "${out}/elab_${tag}.ys" > /dev/null; then
    echo "[elab] yosys failed for ${tag}, see ${out}/elab_${tag}.log"
    grep -iE "error|warning" "${out}/elab_${tag}.log" | head -20
    exit 1
  fi
  if [ ! -f "${out}/latches_${tag}.txt" ]; then
    echo "[elab] latch report missing for ${tag}"
    exit 1
  fi
  if grep -q '\$' "${out}/latches_${tag}.txt"; then
    echo "[elab] latches found in ${tag}:"
    cat "${out}/latches_${tag}.txt"
    exit 1
  fi
  echo "[elab] ${tag}: no latch, no loop, no undriven or multiply driven net"
done
