#!/usr/bin/env bash
# Runs one top-level test on a synthesized netlist of the block.
# Usage: run.sh NETLIST TEST SEED BUILD
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
top="$root/dv/tb/top"
out="${DV_OUT:-/tmp/dv-gate}"
netlist="$1"
test="$2"
seed="$3"
name="${4:-r1k}"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
folder="$out/build_$name"

[ -s "$netlist" ] || { echo "FAIL $test seed $seed ($name gates): no netlist at $netlist"; exit 1; }

# SCENARIOS
mkdir -p "$out/cases" "$out/logs"
for case_file in "$root"/dv/tests/cases/*.json; do
  python3 "$root/dv/scripts/scenario.py" "$case_file" "$out/cases/$(basename "$case_file" .json)" --seed 1 \
    || { echo "FAIL $test seed $seed ($name gates): scenario generation"; exit 1; }
done

# BUILD
# The flip-flops come from the platform's dff.v, because the simulator does not
# read the table primitives of the sequential cell library. The macros keep
# their behavioural models.
params="$(tr '\n' ' ' < "$root/rtl/builds/$name.f")"
defines=""
for p in $params; do defines="$defines -CFLAGS -D${p#-G}"; done
mkdir -p "$folder"
if [ -z "${DV_NO_BUILD:-}" ] || [ ! -x "$folder/Vtb" ]; then
  # shellcheck disable=SC2046,SC2086
  verilator --cc --exe --build -j "${DV_JOBS:-2}" -O1 --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --top-module mls_gnss \
    -CFLAGS "-std=c++17 -O1 -I$root/dv/model -I$top -DCASES_OUT=\\\"$out/cases\\\"" $defines \
    --Mdir "$folder" -o Vtb \
    "$netlist" \
    "$cells"/asap7sc7p5t_AO_RVT_TT_201020.v "$cells"/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
    "$cells"/asap7sc7p5t_OA_RVT_TT_201020.v "$cells"/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
    "$cells"/dff.v "$cells"/empty.v \
    -F "$root/rtl/macros/macros.f" \
    "$top/main.cpp" "$top/harness.cpp" "$top/rings.cpp" $(ls "$top"/tests*.cpp) \
    $(ls "$root"/dv/model/model_*.cpp | grep -v model_test.cpp) \
    "$root/dv/model/scenario_io.cpp" > "$folder/build.log" 2>&1 \
    || { echo "FAIL $test seed $seed ($name gates): build failed, see $folder/build.log"; exit 1; }
fi

# RUN
log="$out/logs/${test}_${name}_$seed.log"
"$folder/Vtb" "$test" "$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
status=$?
tail -n 1 "$log"
exit $status
