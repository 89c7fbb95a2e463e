#!/bin/bash
# Builds the peak search testbench at two sizes and checks random job streams.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$(mktemp -d)}
source "$root/dv/cover/unit.sh" "$build" tb_peak
seeds=${SEEDS:-"1 2 3 4"}
passed=0
failed=0

for points in 1024 2048; do
  dir="$build/peak_$points"
  mkdir -p "$dir"
  if ! verilator "${cover_args[@]}" --binary --timing -j 4 -Wno-fatal -Wno-lint -Wno-style --assert \
      -GFFT_POINTS=$points --top-module tb_peak -Mdir "$dir/obj" -o sim \
      "$root/rtl/pkg/mls_pkg.sv" "$root/rtl/acq/mls_acq_pkg.sv" "$root/rtl/acq/mls_peak_list.sv" \
      "$root/rtl/acq/mls_peak_merge.sv" "$root/rtl/acq/mls_peak.sv" \
      "$here/tb_peak.sv" > "$dir/build.log" 2>&1; then
    tail -20 "$dir/build.log"
    echo "build failed for $points points"
    failed=$((failed + 1))
    continue
  fi
  for seed in $seeds; do
    if (cd "$dir" && python3 "$here/check_peak.py" --sim "$dir/obj/sim" --points "$points" \
        --seed "$seed" --jobs "${JOBS:-40}"); then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
