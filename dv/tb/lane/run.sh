#!/bin/bash
# Builds the lane unit test for three lane shapes and runs each. The last line counts the checks.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-/tmp/lane/tb}
seed=${SEED:-1}
source "$root/dv/cover/unit.sh" "$build"
samples=${SAMPLES:-70000}
jobs=${DV_JOBS:-4}
sources=(
  "$root/rtl/pkg/mls_pkg.sv"
  "$root/rtl/track/mls_lane_pkg.sv"
  "$root/rtl/common/mls_code_gen.sv"
  "$root/rtl/common/mls_lfsr_jump.sv"
  "$root/rtl/common/mls_ram_1p.sv"
  "$root/rtl/common/mls_ram_1r1w.sv"
  "$root"/rtl/macros/fakeram*.sv
  "$root"/rtl/macros/fakeregfile*.sv
  "$root/rtl/track/mls_lane_codemem.sv"
  "$root/rtl/track/mls_lane_pending.sv"
  "$root/rtl/track/mls_lane_jump.sv"
  "$root/rtl/track/mls_lane_apply.sv"
  "$root/rtl/track/mls_lane_nco.sv"
  "$root/rtl/track/mls_lane_recount.sv"
  "$root/rtl/track/mls_lane_arms.sv"
  "$root/rtl/track/mls_lane_acc.sv"
  "$root/rtl/track/mls_lane_fifo.sv"
  "$root/rtl/track/mls_lane_writeback.sv"
  "$root/rtl/track/mls_lane_back.sv"
  "$root/rtl/track/mls_lane_control.sv"
  "$root/rtl/track/mls_lane.sv"
)

lead=$(sed -n 's/.*L2C_STEP_LEAD = \([0-9]*\);.*/\1/p' "$root/rtl/pkg/mls_pkg.sv")
if [ -z "$lead" ]; then
  echo "FAIL no L2C_STEP_LEAD in the package"
  exit 1
fi

passed=0
failed=0
# The last shape holds the product's code memory, so its L1C codes are 10,230 chips and its E1 codes 4,092.
for config in "1 8 1023" "0 16 1023" "0 16 10230"; do
  set -- $config
  lane=$1
  slots=$2
  chips=$3
  name="lane${lane}_s${slots}"
  [ "$chips" != 1023 ] && name="${name}_c${chips}"
  dir="$build/$name"
  # The generated makefile also searches the parent of its folder for objects, so that parent holds none.
  mkdir -p "$dir/obj"
  if ! verilator "${cover_args[@]}" --cc --exe --build -j "$jobs" --assert --x-initial unique --x-assign unique \
      -Wno-fatal -Wno-lint -Wno-style --top-module mls_lane \
      -GLANE="$lane" -GSLOTS_USED="$slots" -GCODE_CHIPS="$chips" -GACC_WIDTH=24 -GCODE_READERS=3 \
      -CFLAGS "-O2 -std=c++17 -I$here -DLANE=$lane -DSLOTS_USED=$slots -DCODE_CHIPS=$chips -DACC_WIDTH=24 -DL2C_STEP_LEAD=$lead" \
      --Mdir "$dir/obj" -o tb_lane "${sources[@]}" "$here/tb_lane.cpp" > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "build lane $lane, $slots slots, $chips chips failed"
    failed=$((failed + 1))
    continue
  fi
  echo "lane $lane, $slots slots, $chips chips"
  COVERAGE_FILE="${DV_COVERAGE_DIR:-$dir}/$name.dat" "$dir/obj/tb_lane" "$seed" "$samples" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL' "$dir/run.log")))
  if ! grep -q 'passed, .* failed' "$dir/run.log"; then
    echo "lane $lane, $slots slots, $chips chips stopped early"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
