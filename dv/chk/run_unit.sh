#!/usr/bin/env bash
# Build and run the checker testbench at one size
set -euo pipefail

dcols="${1:-8}"
seed="${2:-1}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
# Build folder and extra Verilator flags, which make coverage sets
out="${MLD_BUILD:-build}/chk/d${dcols}"
verilator="${VERILATOR:-verilator}"
mkdir -p "${out}"

for tool in python3 "${verilator}"; do
  command -v "${tool}" > /dev/null || { echo "[chk] ${tool} not found"; exit 1; }
done

# Generate tiles and expected verdicts
echo "[chk] generating tiles for DCOLS=${dcols}"
python3 dv/chk/mld_chk_gen.py --dcols "${dcols}" --rows "${dcols}" --seed "${seed}" --out "${out}/tiles"

python3 dv/chk/mld_chk_cmp_gen.py --seed "${seed}" --out "${out}/cmp.vec"

# Build at -O0, the simulation is short and the C++ compile dominates
echo "[chk] building"
"${verilator}" --binary --timing --assert -Wno-fatal -Irtl/include --x-assign unique --x-initial unique \
  -j 2 --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --Mdir "${out}/obj" ${MLD_COVER_FLAGS:-} \
  --top-module mld_chk_tb -GDCOLS="${dcols}" -GROWS="${dcols}" \
  dv/chk/mld_chk_tb.sv $(cat rtl/chk/chk.f) rtl/acc/mld_acc_fadd.v rtl/chk/mld_chk_bind.sv \
  rtl/common/mld_ram_sp.v rtl/saf/mld_saf_sh_slot.v > "${out}/build.log" 2>&1 || { tail -30 "${out}/build.log"; exit 1; }

echo "[chk] running"
"${out}/obj/Vmld_chk_tb" +verilator+rand+reset+2 +verilator+seed+"${seed}" \
  +stim="${out}/tiles.stim" +exp="${out}/tiles.exp" +cmp="${out}/cmp.vec"
