#!/usr/bin/env bash
# Cells of a layout unit by module
set -euo pipefail

unit="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
export TMPDIR=/tmp

row=$(awk -v u="${unit}" '$1 == u {print; exit}' syn/pnr/units.txt)
if [ -z "${row}" ]; then
  echo "[cells] unknown unit ${unit}, see syn/pnr/units.txt"
  exit 1
fi
read -r _ top params _ <<< "${row}"
command -v yosys > /dev/null || { echo "[cells] yosys not on PATH"; exit 1; }

flow_home="${FLOW_HOME:-/opt/orfs/flow}"
libdir="${flow_home}/platforms/asap7/lib/NLDM"
out="build/pnr-cells/${unit}"
period=2500
rm -rf "${out}"
mkdir -p "${out}/lib"

# Take the RTL from a commit, as the layout flow does
commit=$(git rev-parse "${MLD_REV:-HEAD}")
mkdir -p "${out}/src"
git archive "${commit}" rtl | tar -x -C "${out}/src"

# Unpack the slow corner libraries
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
            SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src="${libdir}/asap7sc7p5t_${name}.lib"
  if [ -f "${src}.gz" ]; then
    gunzip -c "${src}.gz" > "${out}/lib/${name}.lib"
  elif [ -f "${src}" ]; then
    cp "${src}" "${out}/lib/${name}.lib"
  else
    echo "[cells] missing liberty ${src}"
    exit 1
  fi
  libs+=("${out}/lib/${name}.lib")
done
macro_libs=("${libdir}"/fakeram7_*.lib "${libdir}"/fakeregfile_*.lib)
slang_args="-I ${out}/src/rtl/include -D SYNTHESIS -D MLD_ASAP7_MACROS --ignore-assertions --keep-hierarchy --top ${top}"
if [ "${params}" != "-" ]; then
  for p in ${params//,/ }; do
    slang_args="${slang_args} -G ${p}"
  done
fi
for lib in "${macro_libs[@]}"; do
  slang_args="${slang_args} --blackboxed-module $(basename "${lib}" .lib)"
done
files=$(grep -v '^\s*//' "${out}/src/rtl/mld_top.f" | grep -v '^\s*$' | sed "s|^|${out}/src/|" | tr '\n' ' ')
libargs=""
for lib in "${libs[@]}" "${macro_libs[@]}"; do
  libargs="${libargs} -liberty ${lib}"
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "${out}/abc.constr"

# Count the cells of a flat run, as the layout flow synthesizes
flat_args="${slang_args/ --keep-hierarchy/}"
cat > "${out}/flat.ys" <<YS
read_liberty -lib ${macro_libs[*]}
read_slang ${flat_args} ${files}
hierarchy -check -top ${top}
proc
synth -flatten -noshare -top ${top}
dfflibmap ${libargs} ${dont_use}
abc -D ${period} -constr ${out}/abc.constr ${libargs} ${dont_use}
opt_clean -purge
tee -o ${out}/flat.rpt stat ${libargs}
YS
echo "[cells] ${unit}: synthesizing ${top} ${params} flat"
start=$(date +%s)
if ! (ulimit -v 6000000; yosys -q -l "${out}/flat.log" -s "${out}/flat.ys" > /dev/null 2>&1); then
  echo "[cells] ${unit}: flat yosys failed, see ${out}/flat.log"
  grep -iE "error" "${out}/flat.log" | head -10
  exit 1
fi
flat_cells=$(awk '/ cells$/ {print $1; exit}' "${out}/flat.rpt")
flat_macros=$(awk '$NF ~ /^fake(ram7|regfile)_/ {n += $1} END {print n + 0}' "${out}/flat.rpt")
if [ -z "${flat_cells}" ]; then
  echo "[cells] ${unit}: cell count missing in ${out}/flat.rpt"
  exit 1
fi
echo "[cells] ${unit}: flat in $(( $(date +%s) - start )) s, $(( flat_cells - flat_macros )) cells and ${flat_macros} macros"

# Map every module on its own so the report keeps the hierarchy
# No logic is optimized across a module boundary, so the sum can differ from the flat count by about 15%.
cat > "${out}/cells.ys" <<YS
read_liberty -lib ${macro_libs[*]}
read_slang ${slang_args} ${files}
hierarchy -check -top ${top}
proc
synth -noshare -top ${top}
dfflibmap ${libargs} ${dont_use}
abc -D ${period} -constr ${out}/abc.constr ${libargs} ${dont_use}
opt_clean -purge
tee -o ${out}/cells.rpt stat ${libargs}
YS
echo "[cells] ${unit}: synthesizing ${top} ${params} by module"
start=$(date +%s)
if ! (ulimit -v 6000000; yosys -q -l "${out}/yosys.log" -s "${out}/cells.ys" > /dev/null 2>&1); then
  echo "[cells] ${unit}: yosys failed, see ${out}/yosys.log"
  grep -iE "error" "${out}/yosys.log" | head -10
  exit 1
fi
echo "[cells] ${unit}: synthesized in $(( $(date +%s) - start )) s"
python3 syn/pnr/cells_by_module.py "${out}/cells.rpt" "${top}" | tee "${out}/modules.txt"
echo "unit=${unit} commit=${commit:0:12} top=${top} flat_cells=$(( flat_cells - flat_macros )) macros=${flat_macros}" \
  "hier_cells=$(awk '/^\[cells\]/ {print $3}' "${out}/modules.txt")" > "${out}/summary.txt"
cat "${out}/summary.txt"
