#!/usr/bin/env bash
# Counts register toggles of the acquisition and verification units over a window of a top-level test.
# Usage: run.sh OUT TEST SEED BUILD [FROM CYCLES]. ACTIVITY_ROOT names the tree whose RTL is measured.
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
rtl_root="${ACTIVITY_ROOT:-$root}"
out="$1" test="$2" seed="$3" name="$4" first="${5:-200000}" length="${6:-20000}"
top="$root/dv/tb/top"
folder="$out/build_$name"
mkdir -p "$folder"

params="$(tr '\n' ' ' < "$rtl_root/rtl/builds/$name.f")"
defines=""
for p in $params; do defines="$defines -CFLAGS -D${p#-G}"; done

# BUILD
if [ ! -x "$folder/Vtb" ]; then
  # shellcheck disable=SC2046,SC2086
  if ! verilator --cc --exe --build -j "${DV_JOBS:-2}" -O2 --assert --x-assign unique --x-initial unique \
      --coverage-toggle --coverage-max-width 4096 -Wno-fatal -Wno-lint -Wno-style --top-module mls_gnss \
      -CFLAGS "-std=c++17 -I$root/dv/model -DCASES_OUT=\\\"$out/cases\\\"" $defines \
      -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
      --Mdir "$folder" -o Vtb "$here/activity.vlt" \
      -F "$rtl_root/rtl/mls_gnss.f" -F "$rtl_root/rtl/macros/macros.f" -F "$rtl_root/rtl/builds/$name.f" \
      "$here/mls_activity_window.sv" \
      "$top/main.cpp" "$top/harness.cpp" "$top/rings.cpp" $(ls "$top"/tests*.cpp) \
      $(ls "$root"/dv/model/model_*.cpp | grep -v model_test.cpp) \
      "$root/dv/model/scenario_io.cpp" > "$folder/build.log" 2>&1; then
    tail -n 20 "$folder/build.log"
    echo "activity build failed"
    exit 1
  fi
fi

# CASES
mkdir -p "$out/cases"
for case_file in "$root"/dv/tests/cases/*.json; do
  case_out="$out/cases/$(basename "$case_file" .json)"
  [ -d "$case_out" ] || python3 "$root/dv/scripts/scenario.py" "$case_file" "$case_out" --seed 1 || exit 1
done

# RUN
data="$out/${test}_${name}_${seed}_${first}.dat"
rm -f "$data"
DV_ACTIVITY_FILE="$data" "$folder/Vtb" "$test" "$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +activity_from="$first" +activity_cycles="$length" > "$out/${test}_${name}_${seed}.log" 2>&1
status=$?
tail -n 1 "$out/${test}_${name}_${seed}.log"
if [ ! -s "$data" ]; then
  echo "no activity data: the test ended before cycle $((first + length))"
  exit 1
fi
python3 "$here/activity.py" "$data" "$length"
exit $status
