#!/usr/bin/env bash
# Place and route one unit
set -euo pipefail

unit="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"

flow_home="${FLOW_HOME:-/opt/orfs/flow}"
export FLOW_HOME="${flow_home}"
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "${TERM}" = "dumb" ]; then
  export TERM=xterm
fi

# Look up the unit
row=$(awk -v u="${unit}" '$1 == u {print; exit}' syn/pnr/units.txt)
if [ -z "${row}" ]; then
  echo "[pnr] unknown unit ${unit}, see syn/pnr/units.txt"
  exit 1
fi
read -r _ top params util density <<< "${row}"
for tool in yosys openroad; do
  command -v "${tool}" > /dev/null || { echo "[pnr] ${tool} not on PATH"; exit 1; }
done
if [ ! -f "${flow_home}/Makefile" ]; then
  echo "[pnr] no flow Makefile in ${flow_home}"
  exit 1
fi

# Stop early on request (MLD_LAST_STAGE=grt ends after global routing, netlist after a shell netlist)
last="${MLD_LAST_STAGE:-}"

# Refuse a shell whose routed blocks have no abstract yet, unless it stops after its netlist
blocks=$(awk -F'=' '/^MLD_BLOCKS *=/ {print $2}' "syn/pnr/unit_${unit}.mk" 2> /dev/null || true)
for block in ${blocks}; do
  block_top=$(awk -v u="${block}" '$1 == u {print $2; exit}' syn/pnr/units.txt)
  block_dir="${root}/build/pnr/${block}/results/asap7/${block}/base"
  if [ "${last}" = "netlist" ]; then
    continue
  fi
  for view in "${block_top}.lef" "${block_top}_WC.lib" "${block_top}_BC.lib"; do
    if [ ! -s "${block_dir}/${view}" ]; then
      echo "[pnr] ${unit}: block ${block} has no ${view}, run make pnr-${block} first"
      exit 1
    fi
  done
  block_commit=$(awk '{for (i = 1; i <= NF; i++) if ($i ~ /^commit=/) print substr($i, 8)}' \
    "${root}/build/pnr/${block}/summary.txt" 2> /dev/null || true)
  echo "[pnr] ${unit}: places ${block_top} routed from rtl ${block_commit:-of an unknown commit}"
done

work="${root}/build/pnr/${unit}"
mkdir -p "${work}"

# Take the RTL from a commit so that edits in the work tree cannot reach a running flow
revision="${MLD_REV:-HEAD}"
if [ ! -f "${work}/src/COMMIT" ]; then
  rm -rf "${work}/src"
  mkdir -p "${work}/src"
  git archive "${revision}" rtl | tar -x -C "${work}/src"
  git rev-parse "${revision}" > "${work}/src/COMMIT"
fi
echo "[pnr] ${unit}: rtl from $(cut -c1-12 "${work}/src/COMMIT")"
export MLD_SRC="${work}/src"
export MLD_ROOT="${root}"
export MLD_UNIT="${unit}"
export MLD_TOP="${top}"
# Pass no parameters for a unit whose column holds a dash
if [ "${params}" = "-" ]; then
  export MLD_PARAMS=""
else
  export MLD_PARAMS="${params//[=,]/ }"
fi
export MLD_UTIL="${util}"
export MLD_DENSITY="${density}"
flow=(make -f "${flow_home}/Makefile" "DESIGN_CONFIG=${root}/syn/pnr/config.mk"
      "WORK_HOME=${work}" "NUM_CORES=${MLD_CORES:-2}")
logs="${work}/logs/asap7/${unit}/base"
reports="${work}/reports/asap7/${unit}/base"
results="${work}/results/asap7/${unit}/base"

write_abstract() {
  echo "[pnr] ${unit}: writing the abstract"
  if ! "${flow[@]}" do-generate_abstract > "${work}/abstract.log" 2>&1; then
    echo "[pnr] ${unit}: abstract failed, see ${work}/abstract.log"
    exit 1
  fi
  for view in "${top}.lef" "${top}_WC.lib" "${top}_BC.lib"; do
    if [ ! -s "${results}/${view}" ]; then
      echo "[pnr] ${unit}: ${view} missing after the abstract, see ${work}/abstract.log"
      exit 1
    fi
  done
}

# Write only the abstract of a unit routed earlier (run_unit.sh <unit> abstract)
if [ "${2:-}" = "abstract" ]; then
  if [ ! -s "${results}/6_final.odb" ] || [ ! -s "${results}/6_final.spef" ] || [ ! -s "${work}/summary.txt" ]; then
    echo "[pnr] ${unit}: no routed unit with a summary in ${work}"
    exit 1
  fi
  write_abstract
  exit 0
fi

start=$(date +%s)

