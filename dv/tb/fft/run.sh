#!/bin/bash
set -u
REPO=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD_DIR=${BUILD_DIR:-${TMPDIR:-/tmp}/mls_fft_tb}
source "$REPO/dv/cover/unit.sh" "$BUILD_DIR" tb_fft_top tb_bank_conflict
SIZES=${SIZES:-"1024 2048 4096 16384"}
JOBS=${JOBS:-4}

# PARTS
# Without arguments the conflict check and every size run. Arguments pick parts (conflict, or a
# size), so that make test can run the sizes as tests of their own.
conflict=1
if [[ $# -gt 0 ]]; then
  conflict=0
  SIZES=""
  for part in "$@"; do
    case $part in
      conflict) conflict=1 ;;
      [1-9]*[0-9]) SIZES="$SIZES $part" ;;
      *) echo "usage: run.sh [conflict] [SIZE...]"; echo "0 passed, 1 failed"; exit 1 ;;
    esac
  done
fi
TB="$REPO/dv/tb/fft"
RTL="$REPO/rtl/pkg/mls_pkg.sv $REPO/rtl/pkg/mls_axi_pkg.sv $REPO/rtl/acq/mls_acq_pkg.sv $REPO/rtl/macros/fakeram*.sv $REPO/rtl/common/mls_ram_1p.sv $REPO/rtl/acq/mls_fft*.sv"

passed=0
failed=0
count() {
  local log=$1
  local line
  line=$(tail -n 1 "$log")
  if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    echo "FAIL $log: no result line"
    failed=$((failed + 1))
  fi
}

# BANK CONFLICT ASSERTION MUST FIRE
if [[ $conflict -eq 1 ]]; then
  conflict_dir="$BUILD_DIR/conflict"
  mkdir -p "$conflict_dir"
  if verilator --binary --assert -Wno-fatal --top-module tb_bank_conflict -Mdir "$conflict_dir" -o sim \
      $RTL "$TB/tb_bank_conflict.sv" > "$conflict_dir/build.log" 2>&1; then
    "$conflict_dir/sim" > "$conflict_dir/run.log" 2>&1
    if grep -q "bank conflict in bank" "$conflict_dir/run.log"; then
      echo "bank conflict assertion fires on a forced conflict"
      passed=$((passed + 1))
    else
      echo "FAIL bank conflict assertion did not fire"
      failed=$((failed + 1))
    fi
  else
    echo "FAIL conflict testbench build, see $conflict_dir/build.log"
    failed=$((failed + 1))
  fi
fi

# ENGINE AT EACH SIZE
# The sizes build and run side by side, each writing its failures to its own folder. Only the
# fast code is optimized, and the model is split into files that compile in parallel.
one_size() {
  local points=$1 dir="$BUILD_DIR/n$1"
  mkdir -p "$dir"
  rm -f "$dir/failed"
  if ! verilator "${cover_args[@]}" --cc --exe --build --assert -O2 -j "$JOBS" --top-module tb_fft_top -GFFT_POINTS="$points" \
      --output-split 20000 --output-split-cfuncs 1000 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
      -Mdir "$dir/obj" -o tb_fft -CFLAGS "-std=c++17" $RTL "$TB/tb_fft_top.sv" "$TB/tb_fft.cpp" > "$dir/build.log" 2>&1; then
    echo "FAIL N=$points build, see $dir/build.log"
    echo 1 > "$dir/failed"
    return
  fi
  python3 "$TB/fft_ref.py" gen --points "$points" --dir "$dir/vectors" --seed "$((points + ${SEED:-0}))" || { echo 1 > "$dir/failed"; return; }
  "$dir/obj/tb_fft" --points "$points" --plan "$dir/vectors/plan.txt" --log "$dir/stream.log" > "$dir/sim.log" 2>&1
  sim_status=$?
  if [[ $sim_status -ne 0 ]]; then
    echo "FAIL N=$points simulation exit $sim_status, see $dir/sim.log"
    echo 1 > "$dir/failed"
  fi
  python3 "$TB/fft_ref.py" check --points "$points" --dir "$dir/vectors" --log "$dir/stream.log" > "$dir/check.log"
}

for points in $SIZES; do
  mkdir -p "$BUILD_DIR/n$points"
  rm -f "$BUILD_DIR/n$points/check.log"
  one_size "$points" > "$BUILD_DIR/n$points/size.log" 2>&1 &
done
wait
for points in $SIZES; do
  dir="$BUILD_DIR/n$points"
  cat "$dir/size.log"
  [[ -f "$dir/failed" ]] && failed=$((failed + 1))
  if [[ -f "$dir/check.log" ]]; then
    cat "$dir/check.log"
    count "$dir/check.log"
  fi
done

# A run that checked nothing has failed.
[[ $((passed + failed)) -eq 0 ]] && failed=1
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
