#!/usr/bin/env bash
# Synthesize and time one unit in ASAP7
#
# Usage: syn/syn_unit.sh TOP FILELIST [PERIOD_PS] [PARAM=VALUE ...]
# The file list holds one source per line, relative to the repository root.
# Set SYN_SDC=syn/pnr/constraint.sdc to time the ports with the block budgets.
set -euo pipefail

top="$1"
filelist="$2"
period="${3:-2500}"
shift $(( $# < 3 ? $# : 3 ))
params=("$@")

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "${root}"
out="build/syn/${top}"
mkdir -p "${out}/lib"

# Keep abc away from long temporary paths and a dumb terminal
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "${TERM}" = "dumb" ]; then
  export TERM=xterm
fi

flow_home="${FLOW_HOME:-/opt/orfs/flow}"
libdir="${flow_home}/platforms/asap7/lib/NLDM"
if [ ! -d "${libdir}" ]; then
  echo "[syn] liberty folder ${libdir} not found"
  exit 1
fi
for tool in yosys sta; do
  command -v "${tool}" > /dev/null || { echo "[syn] ${tool} not on PATH"; exit 1; }
done

# Unpack the slow corner RVT libraries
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
    echo "[syn] missing liberty ${src}"
    exit 1
  fi
  libs+=("${dst}")
done

# Collect sources and parameter overrides
files=$(grep -v '^\s*//' "${filelist}" | grep -v '^\s*#' | grep -v '^\s*$' | tr '\n' ' ')
gflags=""
for p in "${params[@]}"; do
  gflags="${gflags} -G ${p}"
done
libargs=""
for l in "${libs[@]}"; do
  libargs="${libargs} -liberty ${l}"
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

# Give abc the port drive and flop load, or it leaves high-fanout nets unbuffered
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "${out}/abc.constr"

echo "[syn] ${top}: synthesizing (period ${period} ps)"
cat > "${out}/syn.ys" <<YS
read_slang -I rtl/include --top ${top} ${gflags} ${files}
hierarchy -check -top ${top}
proc
# Keep every flop whose own net is marked keep, so replicated selects are not merged
setattr -set keep 1 a:keep %ci1:+[Q] t:\$*dff* %i
synth -flatten -top ${top}
dfflibmap ${libargs} ${dont_use}
abc -D ${period} -constr ${out}/abc.constr ${libargs} ${dont_use}
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean
tee -o ${out}/cells.rpt stat ${libargs}
write_verilog -noattr ${out}/${top}.v
YS
if ! yosys -q -l "${out}/yosys.log" -s "${out}/syn.ys" > /dev/null; then
  echo "[syn] yosys failed, see ${out}/yosys.log"
  grep -iE "error" "${out}/yosys.log" | head -20
  exit 1
fi

echo "[syn] ${top}: timing"
sdc="${SYN_SDC:-}"
if [ -n "${sdc}" ]; then
  constraints="source ${sdc}"
else
  constraints="create_clock -name clk -period ${period} [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 3.898 [all_outputs]"
fi

# Report the unbuffered reset apart, then time the data pins alone
cat > "${out}/sta.tcl" <<TCL
foreach lib {${libs[*]}} { read_liberty \$lib }
read_verilog ${out}/${top}.v
link_design ${top}
${constraints}
puts "section: reset"
if { [llength [get_ports -quiet rst_n]] } {
  report_checks -from [get_ports rst_n] -path_delay max -format end -digits 1
  set_false_path -from [get_ports rst_n]
}
puts "section: worst_slack"
report_worst_slack -max -digits 1
puts "section: tns"
report_tns -digits 1
puts "section: critical_path"
report_checks -path_delay max -format full -fields {net} -digits 1
exit
TCL
if ! sta -no_init -exit "${out}/sta.tcl" > "${out}/sta.rpt" 2>&1; then
  echo "[syn] sta failed, see ${out}/sta.rpt"
  tail -20 "${out}/sta.rpt"
  exit 1
fi

# Refuse a report with a missing section
for section in "section: reset" "section: worst_slack" "section: critical_path" "Startpoint" "slack"; do
  if ! grep -q "${section}" "${out}/sta.rpt"; then
    echo "[syn] ${top}: report section '${section}' missing in ${out}/sta.rpt"
    exit 1
  fi
done
cells=$(awk '/cells$/ {print $1; exit} /Number of cells/ {print $NF; exit}' "${out}/cells.rpt")
if [ -z "${cells}" ]; then
  echo "[syn] ${top}: cell count missing in ${out}/cells.rpt"
  exit 1
fi
area=$(awk '/Chip area/ {print $NF; exit}' "${out}/cells.rpt")
wns=$(awk '/^worst slack/ {print $NF; exit}' "${out}/sta.rpt")
if [ -z "${wns}" ]; then
  echo "[syn] ${top}: worst slack missing in ${out}/sta.rpt"
  exit 1
fi
reset=$(awk '/section: reset/ {on = 1} /section: worst_slack/ {on = 0} on && /\((MET|VIOLATED)\)/ {print $(NF-1); exit}' "${out}/sta.rpt")
start=$(awk '/^Startpoint:/ {print $2; exit}' "${out}/sta.rpt")
end=$(awk '/^Endpoint:/ {print $2; exit}' "${out}/sta.rpt")
echo "[syn] ${top}: ${cells} cells, area ${area:-?} um2, worst slack ${wns} ps at ${period} ps"
echo "[syn] ${top}: critical path ${start} -> ${end}, unbuffered reset slack ${reset:--} ps"
printf '%s cells=%s area=%s wns_ps=%s period_ps=%s start=%s end=%s reset_ps=%s\n' \
  "${top}" "${cells}" "${area:-?}" "${wns}" "${period}" "${start}" "${end}" "${reset:--}" > "${out}/summary.txt"
