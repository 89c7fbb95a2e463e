#!/usr/bin/env bash
# Builds the loop engine testbench at 32 and 8 channels and runs both from random initial state.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${TEST_BUILD:-/tmp/loop/tb}
source "$root/dv/cover/unit.sh" "$build" tb_loop
sources=(
  "$root/rtl/pkg/mls_pkg.sv"
  "$root/rtl/track/mls_loop_pkg.sv"
  "$root/rtl/macros/fakeram7_64x256.sv"
  "$root/rtl/common/mls_ram_1p.sv"
  "$root/rtl/common/mls_ram_1r1w.sv"
  "$root/rtl/common/mls_cordic.sv"
  "$root/rtl/track/mls_loop_datapath.sv"
  "$root/rtl/track/mls_loop_program.sv"
  "$root/rtl/track/mls_loop_events.sv"
  "$root/rtl/track/mls_loop_regs.sv"
  "$root/rtl/track/mls_loop_fsm.sv"
  "$root/rtl/track/mls_loop_queue.sv"
  "$root/rtl/track/mls_loop_sync.sv"
  "$root/rtl/track/mls_loop_handover.sv"
  "$root/rtl/track/mls_loop_inputs.sv"
  "$root/rtl/track/mls_loop_intake.sv"
  "$root/rtl/track/mls_loop_loads.sv"
  "$root/rtl/track/mls_loop_parity.sv"
  "$root/rtl/track/mls_loop_post.sv"
  "$root/rtl/track/mls_loop_word.sv"
  "$root/rtl/track/mls_loop_seq.sv"
  "$root/rtl/track/mls_loop_set.sv"
  "$root/rtl/track/mls_loop.sv"
  "$here/tb_loop.sv"
)

passed=0
failed=0
for channels in 32 8; do
  dir="$build/c$channels"
  mkdir -p "$dir"
  if ! verilator "${cover_args[@]}" --cc --exe --build -j 2 --assert --x-initial unique --x-assign unique \
      -Wno-fatal -Wno-lint -Wno-style --top-module tb_loop -GCHANNELS="$channels" \
      -CFLAGS "-O2 -std=c++17 -DCHANNELS=$channels -I$here" \
      --Mdir "$dir" -o tb_loop "${sources[@]}" "$here/tb_loop.cpp" > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "build c$channels failed"
    failed=$((failed + 1))
    continue
  fi
  "$dir/tb_loop" +verilator+rand+reset+2 +verilator+seed+7 | tee "$dir/run.log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/run.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "c$channels stopped early"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$line" | cut -d' ' -f3)))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
