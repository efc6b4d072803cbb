#!/usr/bin/env bash
# Unit netlist under its own testbench
set -euo pipefail

unit="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "${TERM}" = "dumb" ]; then
  export TERM=xterm
fi

row=$(awk -v u="${unit}" '$1 == u {print; exit}' syn/gls/units.txt)
if [ -z "${row}" ]; then
  echo "[gls] unknown unit ${unit}, see syn/gls/units.txt"
  exit 1
fi
read -r _ modules param_sets tb_top tb_files known _ <<< "${row}"
for tool in yosys iverilog vvp python3; do
  command -v "${tool}" > /dev/null || { echo "[gls] ${tool} not on PATH"; exit 1; }
done

flow_home="${FLOW_HOME:-/opt/orfs/flow}"
libdir="${flow_home}/platforms/asap7/lib/NLDM"
cell_dir="${flow_home}/platforms/asap7/verilog/stdcell"
out="build/gls/${unit}"
period=2500
# Keep the netlists of an earlier run when GLS_REUSE=1
if [ "${GLS_REUSE:-0}" = "1" ]; then
  rm -rf "${out}/sim" "${out}/reset" "${out}/lib"
else
  rm -rf "${out}"
fi
mkdir -p "${out}/lib" "${out}/sim" "${out}/reset"
summary="${out}/summary.txt"

# Record a failure in the summary before leaving
fail() {
  echo "[gls] ${unit}: FAIL, $1"
  echo "unit=${unit} result=fail reason=\"$1\" cells=${total_cells:-?} flops=${total_flops:-?}" > "${summary}"
  exit 1
}

