#!/usr/bin/env bash
# Reduced top level on unit netlists
set -euo pipefail

# Read the whole script before running, so an edit cannot reach a running job
{
test_name="${1:-smoke_2x2}"
seed="${2:-11}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
export TMPDIR=/tmp
out="build/gls/top"
summary="${out}/summary.txt"
table=syn/gls/top_units.txt
mkdir -p "${out}"
rm -f "${summary}"

fail() {
  echo "[gls] top: FAIL, $1"
  echo "unit=top result=fail test=\"${test_result:-not run}\" cells=${total_cells:-?} flops=${total_flops:-?}" \
    "build_s=${build_s:--} build_mb=${build_mb:--} sim_s=${sim_s:--} reason=\"$1\"" > "${summary}"
  echo "TEST FAILED"
  exit 1
}

peak_mb() {
  awk -F: '/Maximum resident set size/ {printf "%d", $2 / 1024}' "$1"
}

# Synthesize every unit at the parameters that mld_top passes it. The unit
# runs have checked the same netlists out of reset, so the check is left to
# GLS_RESET_CHECK.
total_cells=0
total_flops=0
netlists=()
for unit in $(awk '!/^#/ && NF {print $1}' "${table}"); do
  GLS_TABLE="${table}" GLS_NETLIST_ONLY=1 GLS_RESET_CHECK="${GLS_RESET_CHECK:-0}" \
    syn/gls/gls_unit.sh "${unit}" || fail "no netlist for ${unit}, see build/gls/${unit}"
  line=$(cat "build/gls/${unit}/summary.txt")
  cells=$(sed -n 's/.* cells=\([0-9]*\).*/\1/p' <<< "${line}")
  flops=$(sed -n 's/.* flops=\([0-9]*\).*/\1/p' <<< "${line}")
  total_cells=$(( total_cells + cells ))
  total_flops=$(( total_flops + flops ))
  mapfile -t unit_netlists < "build/gls/${unit}/verilator_netlists.txt"
  netlists+=("${unit_netlists[@]}")
done
echo "[gls] top: ${total_cells} cells and ${total_flops} flops in the unit netlists"

# Keep mld_top and the modules it holds beside the units in RTL
rtl_files=$(grep -v '^\s*//' rtl/mld_top.f | grep -E '^rtl/(common|top)/' | tr '\n' ' ')
cell_models="build/gls/top_cmd/cells/asap7_cells.v"
# The unit netlists have their cells written as logic unless GLS_FLAT=0
if [ "${GLS_FLAT:-1}" = "1" ]; then
  cell_models=""
fi
fakeram="build/gls/top_cmd/sim/fakeram_models.v"

# Leave out the forced safety monitor faults, as they name registers inside
# the units that the netlists no longer have
tb_sv="dv/common/mld_tb_pkg.sv dv/common/mld_axil_if.sv dv/common/mld_axi_mem.sv dv/top/mld_top_if.sv
  dv/top/mld_top_tb_pkg.sv dv/top/mld_top_tb.sv"
tb_c="dv/common/mld_tb_mem.c dv/common/mld_tb_sb.c dv/common/mld_tb_gen.c
  $(ls dv/model/mld_model*.c | grep -v '_dpi\.c$' | tr '\n' ' ')"

# Give the shims their 10 ps output delay in ns, and the testbench its ps
printf '`timescale 1ps / 1ps\n' > "${out}/timescale_ps.v"
printf '`timescale 1ns / 1ps\n' > "${out}/timescale_ns.v"
printf '`verilator_config\nno_inline -module "*_ASAP7_75t_R"\n' > "${out}/cells.vlt"

# Build under a cap on virtual memory, as the machine is shared
echo "[gls] top: building mld_top_tb in Verilator against ${total_cells} cells"
mem_mb="${GLS_MEM_MB:-7000}"
rm -rf "${out}/vl"
build_start=$(date +%s)
set +e
(ulimit -v $(( mem_mb * 1024 )); exec /usr/bin/time -v -o "${out}/verilator_build.time" \
  "${VERILATOR:-verilator}" --binary --timing --assert -Wno-fatal -Irtl/include -Idv/common -Idv/top \
  --x-assign unique --x-initial unique -j "${JOBS:-2}" --build-jobs "${JOBS:-2}" \
  --output-split 20000 --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=${GLS_OPT:--O0} OPT_SLOW=-O0" \
  -CFLAGS "-I${root}/dv/model" --top-module mld_top_tb -GROWS=8 -GDCOLS=8 -GSPM_KIB=64 -GAW=40 \
  --Mdir "${out}/vl" -o Vmld_top_tb "${out}/cells.vlt" "${out}/timescale_ps.v" ${tb_sv} ${rtl_files} \
  "${out}/timescale_ns.v" "${netlists[@]}" "${fakeram}" ${cell_models} ${tb_c}) \
  > "${out}/verilator_build.log" 2>&1
rc=$?
set -e
build_s=$(( $(date +%s) - build_start ))
build_mb=$(peak_mb "${out}/verilator_build.time")
echo "[gls] top: Verilator build ended with code ${rc} after ${build_s} s, peak ${build_mb} MB"
if [ "${rc}" -ne 0 ]; then
  grep -E "^%Error" "${out}/verilator_build.log" | head -10
  if grep -qiE "bad_alloc|cannot allocate|out of memory|virtual memory exhausted" "${out}/verilator_build.log"; then
    fail "Verilator build needs more than ${mem_mb} MB"
  fi
  fail "Verilator cannot build mld_top_tb, see ${out}/verilator_build.log"
fi

# Run the test from random flop values
echo "[gls] top: running ${test_name}, seed ${seed}"
sim_start=$(date +%s)
set +e
/usr/bin/time -v -o "${out}/verilator_sim.time" timeout "${GLS_TIMEOUT:-3600}" stdbuf -oL \
  "${out}/vl/Vmld_top_tb" +test="${test_name}" +seed="${seed}" +verilator+rand+reset+2 +verilator+seed+"${seed}" \
  > "${out}/sim.log" 2>&1
rc=$?
set -e
sim_s=$(( $(date +%s) - sim_start ))
tail -5 "${out}/sim.log"
test_result=pass
if [ "${rc}" -eq 124 ]; then
  fail "simulation timed out after ${GLS_TIMEOUT:-3600} s"
elif [ "${rc}" -ne 0 ] || ! grep -q "^TEST PASSED" "${out}/sim.log"; then
  test_result=fail
  fail "top_${test_name} did not pass on the netlists, exit code ${rc}"
fi
echo "unit=top result=pass test=\"${test_name}\" cells=${total_cells} flops=${total_flops}" \
  "build_s=${build_s} build_mb=${build_mb} sim_s=${sim_s} reason=\"\"" > "${summary}"
echo "[gls] top: ${total_cells} cells, Verilator build ${build_s} s (${build_mb} MB), simulation ${sim_s} s"
echo "TEST PASSED"
exit 0
}
