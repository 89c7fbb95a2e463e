#!/usr/bin/env bash
# Builds and runs the verification-unit testbench under Verilator.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${VERIFY_BUILD:-${TMPDIR:-/tmp}/verify-tb}

# ARGUMENTS
# No argument builds and runs every block, --build only builds, and a part number builds if needed
# and runs that part, with its log and coverage data in VERIFY_OUT.
part=""
case "${1:-}" in
  "") out=${VERIFY_OUT:-$build} ;;
  --build) out=${VERIFY_OUT:-$build} ;;
  [1-9]) part=$1 out=${VERIFY_OUT:-$build/part$1} ;;
  *) echo "usage: run.sh [--build | PART]"; echo "0 passed, 1 failed"; exit 1 ;;
esac
mkdir -p "$build" "$out"

# BUILD
# Parts that share a build folder take turns, and the bench is compiled only when a source has changed.
exec 9> "$build/build.lock"
flock 9
source "$root/dv/cover/unit.sh" "$build" tb_verify

rtl=(
  "$root/rtl/lint/waivers.vlt"
  "$root/rtl/pkg/mls_pkg.sv"
  "$root/rtl/track/mls_verify_pkg.sv"
  "$root/rtl/common/mls_ram_1r1w.sv"
  "$root/rtl/common/mls_ram_1p.sv"
  "$root/rtl/macros/fakeram7_64x256.sv"
  "$root/rtl/common/mls_lfsr_jump.sv"
  "$root/rtl/common/mls_code_gen.sv"
  "$root/rtl/track/mls_verify_prop.sv"
  "$root/rtl/track/mls_verify_jump.sv"
  "$root/rtl/track/mls_verify_lfsr.sv"
  "$root/rtl/track/mls_verify_place.sv"
  "$root/rtl/track/mls_verify_generators.sv"
  "$root/rtl/track/mls_verify_phase.sv"
  "$root/rtl/track/mls_verify_decide.sv"
  "$root/rtl/track/mls_verify_cache.sv"
  "$root/rtl/track/mls_verify_tally.sv"
  "$root/rtl/track/mls_verify_frame.sv"
  "$root/rtl/track/mls_verify_dwells.sv"
  "$root/rtl/track/mls_verify_setup.sv"
  "$root/rtl/track/mls_verify_report.sv"
  "$root/rtl/track/mls_verify_seq.sv"
  "$root/rtl/track/mls_verify_task.sv"
  "$root/rtl/track/mls_verify_pipe.sv"
  "$root/rtl/track/mls_verify_regs.sv"
  "$root/rtl/track/mls_verify_dispatch.sv"
  "$root/rtl/track/mls_verify.sv"
  "$here/tb_verify.sv"
)

if ! verilator "${cover_args[@]}" --cc --exe --build -j "${JOBS:-2}" --assert -Wall -Wno-fatal \
    --top-module tb_verify -Mdir "$build/obj" -o tb_verify \
    -CFLAGS "-O2 -std=c++17 -I$here" \
    "${rtl[@]}" "$here/tb_verify.cpp" > "$out/build.log" 2>&1; then
  tail -n 40 "$out/build.log"
  echo "build of the testbench failed"
  echo "0 passed, 1 failed"
  exit 1
fi
flock -u 9
[ "${1:-}" = "--build" ] && exit 0

# RUN
plusargs=()
if [ -n "$part" ]; then
  plusargs=("+part=$part")
  if [ -n "${DV_COVERAGE_DIR:-}" ]; then
    export DV_COVERAGE_DIR="$out/coverage"
    rm -rf "$DV_COVERAGE_DIR"
    mkdir -p "$DV_COVERAGE_DIR"
  fi
fi
"$build/obj/tb_verify" "${plusargs[@]}" 2>&1 | tee "$out/run.log"
status=${PIPESTATUS[0]}

# An assertion stops the simulation before the summary line.
if ! tail -n 1 "$out/run.log" | grep -Eq '^[0-9]+ passed, [0-9]+ failed$'; then
  echo "testbench stopped early with status $status"
  echo "0 passed, 1 failed"
  exit 1
fi
exit "$status"
