#!/usr/bin/env bash
# Usage: recovery.sh [SCENARIOS]. DV_OUT names the output folder, JOBS the parallel runs.
# SEEDS lists the seeds to run instead of 1 to SCENARIOS.
# RECOVERY_MODEL=1 runs the scenarios through the tracking model instead of the block.
# SIGNAL=e1 runs the Galileo E1 scenarios instead of the L1C ones.
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
out="${DV_OUT:-/tmp/dv}"
jobs="${JOBS:-2}"
seeds="${SEEDS:-$(seq -s ' ' 1 "${1:-10}")}"
count=$(echo "$seeds" | wc -w)
case "${SIGNAL:-l1c}" in
  l1c) case_name=recovery_l10k ;;
  e1) case_name=recovery_e1 ;;
  *) echo "unknown SIGNAL ${SIGNAL}, expected l1c or e1"; exit 1 ;;
esac
case_file="$root/dv/tests/cases/recovery/$case_name.json"
started=$(date +%s)

# The testbench of the l10k build with faster simulator and compiler settings than the test
# builds. Assertions stay on, and X values at reset stay randomized.
build_recovery() {
  local folder="$out/build_recovery" defines="" params
  params="$(tr '\n' ' ' < "$root/rtl/builds/l10k.f")"
  for p in $params; do defines="$defines -CFLAGS -D${p#-G}"; done
  mkdir -p "$folder"
  # shellcheck disable=SC2046,SC2086
  verilator --cc --exe --build -j "${DV_JOBS:-$jobs}" -O3 --assert --x-assign fast --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --top-module mls_gnss \
    -CFLAGS "-std=c++17 -I$root/dv/model -DCASES_OUT=\\\"$out/cases\\\"" $defines \
    -MAKEFLAGS "OPT_FAST=-O3 OPT_GLOBAL=-O2 OPT_SLOW=-O1" \
    --Mdir "$folder" -o Vtb \
    -F "$root/rtl/mls_gnss.f" -F "$root/rtl/macros/macros.f" -F "$root/rtl/builds/l10k.f" \
    "$here/main.cpp" "$here/harness.cpp" "$here/rings.cpp" $(ls "$here"/tests*.cpp) \
    $(ls "$root"/dv/model/model_*.cpp | grep -v model_test.cpp) \
    "$root/dv/model/scenario_io.cpp" > "$folder/build.log" 2>&1
}

mkdir -p "$out/logs" "$out/cases" "$out/model"
if [ -n "${RECOVERY_MODEL:-}" ]; then
  g++ -std=c++17 -O2 -Wall -o "$out/model/recovery_check" "$root/dv/model/recovery_check.cpp" \
    $(ls "$root"/dv/model/model_*.cpp | grep -v model_test.cpp) "$root/dv/model/scenario_io.cpp" || exit 1
elif [ -z "${DV_NO_BUILD:-}" ] || [ ! -x "$out/build_recovery/Vtb" ]; then
  build_recovery || { echo "recovery build failed, see $out/build_recovery/build.log"; exit 1; }
fi

# Scenario generation and simulation of one seed
run_seed() {
  local seed="$1" folder="$out/cases/${case_name}_$1" log="$out/logs/${case_name}_l10k_$1.log"
  python3 "$root/dv/scripts/scenario.py" "$case_file" "$folder" --seed "$seed" > "$log" 2>&1 || return 1
  if [ -n "${RECOVERY_MODEL:-}" ]; then
    "$out/model/recovery_check" "$folder" >> "$log" 2>&1
  else
    RECOVERY_CASE="$folder" "$out/build_recovery/Vtb" "$case_name" "$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" >> "$log" 2>&1
  fi
  local status=$?
  rm -f "$folder/samples.bin"
  return $status
}
export -f run_seed
export out root case_file case_name RECOVERY_MODEL

echo "$seeds" | tr ' ' '\n' | grep . | xargs -P "$jobs" -I{} bash -c 'run_seed {}; echo "seed {} exit $?"' > "$out/logs/recovery_summary.txt"

# Summary
passed=0
worst=0
for seed in $seeds; do
  log="$out/logs/${case_name}_l10k_$seed.log"
  line="$(grep '^RECOVERY' "$log" 2>/dev/null | tail -n 1)"
  if grep -q "^PASS recovery" "$log" 2>/dev/null; then
    passed=$((passed + 1))
    worst="$(echo "$line" | awk -v w="$worst" '{for (i = 1; i < NF; i++) if ($i == "back_in_track_ms") v = $(i + 1); print (v > w ? v : w)}')"
    echo "seed $seed pass: ${line#RECOVERY } $(grep '^TIMES' "$log" | tail -n 1 | sed 's/^TIMES //')"
  else
    echo "seed $seed FAIL: ${line#RECOVERY } $(grep '^TIMES' "$log" 2>/dev/null | tail -n 1 | sed 's/^TIMES //') $(tail -n 1 "$log" 2>/dev/null)"
  fi
done
echo "seeds run: $seeds"
echo "$passed of $count scenarios recovered, worst return to TRACK $worst ms after the signal came back"
echo "wall time $(( $(date +%s) - started )) s"
[ "$passed" -ge $(( (count * 9 + 9) / 10 )) ]
