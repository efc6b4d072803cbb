#!/usr/bin/env bash
# Unit netlist under its own testbench
set -euo pipefail

# Read the whole script before running, so an edit cannot reach a running job
{
unit="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "${TERM}" = "dumb" ]; then
  export TERM=xterm
fi

table="${GLS_TABLE:-syn/gls/units.txt}"
row=$(awk -v u="${unit}" '$1 == u {print; exit}' "${table}")
if [ -z "${row}" ]; then
  echo "[gls] unknown unit ${unit}, see ${table}"
  exit 1
fi
read -r _ modules param_sets tb_top tb_files known icarus_tb _ <<< "${row}"
probes=$(awk -v u="${unit}" '$1 == u {printf "%s%s", sep, $2; sep = ","}' syn/gls/probes.txt)
for tool in yosys iverilog vvp python3 "${VERILATOR:-verilator}"; do
  command -v "${tool}" > /dev/null || { echo "[gls] ${tool} not on PATH"; exit 1; }
done

flow_home="${FLOW_HOME:-/opt/orfs/flow}"
libdir="${flow_home}/platforms/asap7/lib/NLDM"
cell_dir="${flow_home}/platforms/asap7/verilog/stdcell"
out="build/gls/${unit}"
period=2500
# Keep the netlists of an earlier run when GLS_REUSE=1
if [ "${GLS_REUSE:-0}" = "1" ]; then
  rm -rf "${out}/sim" "${out}/reset" "${out}/lib" "${out}/cells"
else
  rm -rf "${out}"
fi
mkdir -p "${out}/lib" "${out}/sim" "${out}/reset"
# GLS_SUMMARY names another summary file, so a separate reset check keeps the
# summary of the full run
summary="${out}/${GLS_SUMMARY:-summary.txt}"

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
macro_libs=("${libdir}"/fakeram7_*.lib "${libdir}"/fakeregfile_*.lib)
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

# Write the Verilator cell models from the same libraries and check them.
# With GLS_FLAT=1 (the default) Verilator gets every cell written out as its
# liberty logic instead, which it builds many times faster than 100,000 or so
# cell instances, and the flop chain is checked that way too.
flat="${GLS_FLAT:-1}"
python3 scripts/gls_cell_models.py "${out}/cells" "${libs[@]}" || fail "Verilator cell models not written"
verilator_models="${out}/cells/asap7_cells.v"
if [ "${flat}" = "1" ]; then
  python3 scripts/gls_flatten.py --check "${out}/flat_check" "${libs[@]}" || fail "cells written as logic fail the flop chain"
  verilator_models=""
fi

# Model the macros for simulation
python3 scripts/gls_fakeram.py "${out}/sim/fakeram_models.v" "${macro_names[@]}" ||
  fail "fakeram models not written"

# Give the testbenches a time unit, as the cell models carry their own
printf '`timescale 1ns / 1ps\n' > "${out}/sim/timescale.v"

# Synthesize every module at every parameter set
total_cells=0
total_flops=0
netlists=()
verilator_netlists=()
# A module written +NAME stays a black box inside the first module and runs
# as its own netlists, so a large unit is synthesized by its parts
boxed=()
boxed_args=()
for entry in ${modules//,/ }; do
  if [ "${entry#+}" != "${entry}" ]; then
    entry="${entry#+}"
    boxed+=("${entry%%:*}")
    first_set="${entry#*:}"
    first_set="${first_set%%;*}"
    first_set="${first_set//\//,}"
    boxed_args+=(--boxed "${entry%%:*}=$(tr ',' '\n' <<< "${first_set}" | cut -d= -f1 | paste -sd,)")
  fi
done
for entry in ${modules//,/ }; do
  entry="${entry#+}"
  # A module written as NAME:SETS keeps its own parameter sets, with / between
  # the parameters of a set as commas separate the modules
  module="${entry%%:*}"
  module_sets="${param_sets}"
  if [ "${entry}" != "${module}" ]; then
    module_sets="${entry#*:}"
    module_sets="${module_sets//\//,}"
  fi
  # Probes apply to the first module, the one under test
  module_probes=""
  if [ "${entry}" = "${modules%%,*}" ]; then
    module_probes="${probes}"
  fi
  keep_probes=""
  if [ -n "${module_probes}" ]; then
    keep_probes="flatten"
    for path in ${module_probes//,/ }; do
      [ "${path}" != "rams" ] || continue
      keep_probes="${keep_probes}"$'\n'"setattr -set keep 1 w:${path%%:*}"
    done
  fi
  shim_args=()
  index=0
  for params in ${module_sets//;/ }; do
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
    # Keep the port widths of every black box instance, as Yosys would
    # otherwise cut them to those of the first parameter set. The hierarchy
    # and check steps of synth are skipped for the same reason.
    hierarchy_args="-check -top ${module}"
    synth_run=""
    if [ "${entry}" = "${modules%%,*}" ] && [ "${#boxed[@]}" -gt 0 ]; then
      for part in "${boxed[@]}"; do
        slang_args="${slang_args} --blackboxed-module ${part}"
      done
      hierarchy_args="-check -keep_portwidths -top ${module}"
      synth_run=" -run coarse:check"
    fi
    # Reuse a netlist only when it was synthesized by the same script
    same_script=0
    if [ -f "${out}/${name}.ys" ]; then
      cp "${out}/${name}.ys" "${out}/${name}.ys.last"
    fi
    cat > "${out}/${name}.ys" <<YS
read_liberty -lib ${macro_libs[*]}
read_slang ${slang_args} ${files}
hierarchy ${hierarchy_args}
proc
${keep_probes}
setattr -set keep 1 a:keep %ci1:+[Q] t:\$*dff* %i
synth -flatten -noshare -top ${module}${synth_run}
splitnets
rename -wire -suffix _reg t:*DFF*
dfflibmap ${libargs} ${dont_use}
abc -D ${period} -constr ${out}/abc.constr ${libargs} ${dont_use}
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
tee -o ${out}/${name}.cells.rpt stat ${libargs}
write_verilog -noattr -noexpr ${out}/${name}.v
YS
    if [ -f "${out}/${name}.ys.last" ] && cmp -s <(sed 's#build/gls/[^/ ]*#OUT#g' "${out}/${name}.ys") \
        <(sed 's#build/gls/[^/ ]*#OUT#g' "${out}/${name}.ys.last"); then
      same_script=1
    fi
    if [ "${GLS_REUSE:-0}" = "1" ] && [ "${same_script}" = "1" ] && [ -s "${out}/${name}.v" ] && [ -s "${out}/${name}.time" ]; then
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
    # Stop on a cell port that synthesis resized, which would leave pins open
    if grep -q "Resizing cell port" "${out}/${name}.yosys.log"; then
      grep "Resizing cell port" "${out}/${name}.yosys.log" | head -5
      fail "yosys resized cell ports of ${module} ${params}, see ${out}/${name}.yosys.log"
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
  module_boxed=()
  if [ "${entry}" = "${modules%%,*}" ]; then
    module_boxed=("${boxed_args[@]}")
  fi
  python3 scripts/gls_shim.py --probes "${module_probes:--}" "${module_boxed[@]}" "${module}" "${out}/sim" "${known}" \
    "${shim_args[@]}" |
    tee "${out}/${module}_shim.log" || fail "shim for ${module} not written"
  # Check every netlist out of reset with its inputs held at zero, unless
  # GLS_RESET_CHECK=0 because its own unit run has checked the same netlist
  for netlist in "${out}/sim/${module}"__gl[0-9].v "${out}/sim/${module}"__gl[0-9][0-9].v; do
    [ -f "${netlist}" ] || continue
    [ "${GLS_RESET_CHECK:-1}" = "1" ] || continue
    renamed=$(basename "${netlist}" .v)
    # The reset testbench cannot load black boxes, whose netlists are checked on their own
    if [ "${entry}" = "${modules%%,*}" ] && [ "${#boxed[@]}" -gt 0 ]; then
      echo "[gls] ${renamed}: reset check left out, as it holds ${boxed[*]}"
      reset_skipped="${reset_skipped:-}${renamed} "
      continue
    fi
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
  # Give Verilator the netlists with their RAMs moved out where there are any
  netlists+=("${out}/sim/${module}_shim.v")
  verilator_netlists+=("${out}/sim/${module}_shim.v")
  for netlist in "${out}/sim/${module}"__gl[0-9].v "${out}/sim/${module}"__gl[0-9][0-9].v; do
    [ -f "${netlist}" ] || continue
    netlists+=("${netlist}")
    source_netlist="${netlist}"
    if [ -f "${netlist%.v}.rams.v" ]; then
      source_netlist="${netlist%.v}.rams.v"
    fi
    if [ "${flat}" = "1" ]; then
      python3 scripts/gls_flatten.py "${source_netlist%.v}.flat.v" "${source_netlist}" "${libs[@]}" ||
        fail "cells of $(basename "${source_netlist}") not written as logic"
      source_netlist="${source_netlist%.v}.flat.v"
    fi
    verilator_netlists+=("${source_netlist}")
  done
done

# Say when the reset check was left out, so a summary never shows it passed
reset_state=passed
if [ "${GLS_RESET_CHECK:-1}" != "1" ]; then
  reset_state="not run"
elif [ -n "${reset_failures:-}" ]; then
  reset_state=failed
elif [ -n "${reset_skipped:-}" ]; then
  reset_state="passed without ${reset_skipped% }"
fi

# Stop at the netlists when another flow runs them, listing them for Verilator
if [ "${GLS_NETLIST_ONLY:-0}" = "1" ]; then
  printf '%s\n' "${verilator_netlists[@]}" > "${out}/verilator_netlists.txt"
  result=pass
  [ -z "${reset_failures:-}" ] || result=fail
  echo "unit=${unit} result=${result} test=\"netlists only\" reset=\"${reset_state}\" reset_failures=\"${reset_failures:-}\"" \
    "cells=${total_cells} flops=${total_flops} synth_s=${synth_s} reset_s=${reset_s:--}" > "${summary}"
  echo "[gls] ${unit}: ${total_cells} cells, ${total_flops} flops, synthesis ${synth_s} s," \
    "reset check ${reset_failures:+failed on }${reset_failures:-${reset_state}}"
  [ "${result}" = "pass" ]
  exit
fi

# Prepare the stimulus files and seeds of the RTL unit tests
seed=1
params=()
plusargs=()
runner=()
case "${unit}" in
  common_secded)
    seed=11
    ;;
  common_fifo)
    seed=3
    ;;
  rcv)
    seed=3
    params=(ROWS=8 DCOLS=8 SPM_KIB=64 AW=40)
    ;;
  dma)
    seed=5
    ;;
  spm)
    seed=7
    ;;
  chk)
    python3 dv/chk/mld_chk_gen.py --dcols 8 --rows 8 --seed 1 --out "${out}/tiles" > /dev/null
    python3 dv/chk/mld_chk_cmp_gen.py --seed 1 --out "${out}/cmp.vec" > /dev/null
    params=(ROWS=8 DCOLS=8)
    plusargs=(+stim="${out}/tiles.stim" +exp="${out}/tiles.exp" +cmp="${out}/cmp.vec")
    ;;
  acc)
    python3 dv/acc/mld_acc_gen.py --dcols 8 --seed 1 --out "${out}/passes" > /dev/null
    python3 dv/acc/mld_acc_fadd_gen.py --seed 1 --out "${out}/fadd.vec" > /dev/null
    params=(ROWS=8 DCOLS=8)
    plusargs=(+stim="${out}/passes.stim" +exp="${out}/passes.exp" +fadd="${out}/fadd.vec")
    ;;
  saf)
    seed=4
    params=(ROWS=8 DCOLS=8 SPM_KIB=64 AW=40)
    ;;
  cmd)
    seed=23
    mkdir -p "${out}/case"
    python3 dv/cmd/gen_cmd_cases.py 8 8 64 "${out}/case" > /dev/null
    params=(ROWS=8 DCOLS=8 SPM_KIB=64 AW=40)
    plusargs=(+cases="${out}/case")
    ;;
  cse_fadd)
    seed=5
    python3 dv/feed/gen_fadd.py "${out}/vectors.txt" 20000 5 > /dev/null
    plusargs=(+vectors="${out}/vectors.txt")
    ;;
  feed)
    # Let the feed script write its case sets and check every stream
    seed=1
    params=(ROWS=8 DCOLS=8 SPM_KIB=64)
    runner=(python3 scripts/gls_feed.py "${out}/vl/V${tb_top}" "${out}/cases" "${seed}")
    ;;
  vpu)
    seed=9
    python3 dv/vpu/gen_vpu_cases.py --dcols 8 --tiles 240 --seed 7 --out "${out}/cases.txt" > /dev/null
    plusargs=(+cases="${out}/cases.txt")
    ;;
  pea_pe)
    seed=17
    mkdir -p "${out}/vectors"
    python3 dv/pea/gen_pe.py --out "${out}/vectors" --count 40000 --seed 5 > /dev/null
    plusargs=(+vecdir="${out}/vectors")
    ;;
  pea)
    seed=17
    python3 dv/pea/gen_array.py --out "${out}/array.prog" --rows 8 --dcols 8 --passes 60 --seed 3 > /dev/null
    params=(ROWS=8 DCOLS=8)
    plusargs=(+prog="${out}/array.prog")
    ;;
