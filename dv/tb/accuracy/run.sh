#!/bin/bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${TEST_BUILD:-${BUILD_DIR:-${TMPDIR:-/tmp}/mls_accuracy_tb}}
source "$root/dv/cover/unit.sh" "$build" tb_accuracy_top
shards=${SHARDS:-8}
rtl="$root/rtl"
mkdir -p "$build"

if ! verilator "${cover_args[@]}" --cc --exe --build --assert -O2 -j "$shards" --top-module tb_accuracy_top -GFFT_POINTS=16384 \
    --output-split 20000 --output-split-cfuncs 1000 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
    -Mdir "$build/obj" -o tb_accuracy -CFLAGS "-std=c++17" \
    "$rtl/pkg/mls_pkg.sv" "$rtl"/acq/mls_*_pkg.sv "$rtl"/macros/*.sv "$rtl/common/mls_ram_1p.sv" \
    "$rtl"/acq/mls_fft*.sv "$rtl"/acq/mls_peak*.sv "$here/tb_accuracy_top.sv" "$here/tb_accuracy.cpp" \
    > "$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "build failed, see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

python3 "$here/accuracy.py" --sim "$build/obj/tb_accuracy" --dir "$build/captures" --shards "$shards"
