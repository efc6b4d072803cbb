#!/usr/bin/env bash
# Checksum encoder equivalence against an older commit
set -euo pipefail

gold="$1"
work="$2"
rows="${3:-2}"
dcols="${4:-4}"
depth="${5:-2}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
case "${work}" in
  /*) ;;
  *) work="${root}/${work}" ;;
esac
export TMPDIR="${TMPDIR:-/tmp}"
command -v sby > /dev/null || { echo "[equiv] sby not on PATH"; exit 1; }
sources="rtl/cse/mld_cse.v rtl/cse/mld_cse_acc4.v rtl/cse/mld_cse_alane.v rtl/cse/mld_cse_cstage.v
         rtl/cse/mld_cse_fadd.v rtl/cse/mld_cse_n2f.v rtl/cse/mld_cse_split.v rtl/cse/mld_cse_wcol.v
         rtl/cse/mld_cse_win.v rtl/cse/mld_cse_win_lane.v rtl/common/mld_fifo.v"
modules=""
for source in ${sources}; do
  modules="${modules} $(basename "${source}" .v)"
done

# Refuse a gold commit whose headers differ, because both copies read the headers of the work tree
if ! git diff --quiet "${gold}" -- rtl/include; then
  echo "[equiv] rtl/include differs from ${gold}, the copies would not share their constants"
  exit 1
fi

# Leave the window sums out of both copies, which is sound only while they are unchanged
# Their instance takes only ports of mld_cse and drives only ports, and equiv-cse_win covers them.
if ! git diff --quiet "${gold}" -- rtl/cse/mld_cse_win.v rtl/cse/mld_cse_win_lane.v; then
  echo "[equiv] the window sums differ from ${gold}, so they cannot be left out"
  exit 1
fi

# Take the gold modules from the commit and give them their own names
rm -rf "${work}" "${work}.src"
mkdir -p "${work}.src/gold"
pattern="\\b($(echo ${modules} | tr ' ' '|'))\\b"
for source in ${sources}; do
  git show "${gold}:${source}" | sed -E "s/${pattern}/\\1_gold/g" > "${work}.src/gold/$(basename "${source}")"
done
echo "[equiv] cse: gold $(git rev-parse --short=12 "${gold}"), gate the work tree, ROWS ${rows}, DCOLS ${dcols}, depth ${depth}"

gold_files=""
gate_files=""
for source in ${sources}; do
  gold_files="${gold_files} gold/$(basename "${source}")"
  gate_files="${gate_files} $(basename "${source}")"
done

# Match the flattened copies by net name and assert every matched pair equal
# Storage without a reset starts at zero in both copies, because the solver would otherwise give
# each copy its own initial words.
cat > "${work}.src/cse_shell_equiv.sby" <<SBY
[options]
mode prove
depth ${depth}
timeout 2400

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --ignore-assertions -G ROWS=${rows} -G DCOLS=${dcols} --blackboxed-module mld_cse_win_gold --top mld_cse_gold ${gold_files}
hierarchy -top mld_cse_gold
delete mld_cse_gold/u_win
setundef -undriven -zero
proc
flatten
memory_map
opt_clean
design -stash gold
read_slang -I include --ignore-assertions -G ROWS=${rows} -G DCOLS=${dcols} --blackboxed-module mld_cse_win --top mld_cse ${gate_files}
hierarchy -top mld_cse
delete mld_cse/u_win
setundef -undriven -zero
proc
flatten
memory_map
opt_clean
design -stash gate
design -copy-from gold -as gold mld_cse_gold
design -copy-from gate -as gate mld_cse
equiv_make -make_assert gold gate equiv
read_verilog -formal -sv cse_shell_equiv_top.sv
chparam -set ROWS ${rows} -set DCOLS ${dcols} cse_shell_equiv_top
hierarchy -top cse_shell_equiv_top
setundef -zero -init
prep -top cse_shell_equiv_top
select -count t:\$assert

[files]
${root}/rtl/include/
${root}/dv/formal/cse_shell_equiv_top.sv
SBY
for source in ${sources}; do
  echo "${root}/${source}" >> "${work}.src/cse_shell_equiv.sby"
  echo "gold/$(basename "${source}") ${work}.src/gold/$(basename "${source}")" >> "${work}.src/cse_shell_equiv.sby"
done

start=$(date +%s)
(cd "${work}.src" && sby -f -d "${work}" cse_shell_equiv.sby > "${work}.log" 2>&1) || true
echo "[equiv] cse: sby finished in $(( $(date +%s) - start )) s"
if [ ! -f "${work}/status" ]; then
  echo "[equiv] cse: no status, see ${work}.log"
  tail -20 "${work}.log"
  exit 1
fi
asserts=$(sed -n 's/^\([0-9]*\) objects\.$/\1/p' "${work}/model/design.log" 2> /dev/null | tail -1)
if [ -z "${asserts}" ] || [ "${asserts}" -eq 0 ]; then
  echo "[equiv] cse: no matched net was asserted, see ${work}/model/design.log"
  exit 1
fi
echo "[equiv] cse: ${asserts} matched nets asserted equal"
verdict=$(cut -d' ' -f1 "${work}/status")
if [ "${verdict}" = "PASS" ]; then
  echo "[equiv] cse: proven equivalent by k-induction of depth ${depth}"
else
  echo "[equiv] cse: ${verdict}, see ${work}/logfile.txt"
  grep -E "Assert failed|failed|Unknown|ERROR" "${work}/logfile.txt" | head -10
  exit 1
fi