esac
opt="${GLS_OPT:-${opt:--O0}}"
iverilog_params=()
verilator_params=()
for p in "${params[@]}"; do
  iverilog_params+=(-P"${tb_top}.${p}")
  verilator_params+=(-G"${p}")
done

# Report every check in the summary before leaving
finish() {
  local result=pass
  if [ -n "${reset_failures:-}" ] || [ "${test_result}" != "pass" ] || [ "${icarus_result}" = "fail" ]; then
    result=fail
  fi
  echo "unit=${unit} result=${result} test=\"${test_result}\" icarus_test=\"${icarus_result}\"" \
    "reset=\"${reset_state}\" reset_failures=\"${reset_failures:-}\" cells=${total_cells} flops=${total_flops} synth_s=${synth_s}" \
    "reset_s=${reset_s:--} build_s=${build_s:--} sim_s=${sim_s:--} build_mb=${build_mb:--} sim_mb=${sim_mb:--}" \
    "reason=\"${reason:-}\"" > "${summary}"
  echo "[gls] ${unit}: Verilator testbench ${test_result}${reason:+ (${reason})}, Icarus testbench ${icarus_result}," \
    "reset check ${reset_failures:+failed on }${reset_failures:-${reset_state}}"
  echo "[gls] ${unit}: ${total_cells} cells, ${total_flops} flops, synthesis ${synth_s} s, reset check ${reset_s:--} s," \
    "Verilator build ${build_s:--} s (${build_mb:--} MB), simulation ${sim_s:--} s (${sim_mb:--} MB)"
  if [ "${result}" = "pass" ]; then
    echo "TEST PASSED"
    exit 0
  fi
  echo "TEST FAILED"
  exit 1
}

