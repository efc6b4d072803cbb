#!/usr/bin/env bash
# Run the array bench on a legal program, then on two that break the load timing rule
set -u
sim="$1"
dir="$2"
shift 2
flags=("$@")

# Give each run its own coverage file, as the runs share one folder
echo "[pea_unit] legal schedule"
"${sim}" "${flags[@]}" +verilator+coverage+file+coverage_legal.dat +prog="${dir}/array.prog" | tee "${dir}/legal.log"
if ! grep -q "^TEST PASSED" "${dir}/legal.log"; then
  echo "[pea_unit] legal schedule failed"
  exit 1
fi

# Expect the bound checker to catch each broken schedule
for hazard in early late; do
  case "${hazard}" in
    early) message="weight load overtook a row" ;;
    late) message="before its weights arrived" ;;
  esac
  echo "[pea_unit] ${hazard} load, expecting the checker to report it"
  "${sim}" "${flags[@]}" +verilator+coverage+file+"coverage_hazard_${hazard}.dat" \
    +prog="${dir}/hazard_${hazard}.prog" > "${dir}/hazard_${hazard}.log" 2>&1
  if ! grep -q "${message}" "${dir}/hazard_${hazard}.log"; then
    echo "[pea_unit] checker missed the ${hazard} load"
    tail -5 "${dir}/hazard_${hazard}.log"
    exit 1
  fi
  grep -m1 "${message}" "${dir}/hazard_${hazard}.log"
done
echo "TEST PASSED"
