#!/usr/bin/env bash
# Full-size block synthesis and timing
set -euo pipefail

block="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "${TERM}" = "dumb" ]; then
  export TERM=xterm
fi

row=$(awk -v b="${block}" '$1 == b {print; exit}' syn/synth/blocks.txt)
if [ -z "${row}" ]; then
  echo "[synth] unknown block ${block}, see syn/synth/blocks.txt"
  exit 1
fi
read -r _ top params blackboxes _ _ <<< "${row}"
for tool in yosys sta; do
  command -v "${tool}" > /dev/null || { echo "[synth] ${tool} not on PATH"; exit 1; }
done

flow_home="${FLOW_HOME:-/opt/orfs/flow}"
libdir="${flow_home}/platforms/asap7/lib/NLDM"
out="build/synth/${block}"
period=2500
mkdir -p "${out}"

# Take the RTL from a commit so that edits in the work tree cannot reach a running job
commit=$(git rev-parse "${MLD_REV:-HEAD}")
rtl_copy="build/synth/src-${commit:0:12}"
if [ ! -f "${rtl_copy}/COMMIT" ]; then
  staging="${rtl_copy}.tmp.$$"
  mkdir -p "${staging}"
  git archive "${commit}" rtl | tar -x -C "${staging}"
  echo "${commit}" > "${staging}/COMMIT"
  # Another block may have unpacked the same commit in the meantime
  mv -T "${staging}" "${rtl_copy}" 2> /dev/null || rm -rf "${staging}"
fi

# Unpack the slow corner libraries once
libs=()
mkdir -p build/synth/lib
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
            SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src="${libdir}/asap7sc7p5t_${name}.lib"
  dst="build/synth/lib/asap7sc7p5t_${name}.lib"
  # Unpack through a file of this job, because two blocks may start together
  if [ ! -s "${dst}" ]; then
    if [ -f "${src}.gz" ]; then
      gunzip -c "${src}.gz" > "${dst}.tmp.$$" && mv "${dst}.tmp.$$" "${dst}"
    elif [ -f "${src}" ]; then
      cp "${src}" "${dst}.tmp.$$" && mv "${dst}.tmp.$$" "${dst}"
    else
      echo "[synth] missing liberty ${src}"
      exit 1
    fi
  fi
  libs+=("${dst}")
done
macro_libs=()
macro_names=()
for lib in "${libdir}"/fakeram7_*.lib "${libdir}"/fakeregfile_*.lib; do
  macro_libs+=("${lib}")
  macro_names+=("$(basename "${lib}" .lib)")
done

