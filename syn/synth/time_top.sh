#!/usr/bin/env bash
# Joined timing of mld_top from its unit netlists
set -euo pipefail

# Read the whole script before running, so an edit cannot reach a running job
{
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
export TMPDIR=/tmp
out="build/time_top"
source_table=syn/gls/top_units.txt
table="${out}/units.txt"
summary="${out}/summary.txt"
vpu_parts="mld_vpu_lane mld_vpu_wmac mld_vpu_wchk"
top_params="ROWS=8 DCOLS=8 SPM_KIB=64 AW=40"
min_free_mb="${TIME_TOP_MIN_FREE_MB:-3072}"
mkdir -p "${out}/netlists" "${out}/top"
rm -f "${summary}"

fail() {
  echo "[time] top: FAIL, $1"
  echo "result=fail reason=\"$1\"" >> "${summary}.part"
  mv "${summary}.part" "${summary}"
  exit 1
}

free_mb() {
  awk '/MemAvailable/ {printf "%d", $2 / 1024}' /proc/meminfo
}

# Pause a heavy step while the machine runs short of memory, and give up after a long pause
watch_memory() {
  local pid="$1" step="$2" lowest paused=0 now
  local children
  lowest=$(free_mb)
  while kill -0 "${pid}" 2> /dev/null; do
    now=$(free_mb)
    [ "${now}" -ge "${lowest}" ] || lowest="${now}"
    children=$(pgrep -P "${pid}" || true)
    if [ "${now}" -lt "${min_free_mb}" ] && [ "${paused}" -eq 0 ]; then
      echo "[time] top: ${step} paused with ${now} MB free"
      kill -STOP ${children} "${pid}" 2> /dev/null || true
      paused=1
    elif [ "${paused}" -gt 0 ] && [ "${now}" -ge $(( min_free_mb + 2048 )) ]; then
      echo "[time] top: ${step} resumed with ${now} MB free"
      kill -CONT ${children} "${pid}" 2> /dev/null || true
      paused=0
    elif [ "${paused}" -gt 0 ]; then
      paused=$(( paused + 1 ))
      if [ "${paused}" -gt 240 ]; then
        kill -KILL ${children} "${pid}" 2> /dev/null || true
        wait "${pid}" 2> /dev/null || true
        fail "${step} stopped after 20 minutes with less than ${min_free_mb} MB free"
      fi
    fi
    sleep 5
  done
  echo "${lowest}" > "${out}/${step}.lowest_free_mb"
}

for tool in yosys sta python3; do
  command -v "${tool}" > /dev/null || fail "${tool} not on PATH"
done
commit=$(git rev-parse --short=12 HEAD)
rtl_state=clean
if [ -n "$(git status --porcelain -- rtl)" ]; then
  rtl_state=modified
fi
echo "size=reduced params=\"${top_params}\" commit=${commit} rtl=${rtl_state}" > "${summary}.part"

# Synthesize mld_vpu with its lanes, window MACs and window checks as netlists of their own.
# Flat, its nine lanes reach ABC as one network, and that pass had not ended after half an hour.
[ -f "${source_table}" ] || fail "missing unit table ${source_table}"
awk -v parts="${vpu_parts}" '
  $1 == "top_vpu" {
    if ($2 != "mld_vpu") exit 1
    $1 = "top_vpu_parts"
    n = split(parts, list, " ")
    for (i = 1; i <= n; i++) $2 = $2 ",+" list[i] ":-"
    found = 1
  }
  {print}
  END {exit !found}' "${source_table}" > "${table}" || fail "no row of mld_vpu alone in ${source_table}"
echo "[time] top: mld_vpu synthesized with ${vpu_parts// /, } as netlists of their own"

# Synthesize each unit at the parameters of mld_top, reusing a netlist whose RTL files have not changed
netlists=()
units=()
rm -f "${out}"/netlists/*.v
for unit in $(awk '!/^#/ && NF {print $1}' "${table}"); do
  row=$(awk -v u="${unit}" '$1 == u {print; exit}' "${table}")
  module=$(awk '{print $2}' <<< "${row}" | cut -d, -f1)
  units+=("${module#mld_}")
  stamp="build/gls/${unit}/rtl.sha"
  rtl_sha=$(python3 syn/synth/time_top.py hash "${module}" | cut -d' ' -f1)
  reuse=0
  if [ -f "${stamp}" ] && [ "$(cat "${stamp}")" = "${rtl_sha}" ] && [ -f "build/gls/${unit}/summary.txt" ] &&
     grep -q "result=pass" "build/gls/${unit}/summary.txt"; then
    reuse=1
  fi
  if [ "$(free_mb)" -lt "${min_free_mb}" ]; then
    fail "only $(free_mb) MB free before the synthesis of ${module}"
  fi
  echo "[time] ${unit}: $([ "${reuse}" = 1 ] && echo "reusing the netlists of" || echo "synthesizing") ${module}"
  GLS_TABLE="${table}" GLS_NETLIST_ONLY=1 GLS_RESET_CHECK=0 GLS_FLAT=0 GLS_REUSE="${reuse}" \
    syn/gls/gls_unit.sh "${unit}" > "${out}/${unit}.synth.log" 2>&1 ||
    fail "no netlist for ${module}, see ${out}/${unit}.synth.log"
  echo "${rtl_sha}" > "${stamp}"
  cells=$(sed -n 's/.* cells=\([0-9]*\).*/\1/p' "build/gls/${unit}/summary.txt")
  echo "unit=${module} cells=${cells} rtl_sha=${rtl_sha:0:12}" >> "${summary}.part"
  python3 syn/synth/time_top.py link "${out}/netlists" "build/gls/${unit}" "${row}" > "${out}/${unit}.link.log" 2>&1 ||
    fail "netlists of ${module} not linked, see ${out}/${unit}.link.log"
  mapfile -t unit_netlists < <(grep '\.v$' "${out}/${unit}.link.log")
  [ "${#unit_netlists[@]}" -gt 0 ] || fail "no netlist of ${module} in ${out}/${unit}.link.log"
  netlists+=("${unit_netlists[@]}")
done

# Synthesize mld_top itself with its units as black boxes
flow_home="${FLOW_HOME:-/opt/orfs/flow}"
libdir="${flow_home}/platforms/asap7/lib/NLDM"
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
            SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  libs+=("build/gls/top_cmd/lib/asap7sc7p5t_${name}.lib")
done
macro_libs=("${libdir}"/fakeram7_*.lib "${libdir}"/fakeregfile_*.lib)
libargs=""
for lib in "${libs[@]}" "${macro_libs[@]}"; do
  [ -f "${lib}" ] || fail "missing liberty ${lib}"
  libargs="${libargs} -liberty ${lib}"
done
slang_args="-I rtl/include -D SYNTHESIS -D MLD_ASAP7_MACROS --ignore-assertions --top mld_top"
for p in ${top_params}; do
  slang_args="${slang_args} -G ${p}"
done
boxes=$(printf 'mld_%s,' "${units[@]}")
for box in ${boxes//,/ }; do
  slang_args="${slang_args} --blackboxed-module ${box}"
done
for lib in "${macro_libs[@]}"; do
  slang_args="${slang_args} --blackboxed-module $(basename "${lib}" .lib)"
done
files=$(grep -v '^\s*//' rtl/mld_top.f | grep -v '^\s*$' | tr '\n' ' ')
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "${out}/top/abc.constr"
cat > "${out}/top/synth.ys" <<YS
read_liberty -lib ${macro_libs[*]}
read_slang ${slang_args} ${files}
hierarchy -check -keep_portwidths -top mld_top
proc
synth -flatten -noshare -top mld_top -run coarse:check
splitnets
rename -wire -suffix _reg t:*DFF*
dfflibmap ${libargs} ${dont_use}
abc -D 2500 -constr ${out}/top/abc.constr ${libargs} ${dont_use}
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
tee -o ${out}/top/cells.rpt stat ${libargs}
write_verilog -noattr -noexpr ${out}/top/mld_top.v
YS
echo "[time] top: synthesizing mld_top with its ${#units[@]} units as black boxes"
yosys -q -l "${out}/top/yosys.log" -s "${out}/top/synth.ys" > /dev/null 2>&1 ||
  fail "yosys failed on mld_top, see ${out}/top/yosys.log"
if grep -q "Resizing cell port" "${out}/top/yosys.log"; then
  fail "yosys resized a unit port in mld_top, see ${out}/top/yosys.log"
fi

# Drop the unit parameters, which the timer cannot read, and feed the unit resets from an ideal net
python3 - "${out}/top/mld_top.v" "${boxes%,}" <<'PY' || fail "parameters of the unit instances not removed"
import re
import sys

path, names = sys.argv[1], sys.argv[2].split(",")
text = open(path).read()
pattern = r"(\n\s*(?:%s)\s*)#\(\n(?:\s*\.\w+\([^\n]*\),?\n)*\s*\)" % "|".join(names)
text, count = re.subn(pattern, r"\1", text)
if count != len(names):
    sys.exit(f"[time] removed the parameters of {count} unit instances, expected {len(names)}")
open(path, "w").write(text)
print(f"[time] removed the parameters of {count} unit instances")
PY
python3 syn/synth/time_top.py reset "${out}/top/mld_top.v" "${boxes%,}" || fail "unit resets not moved"
netlists+=("${out}/top/mld_top.v")

# Time the joined netlist
if [ "$(free_mb)" -lt "${min_free_mb}" ]; then
  fail "only $(free_mb) MB free before the timing run"
fi
cat > "${out}/sta.tcl" <<TCL
set libs {${libs[*]} ${macro_libs[*]}}
set netlists {${netlists[*]}}
set reset_slew ${TIME_TOP_RESET_SLEW:-320}
set full_path_margin ${TIME_TOP_PATH_MARGIN:-300}
source syn/synth/time_top.tcl
TCL
echo "[time] top: timing ${#netlists[@]} netlists, $(free_mb) MB free"
start=$(date +%s)
set +e
/usr/bin/time -v -o "${out}/sta.time" sta -no_init -exit "${out}/sta.tcl" > "${out}/sta.rpt" 2>&1 &
sta_pid=$!
watch_memory "${sta_pid}" sta
wait "${sta_pid}"
rc=$?
set -e
sta_s=$(( $(date +%s) - start ))
sta_mb=$(awk -F: '/Maximum resident set size/ {printf "%d", $2 / 1024}' "${out}/sta.time")
echo "[time] top: sta ended with code ${rc} after ${sta_s} s, peak ${sta_mb} MB, lowest free $(cat "${out}/sta.lowest_free_mb") MB"
[ "${rc}" -eq 0 ] || fail "sta failed with code ${rc}, see ${out}/sta.rpt"

# Refuse a report with a missing section, an error or a module left without a netlist
for section in design reset_synchronizer worst_slack tns worst_endpoints startpoints unit_pairs \
               worst_pair_paths reset_tree end; do
  grep -q "^section: ${section}$" "${out}/sta.rpt" || fail "report section ${section} missing in ${out}/sta.rpt"
done
if grep -qiE "^error|black box|not found|unknown module|no paths found" "${out}/sta.rpt"; then
  grep -iE "^error|black box|not found|unknown module|no paths found" "${out}/sta.rpt" | head -5
  fail "the timer reports an error, a missing module or a missing path, see ${out}/sta.rpt"
fi

# Write the figures to the summary
wns=$(awk '/^worst slack max/ {print $NF; exit}' "${out}/sta.rpt")
hold=$(awk '/^worst slack min/ {print $NF; exit}' "${out}/sta.rpt")
tns=$(awk '/^tns/ {print $NF; exit}' "${out}/sta.rpt")
sync=$(awk '/^sync_clock_to_output_ps/ {print $2; exit}' "${out}/sta.rpt")
sync_min=$(awk '/^sync_clock_to_output_ps/ {print $4; exit}' "${out}/sta.rpt")
recovery=$(awk '/^recovery_wns_ps/ {print $2; exit}' "${out}/sta.rpt")
removal=$(awk '/^removal_wns_ps/ {print $2; exit}' "${out}/sta.rpt")
reset_endpoints=$(awk '/^recovery_wns_ps/ {print $4; exit}' "${out}/sta.rpt")
instances=$(awk '/^instances/ {print $2; exit}' "${out}/sta.rpt")
pairs=$(grep -c "^pair " "${out}/sta.rpt" || true)
for figure in wns hold tns sync sync_min recovery removal reset_endpoints instances; do
  [ -n "${!figure}" ] || fail "figure ${figure} missing in ${out}/sta.rpt"
done
[ "${pairs}" -gt 0 ] || fail "no path between units found"
worst_pair=$(grep "^pair " "${out}/sta.rpt" | sort -g -k5 | head -1)
pair_wns=$(awk '{print $5}' <<< "${worst_pair}")
{
  echo "instances=${instances} sta_s=${sta_s} sta_mb=${sta_mb}"
  echo "setup_wns_ps=${wns} setup_tns_ps=${tns} hold_wns_ps=${hold}"
  echo "reset sync_clock_to_output_ps=${sync} sync_min_ps=${sync_min} slew_ps=${TIME_TOP_RESET_SLEW:-320} endpoints=${reset_endpoints}" \
    "recovery_wns_ps=${recovery} removal_wns_ps=${removal}"
  grep "^pair " "${out}/sta.rpt" | sort -g -k5 | awk '{printf "pair from=%s to=%s wns_ps=%s endpoints=%s route=%s start=%s end=%s\n", $2, $3, $5, $7, $9, $11, $13}'
  echo "worst_pair from=$(awk '{print $2}' <<< "${worst_pair}") to=$(awk '{print $3}' <<< "${worst_pair}") wns_ps=${pair_wns}"
} >> "${summary}.part"

# Fail on negative slack anywhere
negative=""
awk -v s="${wns}" 'BEGIN {exit !(s < 0)}' && negative="${negative} setup ${wns} ps,"
awk -v s="${hold}" 'BEGIN {exit !(s < 0)}' && negative="${negative} hold ${hold} ps,"
awk -v s="${recovery}" 'BEGIN {exit !(s < 0)}' && negative="${negative} recovery ${recovery} ps,"
awk -v s="${removal}" 'BEGIN {exit !(s < 0)}' && negative="${negative} removal ${removal} ps,"
if [ -n "${negative}" ]; then
  fail "negative slack:${negative%,}"
fi
echo "result=pass reason=\"\"" >> "${summary}.part"
mv "${summary}.part" "${summary}"
echo "[time] top: worst slack ${wns} ps, between units ${pair_wns} ps, recovery ${recovery} ps, removal ${removal} ps"
exit 0
}
