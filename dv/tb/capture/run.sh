#!/bin/bash
# Builds the capture testbench per size and checks dwells against the model.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$(mktemp -d)}
source "$root/dv/cover/unit.sh" "$build" tb_capture
seeds=${SEEDS:-"1 2 3"}
pkg=${PKG:-$root/rtl/pkg/mls_pkg.sv}
passed=0
failed=0

# points:dwell, accumulate when points <= dwell, fill otherwise. The last two are the shortest
# dwells the job push takes at their sizes, where a sample fills up to 21 points in its frame.
for case in 1024:4092 4096:4092 1024:2560 16384:4092 2048:98 65536:3121; do
  points=${case%%:*}
  dwell=${case##*:}
  dir="$build/capture_$points"
  if [ "$points" -gt "$dwell" ] && grep -Eq 'logic \[31:0\] +step;' "$pkg"; then
    echo "FAIL points=$points dwell=$dwell: the job step field has 32 bits, the fill case needs S >= 2^32"
    failed=$((failed + 1))
    continue
  fi
  if [ ! -x "$dir/obj/sim" ]; then
    mkdir -p "$dir"
    if ! verilator "${cover_args[@]}" --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style --assert \
        -GFFT_POINTS=$points --top-module tb_capture -Mdir "$dir/obj" -o sim \
        "$pkg" "$root/rtl/acq/mls_acq_pkg.sv" "$root/rtl/acq/mls_acq_capture.sv" \
        "$here/tb_capture.sv" > "$dir/build.log" 2>&1; then
      tail -20 "$dir/build.log"
      echo "build failed for $points points"
      failed=$((failed + 1))
      continue
    fi
  fi
  for seed in $seeds; do
    if (cd "$dir" && python3 "$here/check_capture.py" --sim "$dir/obj/sim" \
        --points "$points" --dwell "$dwell" --seed "$seed"); then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
