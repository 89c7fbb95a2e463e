#!/usr/bin/env bash
set -euo pipefail
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${TEST_BUILD:-${TMPDIR:-/tmp}/mls_tb_host}"
source "$root/dv/cover/unit.sh" "$build" tb_host
rtl="$root/rtl"
total_passed=0
total_failed=0

# Four channels is the smallest build and six has lanes that are not a power of two.
for channels in 4 6; do
  out="$build/ch$channels"
  mkdir -p "$out"
  if ! verilator "${cover_args[@]}" --cc --exe --build --assert --x-assign unique --x-initial unique -j "${JOBS:-2}" \
    -Wno-fatal -Wno-lint -Wno-style -GCHANNELS="$channels" \
    -CFLAGS "-O1 -std=c++17 -I$root/sw -DTB_CHANNELS=$channels" --top-module tb_host -Mdir "$out" \
    "$rtl/pkg/mls_pkg.sv" "$rtl/pkg/mls_axi_pkg.sv" "$rtl/host/mls_host_pkg.sv" \
    "$rtl"/macros/fakeram7_*.sv "$rtl"/macros/fakeregfile_*.sv \
    "$rtl/common/mls_ram_1p.sv" "$rtl/common/mls_ram_1r1w.sv" \
    "$rtl"/host/mls_regs*.sv "$rtl"/host/mls_dma*.sv \
    "$here/tb_host.sv" "$here/tb_host.cpp" > "$out/build.log" 2>&1; then
    cat "$out/build.log"
    total_failed=$((total_failed + 1))
    continue
  fi
  echo "CHANNELS=$channels"
  "$out/Vtb_host" +verilator+rand+reset+2 +verilator+seed+7 > "$out/run.log" 2>&1 || true
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$out/run.log" || true
  summary="$(tail -n 1 "$out/run.log")"
  if [[ "$summary" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    total_passed=$((total_passed + BASH_REMATCH[1]))
    total_failed=$((total_failed + BASH_REMATCH[2]))
  else
    total_failed=$((total_failed + 1))
  fi
done

echo "$total_passed passed, $total_failed failed"
[[ "$total_failed" -eq 0 ]]
