#!/usr/bin/env bash
# Run the array bench on two legal programs, then on three that break the load timing rules
set -u
sim="$1"
dir="$2"
shift 2
flags=("$@")

# Give each run its own coverage file, as the runs share one folder
for program in array checkrows; do
  case "${program}" in
    array) run=legal ;;
    *) run="${program}" ;;
  esac
  echo "[pea_unit] legal schedule ${program}"
  "${sim}" "${flags[@]}" +verilator+coverage+file+"coverage_${run}.dat" +prog="${dir}/${program}.prog" \
    | tee "${dir}/${run}.log"
  if ! grep -q "^TEST PASSED" "${dir}/${run}.log"; then
    echo "[pea_unit] legal schedule ${program} failed"
    exit 1
  fi
done

# Expect the bound checker to catch each broken schedule
for hazard in early late check; do
  case "${hazard}" in
    early | check) message="weight load overtook a row" ;;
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
