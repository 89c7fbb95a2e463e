#!/usr/bin/env bash
# Usage: recovery.sh [SCENARIOS]. DV_OUT names the output folder, JOBS the parallel runs.
# RECOVERY_MODEL=1 runs the scenarios through the tracking model instead of the block.
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
out="${DV_OUT:-/tmp/dv}"
jobs="${JOBS:-2}"
count="${1:-10}"
case_file="$root/dv/tests/cases/recovery/recovery_l10k.json"
started=$(date +%s)

mkdir -p "$out/logs" "$out/cases" "$out/model"
if [ -n "${RECOVERY_MODEL:-}" ]; then
  g++ -std=c++17 -O2 -Wall -o "$out/model/recovery_check" "$root/dv/model/recovery_check.cpp" \
    $(ls "$root"/dv/model/model_*.cpp | grep -v model_test.cpp) "$root/dv/model/scenario_io.cpp" || exit 1
elif [ -z "${DV_NO_BUILD:-}" ] || [ ! -x "$out/build_l10k/Vtb" ]; then
  DV_JOBS="$jobs" DV_OUT="$out" "$here/run.sh" --build l10k || exit 1
fi

# Scenario generation and simulation of one seed
run_seed() {
  local seed="$1" folder="$out/cases/recovery_l10k_$1" log="$out/logs/recovery_l10k_l10k_$1.log"
  python3 "$root/dv/scripts/scenario.py" "$case_file" "$folder" --seed "$seed" > "$log" 2>&1 || return 1
  if [ -n "${RECOVERY_MODEL:-}" ]; then
    "$out/model/recovery_check" "$folder" >> "$log" 2>&1
  else
    RECOVERY_CASE="$folder" "$out/build_l10k/Vtb" recovery_l10k "$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" >> "$log" 2>&1
  fi
  local status=$?
  rm -f "$folder/samples.bin"
  return $status
}
export -f run_seed
export out root case_file RECOVERY_MODEL

seq 1 "$count" | xargs -P "$jobs" -I{} bash -c 'run_seed {}; echo "seed {} exit $?"' > "$out/logs/recovery_summary.txt"

# Summary
passed=0
worst=0
for seed in $(seq 1 "$count"); do
  log="$out/logs/recovery_l10k_l10k_$seed.log"
  line="$(grep '^RECOVERY' "$log" 2>/dev/null | tail -n 1)"
  if grep -q "^PASS recovery" "$log" 2>/dev/null; then
    passed=$((passed + 1))
    worst="$(echo "$line" | awk -v w="$worst" '{for (i = 1; i < NF; i++) if ($i == "back_in_track_ms") v = $(i + 1); print (v > w ? v : w)}')"
    echo "seed $seed pass: ${line#RECOVERY }"
  else
    echo "seed $seed FAIL: ${line#RECOVERY } $(tail -n 1 "$log" 2>/dev/null)"
  fi
done
echo "$passed of $count scenarios recovered, worst return to TRACK $worst ms after the signal came back"
echo "wall time $(( $(date +%s) - started )) s"
[ "$passed" -ge $(( (count * 9 + 9) / 10 )) ]