# Check that the cell models start every flop at X
models=$(ls "${cell_dir}"/*RVT*.v "${cell_dir}"/empty.v 2> /dev/null || true)
[ -n "${models}" ] || fail "no cell models in ${cell_dir}"
if grep -l "^\s*initial\b" ${models} > /dev/null; then
  fail "a cell model holds an initial statement"
fi

# Unpack the slow corner libraries
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
            SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src="${libdir}/asap7sc7p5t_${name}.lib"
  dst="${out}/lib/asap7sc7p5t_${name}.lib"
  if [ -f "${src}.gz" ]; then
    gunzip -c "${src}.gz" > "${dst}"
  elif [ -f "${src}" ]; then
    cp "${src}" "${dst}"
  else
    fail "missing liberty ${src}"
  fi
  libs+=("${dst}")
done
macro_libs=("${libdir}"/fakeram7_*.lib)
macro_names=()
for lib in "${macro_libs[@]}"; do
  macro_names+=("$(basename "${lib}" .lib)")
done
libargs=""
for lib in "${libs[@]}" "${macro_libs[@]}"; do
  libargs="${libargs} -liberty ${lib}"
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
files=$(grep -v '^\s*//' rtl/mld_top.f | grep -v '^\s*$' | tr '\n' ' ')
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "${out}/abc.constr"

# Model the macros for simulation
python3 scripts/gls_fakeram.py "${out}/sim/fakeram_models.v" "${macro_names[@]}" ||
  fail "fakeram models not written"

# Give the testbenches a time unit, as the cell models carry their own
printf '`timescale 1ns / 1ps\n' > "${out}/sim/timescale.v"

# Synthesize every module at every parameter set
total_cells=0
total_flops=0
netlists=()
for module in ${modules//,/ }; do
  shim_args=()
  index=0
  for params in ${param_sets//;/ }; do
    name="${module}_${index}"
    slang_args="-I rtl/include -D SYNTHESIS -D MLD_ASAP7_MACROS --ignore-assertions --top ${module}"
    if [ "${params}" != "-" ]; then
      for p in ${params//,/ }; do
        slang_args="${slang_args} -G ${p}"
      done
    fi
    for macro in "${macro_names[@]}"; do
      slang_args="${slang_args} --blackboxed-module ${macro}"
    done
    cat > "${out}/${name}.ys" <<YS
read_liberty -lib ${macro_libs[*]}
read_slang ${slang_args} ${files}
hierarchy -check -top ${module}
proc
setattr -set keep 1 a:keep %ci1:+[Q] t:\$*dff* %i
synth -flatten -noshare -top ${module}
splitnets
rename -wire -suffix _reg t:*DFF*
dfflibmap ${libargs} ${dont_use}
abc -D ${period} -constr ${out}/abc.constr ${libargs} ${dont_use}
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
tee -o ${out}/${name}.cells.rpt stat ${libargs}
write_verilog -noattr -noexpr ${out}/${name}.v
YS
    if [ "${GLS_REUSE:-0}" = "1" ] && [ -s "${out}/${name}.v" ] && [ -s "${out}/${name}.time" ]; then
      echo "[gls] ${unit}: reusing the netlist of ${module} ${params}"
    else
      echo "[gls] ${unit}: synthesizing ${module} ${params}"
      synth_start=$(date +%s)
      if ! (ulimit -v 6000000; yosys -q -l "${out}/${name}.yosys.log" -s "${out}/${name}.ys" > /dev/null 2>&1); then
        grep -iE "error" "${out}/${name}.yosys.log" | head -10
        fail "yosys failed on ${module} ${params}, see ${out}/${name}.yosys.log"
      fi
      echo $(( $(date +%s) - synth_start )) > "${out}/${name}.time"
    fi
    cells=$(awk '/cells$/ {print $1; exit} /Number of cells/ {print $NF; exit}' "${out}/${name}.cells.rpt")
    [ -n "${cells}" ] || fail "cell count missing in ${out}/${name}.cells.rpt"
    echo "[gls] ${unit}: ${module} ${params}: ${cells} cells, synthesized in $(cat "${out}/${name}.time") s"
    synth_s=$(( ${synth_s:-0} + $(cat "${out}/${name}.time") ))
    total_cells=$(( total_cells + cells ))
    shim_args+=("${out}/${name}.v:${params}")
    index=$(( index + 1 ))
  done

  # Rename the netlists and write the module that selects one by parameters
  python3 scripts/gls_shim.py "${module}" "${out}/sim" "${known}" "${shim_args[@]}" | tee "${out}/${module}_shim.log" ||
    fail "shim for ${module} not written"
  # Check every netlist out of reset with its inputs held at zero
  for netlist in "${out}/sim/${module}"__gl*.v; do
    renamed=$(basename "${netlist}" .v)
    set +e
    python3 scripts/gls_reset_tb.py "${netlist}" "${renamed}" "${out}/reset/${renamed}_tb.v" > "${out}/${renamed}_reset.log"
    rc=$?
    set -e
    if [ "${rc}" -eq 2 ]; then
      cat "${out}/${renamed}_reset.log"
      continue
    fi
    [ "${rc}" -eq 0 ] || fail "reset testbench for ${renamed} not written"
    iverilog -g2012 -gno-specify -o "${out}/reset/${renamed}.vvp" -s gls_reset_tb "${out}/sim/timescale.v" \
      "${out}/reset/${renamed}_tb.v" "${netlist}" "${out}/sim/fakeram_models.v" ${models} \
      > "${out}/${renamed}_reset_compile.log" 2>&1 || fail "reset testbench for ${renamed} does not compile"
    reset_start=$(date +%s)
    vvp -n "${out}/reset/${renamed}.vvp" >> "${out}/${renamed}_reset.log" 2>&1 || true
    reset_s=$(( ${reset_s:-0} + $(date +%s) - reset_start ))
    grep -E "^\[reset\]|ERROR" "${out}/${renamed}_reset.log" | head -20
    if ! grep -q "^TEST PASSED" "${out}/${renamed}_reset.log"; then
      reset_failures="${reset_failures:-}${renamed} "
    fi
  done

  flops=$(awk '{for (i = 1; i <= NF; i++) if ($i == "flops") s += $(i - 1)} END {print s + 0}' "${out}/${module}_shim.log")
  total_flops=$(( total_flops + flops ))
  netlists+=("${out}/sim/${module}_shim.v" "${out}/sim/${module}"__gl*.v)
done

# Prepare the stimulus files some testbenches read
tb_args=()
plusargs=()
case "${unit}" in
  chk)
    python3 dv/chk/mld_chk_gen.py --dcols 8 --rows 8 --seed 1 --out "${out}/tiles" > /dev/null
    python3 dv/chk/mld_chk_cmp_gen.py --seed 1 --out "${out}/cmp.vec" > /dev/null
    tb_args=(-P"${tb_top}".ROWS=8 -P"${tb_top}".DCOLS=8)
    plusargs=(+stim="${out}/tiles.stim" +exp="${out}/tiles.exp" +cmp="${out}/cmp.vec")
    ;;
  acc)
    tb_args=(-P"${tb_top}".ROWS=8 -P"${tb_top}".DCOLS=8)
    ;;
  rcv | saf)
    tb_args=(-P"${tb_top}".ROWS=8 -P"${tb_top}".DCOLS=8 -P"${tb_top}".SPM_KIB=64 -P"${tb_top}".AW=40)
    ;;
  cmd)
    mkdir -p "${out}/case"
    python3 dv/cmd/gen_cmd_cases.py 8 8 64 "${out}/case" > /dev/null
    tb_args=(-P"${tb_top}".ROWS=8 -P"${tb_top}".DCOLS=8 -P"${tb_top}".SPM_KIB=64 -P"${tb_top}".AW=40)
    plusargs=(+cases="${out}/case")
    ;;