# Synthesize a shell with its blocks as black boxes of the RTL, then strip the block parameters
# The flow reads the stripped netlist in place of its own synthesis, see config.mk.
if [ -n "${blocks}" ]; then
  MLD_BLOCK_TOPS=$(for block in ${blocks}; do awk -v u="${block}" '$1 == u {print $2}' syn/pnr/units.txt; done)
  export MLD_BLOCK_TOPS
  routed=$(for block in ${blocks}; do awk -v u="${block}" '$1 == u {print $2 ":" $3}' syn/pnr/units.txt; done)
  netlist="${work}/netlist/results/asap7/${unit}/base/1_2_yosys.v"
  echo "[pnr] ${unit}: netlist with black boxes ${MLD_BLOCK_TOPS//$'\n'/ } (0 s)"
  if ! MLD_SHELL_PASS=netlist make -f "${flow_home}/Makefile" "DESIGN_CONFIG=${root}/syn/pnr/config.mk" \
      "WORK_HOME=${work}/netlist" NUM_CORES=2 "${netlist}" >> "${work}/netlist.log" 2>&1; then
    echo "[pnr] ${unit}: shell synthesis failed, see ${work}/netlist.log"
    tail -20 "${work}/netlist.log"
    exit 1
  fi
  cp "${netlist}" "${work}/shell.v.new"
  # Compare the block parameters with those each block was routed with
  if ! python3 syn/pnr/strip_block_params.py "${work}/shell.v.new" "${MLD_SRC}" ${routed}; then
    echo "[pnr] ${unit}: block instances do not match their routed blocks"
    exit 1
  fi
  # Keep an unchanged netlist, so that a resumed run does not start the flow again
  if cmp -s "${work}/shell.v.new" "${work}/shell.v"; then
    rm "${work}/shell.v.new"
  else
    mv "${work}/shell.v.new" "${work}/shell.v"
  fi
  export MLD_NETLIST="${work}/shell.v"
  if [ "${last}" = "netlist" ]; then
    echo "[pnr] ${unit}: stopped after the shell netlist as asked, no summary"
    exit 0
  fi
fi

# Run the flow stage by stage
stages=(synth floorplan place cts grt route "${logs}/6_report.log" "${results}/6_final.sdc")
for stage in "${stages[@]}"; do
  name=$(basename "${stage}")
  echo "[pnr] ${unit}: ${name} ($(( $(date +%s) - start )) s)"
  if ! "${flow[@]}" "${stage}" >> "${work}/flow.log" 2>&1; then
    echo "[pnr] ${unit}: ${name} failed, see ${work}/flow.log"
    tail -20 "${work}/flow.log"
    exit 1
  fi
  if [ "${name}" = "${last}" ]; then
    echo "[pnr] ${unit}: stopped after ${name} as asked, no summary"
    exit 0
  fi
done

# Keep the wall time of the first complete run, so a rerun for the report does not replace it
if [ ! -f "${work}/runtime_s" ]; then
  echo $(( $(date +%s) - start )) > "${work}/runtime_s"
fi
runtime=$(cat "${work}/runtime_s")

# Measure the routed block at both corners
echo "[pnr] ${unit}: reporting"
"${flow[@]}" RUN_SCRIPT="${root}/syn/pnr/report_unit.tcl" RUN_LOG_NAME_STEM=mld_report run \
  > "${work}/report.log" 2>&1 || true
drc=$(awk '/Number of violations/ {gsub(/\./, "", $NF); n = $NF} END {print n}' "${logs}/5_2_route.log")

# Refuse a report with a missing section
for key in "cells" "area_um2" "unrouted_nets" "WC setup_wns" "BC setup_wns" "report done"; do
  if ! grep -q "^mld: ${key}" "${work}/report.log"; then
    echo "[pnr] ${unit}: '${key}' missing in ${work}/report.log"
    exit 1
  fi
done
if [ -z "${drc}" ]; then
  echo "[pnr] ${unit}: violation count missing in ${logs}/5_2_route.log"
  exit 1
fi

value() {
  awk -v k="$1" -v f="$2" '$0 ~ "^mld: " k " " {print $f; exit}' "${work}/report.log"
}
cells=$(value cells 3)
macros=$(value macros 3)
area=$(value area_um2 3)
unrouted=$(value unrouted_nets 3)
summary="unit=${unit} commit=$(cut -c1-12 "${work}/src/COMMIT") top=${top} params=${params} cells=${cells} macros=${macros} area_um2=${area}"
summary="${summary} wc_wns=$(value WC 4) wc_tns=$(value WC 6) wc_hold=$(value WC 8)"
summary="${summary} bc_wns=$(value BC 4) bc_tns=$(value BC 6) bc_hold=$(value BC 8) bc_hold_tns=$(value BC 10)"
summary="${summary} wc_hold_tns=$(value WC 10) drc=${drc} unrouted=${unrouted} runtime_s=${runtime}"
echo "${summary}" > "${work}/summary.txt"
echo "[pnr] ${unit}: ${summary}"

# Write the abstract of a unit that a shell places as a block
if grep -qE "^MLD_BLOCKS *=.*\b${unit}\b" syn/pnr/unit_*.mk 2> /dev/null; then
  write_abstract
fi
