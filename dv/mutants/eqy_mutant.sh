#!/usr/bin/env bash
# Prove a planted test bug equivalent to the original RTL with eqy
set -euo pipefail

ident="$1"
size="${2:-8:8:64}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
export TMPDIR=/tmp
command -v eqy > /dev/null || { echo "[eqy] eqy not on PATH"; exit 1; }

# Look up the row of the table
row=$(awk -F'\t' -v id="${ident}" '$1 == id' dv/mutants/mutants.tsv)
if [ -z "${row}" ]; then
  echo "[eqy] ${ident} is not in dv/mutants/mutants.tsv"
  exit 1
fi
path=$(printf '%s' "${row}" | cut -f2)
old=$(printf '%s' "${row}" | cut -f4)
new=$(printf '%s' "${row}" | cut -f5)
module=$(basename "${path}" .v)
set -- ${size//:/ }
work="build/mutants/eqy_${ident}_r$1c$2"
rm -rf "${work}"
mkdir -p "${work}/gold" "${work}/gate"

# Copy the unit and change the drawn line in the gate copy only
unit_dir=$(dirname "${path}")
cp "${unit_dir}"/*.v "${work}/gold/"
cp "${unit_dir}"/*.v "${work}/gate/"
python3 - "${work}/gate/$(basename "${path}")" "${old}" "${new}" <<'PY'
import sys
target, old, new = sys.argv[1:]
lines = open(target).read().split("\n")
hits = [i for i, line in enumerate(lines) if line.strip() == old]
if len(hits) != 1:
    sys.exit(f"[eqy] expected one line '{old}', found {len(hits)}")
lines[hits[0]] = lines[hits[0]].replace(old, new)
open(target, "w").write("\n".join(lines))
print(f"[eqy] changed line {hits[0] + 1} of {target}")
PY

# Compare with every register matched by name, so each partition is combinational
# Nets named in the row's fourth column of the option table are left unmatched, because the
# changed line drives them and only their readers are expected to agree.
params="-G ROWS=$1 -G DCOLS=$2 -G SPM_KIB=$3 -G AW=40"
unmatched=$(awk -F'\t' -v id="${ident}" '$1 == id {print $2}' dv/mutants/eqy_nets.tsv 2>/dev/null || true)
cat > "${work}/${ident}.eqy" <<EQY
[gold]
read_slang -I ${root}/rtl/include --top ${module} ${params} $(ls "${work}"/gold/*.v | tr '\n' ' ')
prep -top ${module}
memory_map
opt_clean

[gate]
read_slang -I ${root}/rtl/include --top ${module} ${params} $(ls "${work}"/gate/*.v | tr '\n' ' ')
prep -top ${module}
memory_map
opt_clean

$(printf '[match %s]\n' "${module}"; for net in ${unmatched}; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "${net}" "${net}"; done)

[strategy sat]
use sat
depth 5
EQY

echo "[eqy] ${ident}: ${path} at rows=$1 dcols=$2 spm=$3 KiB"
if eqy -f "${work}/${ident}.eqy" -d "${work}/run" > "${work}/eqy.log" 2>&1 && grep -q "Successfully proved designs equivalent" "${work}/eqy.log"; then
  echo "[eqy] ${ident}: equivalent"
else
  echo "[eqy] ${ident}: not proved, see ${work}/eqy.log"
  tail -n 20 "${work}/eqy.log"
  exit 1
fi
