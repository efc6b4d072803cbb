#!/usr/bin/env bash
# Safety monitor netlist from X in Icarus
set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
flow_home="${FLOW_HOME:-/opt/orfs/flow}"
cells="${flow_home}/platforms/asap7/verilog/stdcell"
netlist="${1:-build/synth/saf/mld_saf.v}"
out=build/synth/gate_level
mkdir -p "${out}"

for tool in iverilog vvp; do
  command -v "${tool}" > /dev/null || { echo "[gl] ${tool} not on PATH"; exit 1; }
done
if [ ! -f "${netlist}" ]; then
  echo "[gl] netlist ${netlist} missing, run make synth-saf first"
  exit 1
fi
models=$(ls "${cells}"/*RVT*.v "${cells}"/empty.v 2> /dev/null || true)
if [ -z "${models}" ]; then
  echo "[gl] no cell models in ${cells}"
  exit 1
fi

# Take the unit states from the RTL of the watched machines
rtl_ref="rtl/saf/mld_saf_shadow.v rtl/saf/mld_saf_sh_issue.v rtl/saf/mld_saf_sh_slot.v
  rtl/saf/mld_saf_sh_tend.v rtl/cmd/mld_cmd_job.v rtl/feed/mld_feed_seq.v rtl/rcv/mld_rcv_fsm.v
  rtl/dma/mld_dma_ar.v rtl/dma/mld_dma_r.v rtl/dma/mld_dma_aw.v rtl/dma/mld_dma_w.v
  rtl/dma/mld_dma_b.v rtl/common/mld_fifo.v rtl/common/mld_ram_sp.v"

# Compile the netlist with the cell models
echo "[gl] compiling ${netlist}"
iverilog -g2012 -Irtl/include -o "${out}/saf_gl.vvp" -s mld_saf_gl_tb syn/synth/mld_saf_gl_tb.v \
  ${rtl_ref} "${netlist}" ${models} > "${out}/compile.log" 2>&1 || {
  echo "[gl] iverilog failed, see ${out}/compile.log"
  tail -20 "${out}/compile.log"
  exit 1
}

# Reject port width mismatches, which would leave pins floating
if grep -qiE "port .* (size|width)|padding|unconnected" "${out}/compile.log"; then
  echo "[gl] port mismatch in ${out}/compile.log"
  grep -iE "port .* (size|width)|padding|unconnected" "${out}/compile.log" | head
  exit 1
fi

echo "[gl] simulating"
vvp -n "${out}/saf_gl.vvp" | tee "${out}/sim.log"
grep -q "^TEST PASSED" "${out}/sim.log"
