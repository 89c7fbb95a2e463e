#!/bin/bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${TEST_BUILD:-${TMPDIR:-/tmp}/mls_fe_tb}
jobs=${JOBS:-2}
seed=${SEED:-1}
source "$root/dv/cover/unit.sh" "$build" mls_fe_tb mls_snap_sched_tb
sources=(
  "$root/rtl/pkg/mls_pkg.sv"
  "$root/rtl/common/mls_sync.sv"
  "$root/rtl/common/mls_ram_1r1w.sv"
  "$root/rtl/macros/fakeregfile_32x46.sv"
  "$root/rtl/macros/fakeregfile_64x64.sv"
  "$root/rtl/macros/fakeregfile_128x64.sv"
  "$root/rtl/common/mls_cdc_fifo.sv"
  "$root/rtl/fe/mls_fe_histogram.sv"
  "$root/rtl/fe/mls_fe_blank.sv"
  "$root/rtl/fe/mls_fe_port.sv"
  "$root/rtl/fe/mls_snapshot.sv"
  "$root/rtl/fe/mls_timebase.sv"
  "$here/mls_fe_tb.sv"
)
models=($(ls "$root"/dv/model/model_*.cpp | grep -v model_test.cpp) "$root/dv/model/scenario_io.cpp")

passed=0
failed=0
for config in "4 8" "2 32"; do
  set -- $config
  width=$1
  channels=$2
  dir="$build/w${width}_c${channels}"
  mkdir -p "$dir"
  if ! verilator "${cover_args[@]}" --cc --exe --build -j "$jobs" --assert --x-initial unique --x-assign unique \
      -Wno-fatal -Wno-lint -Wno-style --top-module mls_fe_tb \
      -GSAMPLE_WIDTH="$width" -GCHANNELS="$channels" \
      -CFLAGS "-O2 -std=c++17 -DSAMPLE_WIDTH=$width -DCHANNELS=$channels -I$root/dv/model" \
      --Mdir "$dir" -o fe_test "${sources[@]}" "$here/fe_test.cpp" "${models[@]}" > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "build w$width c$channels failed"
    failed=$((failed + 1))
    continue
  fi
  "$dir/fe_test" "$seed" | tee "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL' "$dir/run.log")))
  if ! grep -q 'passed, .* failed' "$dir/run.log"; then
    echo "w$width c$channels stopped early"
    failed=$((failed + 1))
  fi
done

# Snapshot schedule across the 2^32 boundary of the sample time
dir="$build/schedule"
mkdir -p "$dir"
if ! verilator "${cover_args[@]}" --binary --timing -j "$jobs" --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module mls_snap_sched_tb --Mdir "$dir" -o schedule_test \
    "$root/rtl/pkg/mls_pkg.sv" "$root/rtl/common/mls_ram_1r1w.sv" \
    "$root/rtl/macros/fakeregfile_32x46.sv" "$root/rtl/macros/fakeregfile_64x64.sv" \
    "$root/rtl/macros/fakeregfile_128x64.sv" "$root/rtl/fe/mls_snapshot.sv" \
    "$here/mls_snap_sched_tb.sv" > "$dir/build.log" 2>&1; then
  tail -n 30 "$dir/build.log"
  echo "build schedule failed"
  failed=$((failed + 1))
else
  "$dir/schedule_test" +verilator+seed+"$seed" +verilator+coverage+file+"$dir/coverage.dat" | tee "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL' "$dir/run.log")))
  if ! grep -q 'passed, .* failed' "$dir/run.log"; then
    echo "schedule stopped early"
    failed=$((failed + 1))
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
