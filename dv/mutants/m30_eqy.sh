#!/usr/bin/env bash
# Equivalence proof for planted test bug M30
#
# The reset value of nterm_slot_q in mld_chk is never read, because the register is loaded
# in the cycle before nterm_valid_q can first rise. eqy compares the checker shell with the
# changed copy at DCOLS=8, with the lanes, the row check and the dump left as black boxes
# (they are the same modules in both designs). The two registers are left unmatched, so the
# partition that writes the n term table holds both of them and is proved by induction.
#
# Usage: dv/mutants/m30_eqy.sh [control]
# With control, the copy also loads nterm_slot_q with the inverted slot, and the script passes
# only if eqy finds the designs different.
set -euo pipefail

mode="${1:-proof}"

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
out="build/mutants/m30_eqy_${mode}"
for tool in eqy yosys python3; do
  command -v "${tool}" > /dev/null || { echo "[m30] ${tool} not on PATH"; exit 1; }
done
rm -rf "${out}"
mkdir -p "${out}/gate"

# Apply the table row to a copy of mld_chk.v
echo "[m30] applying the table row to a copy of mld_chk.v"
python3 - "${out}/gate/mld_chk.v" "${mode}" <<'PY'
import pathlib
import sys

rows = [line.split("\t") for line in pathlib.Path("dv/mutants/mutants.tsv").read_text().splitlines()[1:]]
ident, path, number, old, new, _ = next(row for row in rows if row[0] == "M30")
lines = pathlib.Path(path).read_text().splitlines()
index = int(number) - 1
hits = [i for i in range(max(0, index - 200), min(len(lines), index + 200)) if lines[i].strip() == old]
if not hits:
    sys.exit(f"[m30] line '{old}' not found near line {number} of {path}")
found = min(hits, key=lambda i: abs(i - index))
lines[found] = lines[found].replace(old, new)
print(f"[m30] changed {path} line {found + 1}: {new.strip()}")
if sys.argv[2] == "control":
    load = [i for i, line in enumerate(lines) if line.strip() == "nterm_slot_q <= derive_slot_q;"]
    if len(load) != 1:
        sys.exit("[m30] load of nterm_slot_q not found")
    lines[load[0]] = lines[load[0]].replace("<= derive_slot_q", "<= ~derive_slot_q")
    print(f"[m30] control: also changed line {load[0] + 1}: nterm_slot_q <= ~derive_slot_q;")
pathlib.Path(sys.argv[1]).write_text("\n".join(lines) + "\n")
PY

# Write the eqy job
others="rtl/chk/mld_chk_lane.v rtl/chk/mld_chk_row.v rtl/chk/mld_chk_dump.v rtl/chk/mld_chk_cmp.v"
others="${others} rtl/chk/mld_chk_add.v rtl/acc/mld_acc_fadd.v rtl/common/mld_ram_sp.v"
args="-I ${root}/rtl/include -D SYNTHESIS --ignore-assertions -G ROWS=8 -G DCOLS=8 --top mld_chk"
args="${args} --blackboxed-module mld_chk_lane --blackboxed-module mld_chk_row"
args="${args} --blackboxed-module mld_chk_dump"
sources=""
for file in ${others}; do
  sources="${sources} ${root}/${file}"
done
cat > "${out}/m30.eqy" <<EQY
[gold]
read_slang ${args} ${root}/rtl/chk/mld_chk.v ${sources}
prep -top mld_chk
memory_map
opt_clean

[gate]
read_slang ${args} ${root}/${out}/gate/mld_chk.v ${sources}
prep -top mld_chk
memory_map
opt_clean

[match mld_chk]
gold-nomatch nterm_slot_q
gold-nomatch nterm_valid_q
gate-nomatch nterm_slot_q
gate-nomatch nterm_valid_q

[strategy sat]
use sat
depth 4
EQY

echo "[m30] running eqy"
cd "${out}"
status=0
eqy -f -j 2 m30.eqy > eqy.log 2>&1 || status=$?
if [ "${mode}" = "control" ]; then
  if [ "${status}" -ne 0 ] && grep -q "Failed to prove equivalence of partition" eqy.log; then
    grep "Failed to prove" eqy.log | sed 's/^/[m30] /'
    echo "[m30] control: eqy finds the changed copy different"
    exit 0
  fi
  echo "[m30] control: eqy did not find the difference, see ${out}/eqy.log"
  exit 1
fi
if [ "${status}" -ne 0 ]; then
  tail -20 eqy.log
  echo "[m30] eqy failed, see ${out}/eqy.log"
  exit 1
fi
if ! grep -q "Successfully proved designs equivalent" eqy.log; then
  tail -20 eqy.log
  echo "[m30] equivalence not proved, see ${out}/eqy.log"
  exit 1
fi
grep -c "Proved equivalence of partition" eqy.log | sed 's/^/[m30] partitions proved: /'
echo "[m30] mld_chk with M30 is equivalent to mld_chk"