esac

# Report both checks in the summary before leaving
finish() {
  local result=pass
  if [ -n "${reset_failures:-}" ] || [ "${test_result}" != "pass" ]; then
    result=fail
  fi
  echo "unit=${unit} result=${result} test=${test_result} reset_failures=\"${reset_failures:-}\"" \
    "cells=${total_cells} flops=${total_flops} synth_s=${synth_s} reset_s=${reset_s:--} sim_s=${sim_s:--}" \
    "reason=\"${reason:-}\"" > "${summary}"
  echo "[gls] ${unit}: testbench ${test_result}${reason:+ (${reason})}, reset check ${reset_failures:+failed on }${reset_failures:-passed}"
  echo "[gls] ${unit}: ${total_cells} cells, ${total_flops} flops, synthesis ${synth_s} s, reset check ${reset_s:--} s, simulation ${sim_s:--} s"
  if [ "${result}" = "pass" ]; then
    echo "TEST PASSED"
    exit 0
  fi
  echo "TEST FAILED"
  exit 1
}

# Compile the testbench against the netlists and the cell models
echo "[gls] ${unit}: compiling ${tb_top} against ${total_cells} cells"
if ! iverilog -g2012 -gno-specify -Irtl/include -Idv/common -o "${out}/sim/gls.vvp" -s "${tb_top}" \
    "${tb_args[@]}" "${out}/sim/timescale.v" ${tb_files//,/ } "${netlists[@]}" "${out}/sim/fakeram_models.v" \
    ${models} > "${out}/compile.log" 2>&1; then
  grep -E "error|sorry" "${out}/compile.log" | grep -v "ifnone with an edge-sensitive path" | cut -d: -f3- |
    sed 's/ Try -g.*//' | sort | uniq -c | sort -rn | head -10
  test_result="not run"
  reason="iverilog cannot compile ${tb_top}"
  finish
fi

# Reject port mismatches, which would leave pins floating
if grep -qiE "port .* (size|width)|padding|unconnected|implicit" "${out}/compile.log"; then
  grep -iE "port .* (size|width)|padding|unconnected|implicit" "${out}/compile.log" | head
  test_result="not run"
  reason="port mismatch in ${out}/compile.log"
  finish
fi

# Run the testbench and require its own pass line
echo "[gls] ${unit}: simulating"
sim_start=$(date +%s)
set +e
vvp -n "${out}/sim/gls.vvp" "${plusargs[@]}" > "${out}/sim.log" 2>&1
rc=$?
set -e
sim_s=$(( $(date +%s) - sim_start ))
grep -E "^\[|ERROR|FAIL|PASS" "${out}/sim.log" | tail -15
test_result=pass
if [ "${rc}" -ne 0 ] || ! grep -q "^TEST PASSED" "${out}/sim.log"; then
  test_result=fail
  reason="testbench did not pass, exit code ${rc}"
elif grep -q "^\[gls\] ERROR" "${out}/sim.log"; then
  test_result=fail
  reason="unknown control outputs out of reset"
fi
finish
