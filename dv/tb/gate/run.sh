#!/usr/bin/env bash
# Runs one top-level test on a netlist of the block, or of one unit beside the RTL of the others.
# Usage: run.sh NETLIST TEST SEED BUILD [UNIT_MODULE]
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
top="$root/dv/tb/top"
out="${DV_OUT:-/tmp/dv-gate}"
netlist="$1"
test="$2"
seed="$3"
name="${4:-r1k}"
unit="${5:-}"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
folder="$out/build_$name"

[ -s "$netlist" ] || { echo "FAIL $test seed $seed ($name gates): no netlist at $netlist"; exit 1; }

# SCENARIOS
# Only the test's own case is generated where one has its name.
mkdir -p "$out/cases" "$out/logs"
case_files=("$root/dv/tests/cases/$test.json")
[ -f "${case_files[0]}" ] || case_files=("$root"/dv/tests/cases/*.json)
for case_file in "${case_files[@]}"; do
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
# A unit netlist replaces the RTL file of its module and nothing else.
if [ -n "$unit" ]; then
  grep -q "^module $unit" "$netlist" || { echo "FAIL $test seed $seed ($name gates): no module $unit in $netlist"; exit 1; }
  sed -n "/^module $unit\b/,/^endmodule/p" "$netlist" > "$folder/$unit.v"
  grep -v "/$unit.sv$" "$root/rtl/mls_gnss.f" | sed "s|^|$root/rtl/|" > "$folder/sources.f"
  [ "$(wc -l < "$folder/sources.f")" -lt "$(wc -l < "$root/rtl/mls_gnss.f")" ] \
    || { echo "FAIL $test seed $seed ($name gates): $unit.sv is not in rtl/mls_gnss.f"; exit 1; }
  # The RTL around the netlist takes the build's parameters. Without them it
  # elaborates as the default build (32 channels) under a harness and model of
  # this build. The netlist has no parameters left, so the top's overrides on
  # it are dropped, and they must equal those of the netlist.
  design=(-Wno-PINNOTFOUND -F "$root/rtl/builds/$name.f" -f "$folder/sources.f" "$folder/$unit.v")
else
  design=("$netlist")
fi

# DV_VERILATOR replaces the command that builds the model, and DV_GATE_FLAGS
# adds options to it (both are split into words).
verilate="${DV_VERILATOR:-verilator}"
extra="${DV_GATE_FLAGS:-}"
if [ -z "${DV_NO_BUILD:-}" ] || [ ! -x "$folder/Vtb" ]; then
  # shellcheck disable=SC2046,SC2086
  $verilate --cc --exe --build -j "${DV_JOBS:-2}" -O1 --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --top-module mls_gnss $extra \
    -CFLAGS "-std=c++17 -O1 -I$root/dv/model -I$top -DCASES_OUT=\\\"$out/cases\\\"" $defines \
    --Mdir "$folder" -o Vtb \
    "${design[@]}" \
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
