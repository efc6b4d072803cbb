#!/usr/bin/env bash
# Hold of a unit after clock tree synthesis, with and without the port reference pin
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

row=$(awk -v u="${unit}" '$1 == u {print; exit}' syn/pnr/units.txt)
if [ -z "${row}" ]; then
  echo "[pnr] unknown unit ${unit}, see syn/pnr/units.txt"
  exit 1
fi
read -r _ top params util density <<< "${row}"
work="${root}/build/pnr/${unit}"
results="${work}/results/asap7/${unit}/base"
if [ ! -f "${results}/4_1_cts.odb" ] || [ ! -f "${results}/4_cts.sdc" ]; then
  echo "[pnr] ${unit}: no clock tree result, run make pnr-${unit} first"
  exit 1
fi
export MLD_SRC="${work}/src" MLD_ROOT="${root}" MLD_UNIT="${unit}" MLD_TOP="${top}"
export MLD_PARAMS="${params//[=,]/ }" MLD_UTIL="${util}" MLD_DENSITY="${density}"

# Strip the reference pin to time the ports from the ideal clock edge
sed -E 's/ -reference_pin \[get_pins \{[^}]*\}\]//' "${results}/4_cts.sdc" > "${results}/4_cts_edge.sdc"

for sdc in 4_cts.sdc 4_cts_edge.sdc; do
  name="${sdc%.sdc}"
  echo "[pnr] ${unit}: hold after clock tree synthesis with ${sdc}"
  MLD_SDC_NAME="${sdc}" make -f "${flow_home}/Makefile" "DESIGN_CONFIG=${root}/syn/pnr/config.mk" \
    "WORK_HOME=${work}" NUM_CORES=2 RUN_SCRIPT="${root}/syn/pnr/hold_compare.tcl" \
    RUN_LOG_NAME_STEM="mld_hold_${name}" run > "${work}/hold_${name}.log" 2>&1 || true
  if ! grep -q "^mld: report done" "${work}/hold_${name}.log"; then
    echo "[pnr] ${unit}: hold report incomplete, see ${work}/hold_${name}.log"
    exit 1
  fi
  grep "^mld: " "${work}/hold_${name}.log" | grep -v "report done" | sed "s/^mld:/[pnr] ${unit} ${name}:/"
done
