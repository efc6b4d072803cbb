#!/usr/bin/env bash
# Build and run the accumulator testbench
set -euo pipefail

dcols="${1:-8}"
seed="${2:-1}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
# Build folder and extra Verilator flags, which make coverage sets
out="${MLD_BUILD:-build}/acc/d${dcols}"
verilator="${VERILATOR:-verilator}"
mkdir -p "${out}"

for tool in python3 "${verilator}"; do
  command -v "${tool}" > /dev/null || { echo "[acc] ${tool} not found"; exit 1; }
done

# Generate passes and expected rows
echo "[acc] generating passes for DCOLS=${dcols}"
python3 dv/acc/mld_acc_gen.py --dcols "${dcols}" --seed "${seed}" --out "${out}/passes"

# Check the FP adder alone against softfloat first
echo "[acc] checking the FP32 adder on random and edge operands"
python3 dv/acc/mld_acc_fadd_gen.py --seed "${seed}" --out "${out}/fadd.vec"

echo "[acc] building"
"${verilator}" --binary --timing --assert -Wno-fatal -Irtl/include --x-assign unique --x-initial unique \
  -j 2 --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --Mdir "${out}/obj" ${MLD_COVER_FLAGS:-} \
  --top-module mld_acc_tb -GDCOLS="${dcols}" -GROWS="${dcols}" \
  dv/acc/mld_acc_tb.sv $(cat rtl/acc/acc.f) rtl/acc/mld_acc_bind.sv rtl/common/mld_ram_sp.v \
  rtl/common/mld_secded_enc.v rtl/common/mld_secded_dec.v > "${out}/build.log" 2>&1 \
  || { tail -30 "${out}/build.log"; exit 1; }

echo "[acc] running"
"${out}/obj/Vmld_acc_tb" +verilator+rand+reset+2 +verilator+seed+"${seed}" \
  +stim="${out}/passes.stim" +exp="${out}/passes.exp" +fadd="${out}/fadd.vec"