# Peak resident memory of a command run under /usr/bin/time, in MB
peak_mb() {
  awk -F: '/Maximum resident set size/ {printf "%d", $2 / 1024}' "$1"
}

# Run the testbench in Icarus too where it compiles, as only Icarus shows X
icarus_result="not run"
if [ "${icarus_tb}" = "yes" ]; then
  echo "[gls] ${unit}: compiling ${tb_top} in Icarus"
  if ! iverilog -g2012 -gno-specify -Irtl/include -Idv/common -o "${out}/sim/gls.vvp" -s "${tb_top}" \
      "${iverilog_params[@]}" "${out}/sim/timescale.v" ${tb_files//,/ } "${netlists[@]}" "${out}/sim/fakeram_models.v" \
      ${models} > "${out}/icarus_compile.log" 2>&1; then
    icarus_result=fail
    reason="iverilog cannot compile ${tb_top}"
  elif grep -qiE "port .* (size|width)|padding|unconnected|implicit" "${out}/icarus_compile.log"; then
    grep -iE "port .* (size|width)|padding|unconnected|implicit" "${out}/icarus_compile.log" | head
    icarus_result=fail
    reason="port mismatch in ${out}/icarus_compile.log"
  else
    set +e
    vvp -n "${out}/sim/gls.vvp" "${plusargs[@]}" > "${out}/icarus_sim.log" 2>&1
    rc=$?
    set -e
    icarus_result=pass
    if [ "${rc}" -ne 0 ] || ! grep -q "^TEST PASSED" "${out}/icarus_sim.log"; then
      icarus_result=fail
      reason="Icarus testbench did not pass, exit code ${rc}"
    elif grep -q "^\[gls\] ERROR" "${out}/icarus_sim.log"; then
      icarus_result=fail
      reason="unknown control outputs out of reset in Icarus"
    fi
  fi
  echo "[gls] ${unit}: Icarus testbench ${icarus_result}"
fi

# Keep the cell models out of inlining, so a large netlist shares their code
verilator="${VERILATOR:-verilator}"
printf '`verilator_config\nno_inline -module "*_ASAP7_75t_R"\n' > "${out}/sim/cells.vlt"

# Build the testbench in Verilator against the netlists and the liberty cell
# models. The PDK models build too, but their UDP flops let a value pass two
# flops on one clock edge in Verilator, which the chain check shows.
echo "[gls] ${unit}: building ${tb_top} in Verilator against ${total_cells} cells, C++ ${opt}"
rm -rf "${out}/vl"
build_start=$(date +%s)
# Cap every build process at GLS_MEM_MB of virtual memory, as the machine is shared
mem_mb="${GLS_MEM_MB:-8000}"
set +e
(ulimit -v $(( mem_mb * 1024 )); exec /usr/bin/time -v -o "${out}/verilator_build.time" \
  "${verilator}" --binary --timing --assert -Wno-fatal -Irtl/include -Idv/common \
  --x-assign unique --x-initial unique -j "${JOBS:-2}" --build-jobs "${JOBS:-2}" \
  --output-split 20000 --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=${opt} OPT_SLOW=-O0" \
  --timescale 1ns/1ps --Mdir "${out}/vl" --top-module "${tb_top}" "${verilator_params[@]}" \
  "${out}/sim/cells.vlt" ${tb_files//,/ } "${verilator_netlists[@]}" "${out}/sim/fakeram_models.v" ${verilator_models}) \
  > "${out}/verilator_build.log" 2>&1
rc=$?
set -e
build_s=$(( $(date +%s) - build_start ))
build_mb=$(peak_mb "${out}/verilator_build.time")
if [ "${rc}" -ne 0 ]; then
  grep -E "^%Error" "${out}/verilator_build.log" | head -10
  test_result="not run"
  reason="Verilator cannot build ${tb_top}, see ${out}/verilator_build.log"
  if grep -qiE "bad_alloc|cannot allocate|out of memory|virtual memory exhausted" "${out}/verilator_build.log"; then
    reason="Verilator build of ${tb_top} needs more than ${mem_mb} MB"
  fi
  finish
fi

# Reject port mismatches on the unit, which would leave pins floating. An
# output the testbench leaves open is allowed, as in the RTL test. Netlist
# ports keep the RTL widths, so a width warning on a pin comes from the
# testbench itself and is reported without failing the run.
outputs=$(awk '$1 == "output" {sub(/;$/, "", $NF); print $NF}' "${out}"/sim/*_shim.v | sort -u)
grep -E "^%Warning-WIDTH[A-Z]*: (${tb_files//,/|}).*(port|pin) connection" "${out}/verilator_build.log" |
  sed 's/^/[gls] testbench pin width differs from the unit port, as in RTL: /' || true
mismatch=$(grep -E "^%Warning-(PINMISSING|PINCONNECTEMPTY|IMPLICIT)" "${out}/verilator_build.log" |
  grep -E "(${tb_files//,/|}|_shim\.v)" | grep -iE "pin|port" |
  grep -vE "PINMISSING: .*missing pin: '($(echo ${outputs} | tr ' ' '|'))'$" || true)
# Reject a width mismatch between two netlists, such as a black box pin
# connected at the width of another parameter set
netlist_width=$(grep -E "^%Warning-WIDTH[A-Z]*: ${out}/sim/.*(port|pin) connection" "${out}/verilator_build.log" || true)
mismatch="${mismatch}${netlist_width:+${mismatch:+$'\n'}${netlist_width}}"
if [ -n "${mismatch}" ]; then
  echo "${mismatch}" | head
  test_result="not run"
  reason="port mismatch in ${out}/verilator_build.log"
  finish
fi

# Run from random flop values and require the testbench's own pass line,
# with the log written line by line so a long run shows its progress
echo "[gls] ${unit}: simulating in Verilator, seed ${seed}"
sim_command=("${out}/vl/V${tb_top}" +verilator+rand+reset+2 +verilator+seed+"${seed}" "${plusargs[@]}")
# A unit whose RTL test checks the testbench output in a script runs that script
if [ "${#runner[@]}" -gt 0 ]; then
  sim_command=("${runner[@]}")
fi
sim_start=$(date +%s)
set +e
/usr/bin/time -v -o "${out}/verilator_sim.time" timeout "${GLS_TIMEOUT:-3600}" stdbuf -oL \
  "${sim_command[@]}" > "${out}/sim.log" 2>&1
rc=$?
set -e
sim_s=$(( $(date +%s) - sim_start ))
sim_mb=$(peak_mb "${out}/verilator_sim.time")
grep -E "^\[|ERROR|FAIL|PASS" "${out}/sim.log" | tail -15
test_result=pass
if [ "${rc}" -eq 124 ]; then
  test_result=fail
  reason="simulation timed out after ${GLS_TIMEOUT:-3600} s"
elif [ "${rc}" -ne 0 ] || ! grep -q "^TEST PASSED" "${out}/sim.log"; then
  test_result=fail
  reason="Verilator testbench did not pass, exit code ${rc}"
fi
finish
}