# Build the slang arguments
slang_args="-I ${rtl_copy}/rtl/include -D SYNTHESIS -D MLD_ASAP7_MACROS --ignore-assertions --top ${top}"
if [ "${params}" != "-" ]; then
  for p in ${params//,/ }; do
    slang_args="${slang_args} -G ${p}"
  done
fi
if [ "${blackboxes}" != "-" ]; then
  for m in ${blackboxes//,/ }; do
    slang_args="${slang_args} --blackboxed-module ${m}"
  done
fi
for m in "${macro_names[@]}"; do
  slang_args="${slang_args} --blackboxed-module ${m}"
done
files=$(grep -v '^\s*//' "${rtl_copy}/rtl/mld_top.f" | grep -v '^\s*$' | sed "s|^|${rtl_copy}/|" | tr '\n' ' ')
libargs=""
for l in "${libs[@]}" "${macro_libs[@]}"; do
  libargs="${libargs} -liberty ${l}"
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

# Give abc the port drive and flop load, or it leaves high-fanout nets unbuffered
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "${out}/abc.constr"

echo "[synth] ${block}: synthesizing ${top} ${params}"
start=$(date +%s)
cat > "${out}/synth.ys" <<YS
read_liberty -lib ${macro_libs[*]}
read_slang ${slang_args} ${files}
hierarchy -check -top ${top}
proc
# Keep every flop whose own net is marked keep, so replicated selects are not merged
setattr -set keep 1 a:keep %ci1:+[Q] t:\$*dff* %i
# Skip resource sharing, which puts muxes in front of shared operators and did not finish on mld_cse
synth -flatten -noshare -top ${top}
splitnets
rename -wire -suffix _reg t:*DFF*
dfflibmap ${libargs} ${dont_use}
abc -D ${period} -constr ${out}/abc.constr ${libargs} ${dont_use}
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
tee -o ${out}/cells.rpt stat ${libargs}
write_verilog -noattr ${out}/${top}.v
YS
if ! yosys -q -l "${out}/yosys.log" -s "${out}/synth.ys" > /dev/null 2>&1; then
  echo "[synth] ${block}: yosys failed, see ${out}/yosys.log"
  grep -iE "error" "${out}/yosys.log" | head -20
  exit 1
fi

# Drop the parameters of black-box instances, which the timer cannot read
if [ "${blackboxes}" != "-" ]; then
  python3 - "${out}/${top}.v" ${blackboxes//,/ } <<'PY'
import re
import sys

path, names = sys.argv[1], sys.argv[2:]
text = open(path).read()
pattern = r"(\n\s*(?:%s)\s*)#\(\n(?:\s*\.\w+\([^\n]*\),?\n)*\s*\)" % "|".join(names)
text, count = re.subn(pattern, r"\1", text)
open(path, "w").write(text)
print(f"[synth] removed parameters from {count} black-box instances")
PY
fi
synth_s=$(( $(date +%s) - start ))
warnings=$(grep -c "^Warning" "${out}/yosys.log" || true)
echo "[synth] ${block}: synthesized in ${synth_s} s with ${warnings} warnings, timing"

# Time data pins only because the reset net is not yet buffered
cat > "${out}/sta.tcl" <<TCL
foreach lib {${libs[*]} ${macro_libs[*]}} { read_liberty \$lib }
read_verilog ${out}/${top}.v
link_design ${top}
source syn/pnr/constraint.sdc
if { [llength [get_ports -quiet rst_n]] } {
  set_false_path -from [get_ports rst_n]
}
puts "section: worst_slack"
report_worst_slack -max -digits 1
puts "section: tns"
report_tns -digits 1
puts "section: worst_endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
puts "section: critical_path"
report_checks -path_delay max -format full -digits 1
exit
TCL
if ! sta -no_init -exit "${out}/sta.tcl" > "${out}/sta.rpt" 2>&1; then
  echo "[synth] ${block}: sta failed, see ${out}/sta.rpt"
  tail -20 "${out}/sta.rpt"
  exit 1
fi

# Accept a report without paths only from a block without storage, where every path ends at a black box
untimed=0
if ! grep -qE "(DFF|DHL|DLL|SDF|ICG)[A-Za-z0-9]*_ASAP7" "${out}/cells.rpt" \
   && [ "$(grep -c "^No paths found" "${out}/sta.rpt")" -eq 2 ] \
   && grep -q "^worst slack max INF" "${out}/sta.rpt"; then
  untimed=1
  echo "[synth] ${block}: no register and no path between ports, the block is not timed"
fi

# Refuse a report with a missing section
sections=("section: worst_slack" "section: tns" "section: worst_endpoints" "section: critical_path")
if [ "${untimed}" -eq 0 ]; then
  sections+=("Startpoint" "slack")
fi
for section in "${sections[@]}"; do
  if ! grep -q "${section}" "${out}/sta.rpt"; then
    echo "[synth] ${block}: report section '${section}' missing in ${out}/sta.rpt"
    exit 1
  fi
done
cells=$(awk '/cells$/ {print $1; exit} /Number of cells/ {print $NF; exit}' "${out}/cells.rpt")
area=$(awk '/Chip area/ {print $NF; exit}' "${out}/cells.rpt")
if [ "${untimed}" -eq 1 ]; then
  wns=untimed
  tns=untimed
else
  wns=$(awk '/^worst slack/ {print $NF; exit}' "${out}/sta.rpt")
  tns=$(awk '/^tns/ {print $NF; exit}' "${out}/sta.rpt")
fi
if [ -z "${cells}" ] || [ -z "${area}" ] || [ -z "${wns}" ] || [ -z "${tns}" ]; then
  echo "[synth] ${block}: cell count, area or slack missing"
  exit 1
fi
echo "block=${block} commit=$(cut -c1-12 "${rtl_copy}/COMMIT") top=${top} cells=${cells} area_um2=${area} wns_ps=${wns} tns_ps=${tns} runtime_s=$(( $(date +%s) - start ))" \
  > "${out}/summary.txt"
if [ "${untimed}" -eq 1 ]; then
  echo "[synth] ${block}: ${cells} cells, ${area} um2, not timed"
else
  echo "[synth] ${block}: ${cells} cells, ${area} um2, worst slack ${wns} ps"
fi
