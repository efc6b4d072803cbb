#!/usr/bin/env bash
# Joined timing of a unit from its block netlists
set -euo pipefail

unit="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
command -v sta > /dev/null || { echo "[time] sta not on PATH"; exit 1; }

# Find the unit's blocks and its top, the block that no other block of the unit leaves as a black box
mapfile -t rows < <(awk -v u="${unit}" '!/^#/ && NF && $5 == u {print $1, $2, $4}' syn/synth/blocks.txt)
if [ "${#rows[@]}" -lt 2 ]; then
  echo "[time] unit ${unit} has fewer than two blocks in syn/synth/blocks.txt"
  exit 1
fi
boxes=" "
for row in "${rows[@]}"; do
  read -r _ _ box <<< "${row}"
  [ "${box}" = "-" ] || boxes="${boxes}${box//,/ } "
done
# Refuse two blocks of one module, such as the narrow and wide array columns, which one netlist name cannot tell apart
modules=$(for row in "${rows[@]}"; do read -r _ module _ <<< "${row}"; echo "${module}"; done | sort | uniq -d)
if [ -n "${modules}" ]; then
  echo "[time] unit ${unit} has several blocks of ${modules//$'\n'/ }, which cannot be linked by name"
  exit 1
fi
top=""
netlists=()
commits=()
for row in "${rows[@]}"; do
  read -r block module _ <<< "${row}"
  netlist="build/synth/${block}/${module}.v"
  summary="build/synth/${block}/summary.txt"
  if [ ! -f "${netlist}" ] || [ ! -f "${summary}" ]; then
    echo "[time] ${block}: no netlist, run make synth-${block} first"
    exit 1
  fi
  netlists+=("${netlist}")
  commits+=("$(sed -n 's/.*commit=\([0-9a-f]*\).*/\1/p' "${summary}")")
  if [[ "${boxes}" != *" ${module} "* ]]; then
    [ -z "${top}" ] || { echo "[time] unit ${unit} has two tops, ${top} and ${module}"; exit 1; }
    top="${module}"
  fi
done
if [ "$(printf '%s\n' "${commits[@]}" | sort -u | wc -l)" -ne 1 ]; then
  echo "[time] the blocks of ${unit} come from more than one commit: $(printf '%s ' "${commits[@]}" | tr ' ' '\n' | sort -u | tr '\n' ' ')"
  exit 1
fi

flow_home="${FLOW_HOME:-/opt/orfs/flow}"
out="build/synth/unit-${unit}"
mkdir -p "${out}"
echo "[time] ${unit}: timing ${top} from ${#netlists[@]} netlists of commit ${commits[0]}"
start=$(date +%s)
cat > "${out}/sta.tcl" <<TCL
foreach lib [glob build/synth/lib/*.lib ${flow_home}/platforms/asap7/lib/NLDM/fakeram7_*.lib ${flow_home}/platforms/asap7/lib/NLDM/fakeregfile_*.lib] { read_liberty \$lib }
foreach netlist {${netlists[*]}} { read_verilog \$netlist }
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
  echo "[time] ${unit}: sta failed, see ${out}/sta.rpt"
  tail -20 "${out}/sta.rpt"
  exit 1
fi

# Refuse a report with a missing section or a black box left over
for section in "section: worst_slack" "section: tns" "section: worst_endpoints" \
               "section: critical_path" "Startpoint" "slack"; do
  if ! grep -q "${section}" "${out}/sta.rpt"; then
    echo "[time] ${unit}: report section '${section}' missing in ${out}/sta.rpt"
    exit 1
  fi
done
if grep -q "Creating black box" "${out}/sta.rpt"; then
  echo "[time] ${unit}: a module has no netlist:"
  grep "Creating black box" "${out}/sta.rpt" | head -5
  exit 1
fi
wns=$(awk '/^worst slack/ {print $NF; exit}' "${out}/sta.rpt")
tns=$(awk '/^tns/ {print $NF; exit}' "${out}/sta.rpt")
endpoint=$(awk '/^Endpoint:/ {print $2; exit}' "${out}/sta.rpt")
echo "unit=${unit} commit=${commits[0]} top=${top} wns_ps=${wns} tns_ps=${tns} endpoint=${endpoint} runtime_s=$(( $(date +%s) - start ))" \
  > "${out}/summary.txt"
echo "[time] ${unit}: worst slack ${wns} ps at ${endpoint}"
