#!/usr/bin/env bash
# Window sum equivalence against an older commit
set -euo pipefail

gold="$1"
work="$2"
dcols="${3:-2}"
depth="${4:-2}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "${root}"
case "${work}" in
  /*) ;;
  *) work="${root}/${work}" ;;
esac
export TMPDIR="${TMPDIR:-/tmp}"
command -v sby > /dev/null || { echo "[equiv] sby not on PATH"; exit 1; }
modules="mld_cse_win mld_cse_win_lane mld_cse_fadd mld_cse_n2f"

# Refuse a gold commit whose headers differ, because both copies read the headers of the work tree
if ! git diff --quiet "${gold}" -- rtl/include; then
  echo "[equiv] rtl/include differs from ${gold}, the copies would not share their constants"
  exit 1
fi

# Take the gold modules from the commit and give them their own names
rm -rf "${work}" "${work}.src"
mkdir -p "${work}.src/gold"
pattern="\\b($(echo "${modules}" | tr ' ' '|'))\\b"
for module in ${modules}; do
  git show "${gold}:rtl/cse/${module}.v" | sed -E "s/${pattern}/\\1_gold/g" > "${work}.src/gold/${module}.v"
done
echo "[equiv] cse_win: gold $(git rev-parse --short=12 "${gold}"), gate the work tree, DCOLS ${dcols}, depth ${depth}"

gold_files=""
gate_files=""
for module in ${modules}; do
  gold_files="${gold_files} gold/${module}.v"
  gate_files="${gate_files} ${module}.v"
done

# Match the flattened copies by net name and assert every matched pair equal
# The memories are mapped to registers so that each word is a matched pair. Storage without a
# reset starts at zero in both copies, because the solver would otherwise give each copy its own
# initial words.
cat > "${work}.src/cse_win_equiv.sby" <<SBY
[options]
mode prove
depth ${depth}
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --ignore-assertions -G DCOLS=${dcols} --top mld_cse_win_gold ${gold_files}
hierarchy -top mld_cse_win_gold
proc
flatten
memory_map
opt_clean
design -stash gold
read_slang -I include --ignore-assertions -G DCOLS=${dcols} --top mld_cse_win ${gate_files}
hierarchy -top mld_cse_win
proc
flatten
memory_map
opt_clean
design -stash gate
design -copy-from gold -as gold mld_cse_win_gold
design -copy-from gate -as gate mld_cse_win
equiv_make -make_assert gold gate equiv
read_verilog -formal -sv cse_win_equiv_top.sv
chparam -set DCOLS ${dcols} cse_win_equiv_top
hierarchy -top cse_win_equiv_top
setundef -zero -init
prep -top cse_win_equiv_top
select -count t:\$assert

[files]
${root}/rtl/include/
${root}/dv/formal/cse_win_equiv_top.sv
SBY
for module in ${modules}; do
  echo "${root}/rtl/cse/${module}.v" >> "${work}.src/cse_win_equiv.sby"
  echo "gold/${module}.v ${work}.src/gold/${module}.v" >> "${work}.src/cse_win_equiv.sby"
done

start=$(date +%s)
(cd "${work}.src" && sby -f -d "${work}" cse_win_equiv.sby > "${work}.log" 2>&1) || true
echo "[equiv] cse_win: sby finished in $(( $(date +%s) - start )) s"
if [ ! -f "${work}/status" ]; then
  echo "[equiv] cse_win: no status, see ${work}.log"
  tail -20 "${work}.log"
  exit 1
fi
asserts=$(sed -n 's/^\([0-9]*\) objects\.$/\1/p' "${work}/model/design.log" 2> /dev/null | tail -1)
if [ -z "${asserts}" ] || [ "${asserts}" -eq 0 ]; then
  echo "[equiv] cse_win: no matched net was asserted, see ${work}/model/design.log"
  exit 1
fi
echo "[equiv] cse_win: ${asserts} matched nets asserted equal"
verdict=$(cut -d' ' -f1 "${work}/status")
if [ "${verdict}" = "PASS" ]; then
  echo "[equiv] cse_win: proven equivalent by k-induction of depth ${depth}"
else
  echo "[equiv] cse_win: ${verdict}, see ${work}/logfile.txt"
  grep -E "Assert failed|failed|Unknown|ERROR" "${work}/logfile.txt" | head -10
  exit 1
fi
