#!/usr/bin/env bash
# Stuck-at campaign on one narrow PE
set -euo pipefail
mode="${1:-full}"
shift || true

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
# Build folder, which make coverage sets
build="${MLD_BUILD:-build}"
out="${build}/fault"
model="${build}/model/libmld_model.so"
mkdir -p "${out}"

# Keep abc away from long temporary paths and a dumb terminal
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "${TERM}" = "dumb" ]; then
  export TERM=xterm
fi

# Check the tools
for tool in yosys python3 make; do
  command -v "${tool}" > /dev/null || { echo "[fault] ${tool} not on PATH"; exit 1; }
done
python3 -c "import kyupy, numpy, ml_dtypes" || { echo "[fault] python packages kyupy, numpy and ml_dtypes are needed"; exit 1; }

echo "[fault] building the reference model"
make --no-print-directory -s BUILD="${build}" "${model}"

echo "[fault] synthesizing mld_pe_narrow"
yosys -q -l "${out}/syn.log" -p "script dv/fault/mld_fault_syn.ys; write_verilog -noattr -noexpr ${out}/mld_pe_narrow_gl.v" > /dev/null
awk '/Printing statistics/ { block = "" } { block = block $0 "\n" } END { printf "%s", block }' "${out}/syn.log" \
  | grep -E '^ +[0-9]+ +(cells|[$]_)' || true

case "${mode}" in
  smoke)
    echo "[fault] smoke run"
    python3 dv/fault/mld_fault_campaign.py --lib "${model}" --netlist "${out}/mld_pe_narrow_gl.v" --smoke --sample 300 "$@"
    ;;
  full)
    echo "[fault] full campaign"
    python3 dv/fault/mld_fault_campaign.py --lib "${model}" --netlist "${out}/mld_pe_narrow_gl.v" --csv "${out}/faults.csv" "$@" | tee "${out}/campaign.log"
    ;;
  *)
    echo "[fault] unknown mode ${mode}"
    exit 1
    ;;
esac
