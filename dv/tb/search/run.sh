#!/bin/bash
# Builds the acquisition chain at one size and runs an L1C and an E1C search, reporting bin and search cycles.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-${TMPDIR:-/tmp}/mls_search_tb}
points=${POINTS:-65536}
chips=${CHIPS:-10230}
per_chip=${SAMPLES_PER_CHIP:-16}
bins=${BINS:-161}
jobs=${JOBS:-2}
dir="$build/n$points"
mkdir -p "$dir"

rtl=()
while read -r file; do
  case "$file" in
    pkg/mls_pkg.sv | pkg/mls_axi_pkg.sv | acq/* | common/mls_ram_1p.sv | common/mls_code_gen.sv | common/mls_lfsr_jump.sv)
      rtl+=("$root/rtl/$file") ;;
  esac
done < "$root/rtl/mls_gnss.f"

if ! verilator --cc --exe --build --assert -O2 -j "$jobs" --top-module tb_search_top \
    -GFFT_POINTS="$points" -GCODE_CHIPS="$chips" -Mdir "$dir/obj" -o tb_search \
    -CFLAGS "-O2 -std=c++17" "${rtl[@]}" "$root"/rtl/macros/fakeram*.sv "$here/tb_search_top.sv" \
    "$here/tb_search.cpp" > "$dir/build.log" 2>&1; then
  tail -20 "$dir/build.log"
  echo "FAIL build, see $dir/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# An L1C pilot search, then an E1C search on a dwell of two E1C periods.
status=0
for signal in ${SIGNALS:-pilot e1c}; do
  if [ "$signal" = e1c ]; then
    args=(--chips "${E1C_CHIPS:-4092}" --e1c)
  else
    args=(--chips "$chips")
  fi
  start=$(date +%s)
  "$dir/obj/tb_search" --points "$points" "${args[@]}" --samples-per-chip "$per_chip" --bins "$bins" \
    --bin-first "$((-(bins / 2)))" --seed "${SEED:-1}" ${HOLD:+--hold "$HOLD"} | tee "$dir/search_$signal.log"
  [ "${PIPESTATUS[0]}" -eq 0 ] || status=1
  echo "wall time $(( $(date +%s) - start )) s" | tee -a "$dir/search_$signal.log"
done
exit "$status"
