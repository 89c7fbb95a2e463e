#!/usr/bin/env bash
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
out="${DV_OUT:-/tmp/dv}"
list="$here/tests.txt"

build() {
  local name="$1" folder="$out/build_$1"
  local params
  params="$(tr '\n' ' ' < "$root/rtl/builds/$name.f")"
  local defines=""
  for p in $params; do defines="$defines -CFLAGS -D${p#-G}"; done
  mkdir -p "$folder"
  local coverage="--coverage-line --coverage-user --output-split-cfuncs 1000" cover_points="-F $root/dv/cover/cover.f"
  [ "${DV_COVERAGE:-1}" = "0" ] && coverage="" && cover_points=""
  # shellcheck disable=SC2046,SC2086
  verilator --cc --exe --build -j "${DV_JOBS:-8}" -O2 --assert --x-assign unique --x-initial unique $coverage \
    -Wno-fatal -Wno-lint -Wno-style --top-module mls_gnss \
    -CFLAGS "-std=c++17 -I$root/dv/model -DCASES_OUT=\\\"$out/cases\\\"" $defines \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
    --Mdir "$folder" -o Vtb \
    -F "$root/rtl/mls_gnss.f" -F "$root/rtl/macros/macros.f" -F "$root/rtl/builds/$name.f" $cover_points \
    "$here/main.cpp" "$here/harness.cpp" "$here/rings.cpp" $(ls "$here"/tests*.cpp) \
    $(ls "$root"/dv/model/model_*.cpp | grep -v model_test.cpp) \
    "$root/dv/model/scenario_io.cpp" > "$folder/build.log" 2>&1
}

scenarios() {
  mkdir -p "$out/cases"
  for case_file in "$root"/dv/tests/cases/*.json; do
    echo "$case_file $out/cases/$(basename "$case_file" .json)"
  done | xargs -P "$(nproc)" -L 1 sh -c 'python3 "$0" "$1" "$2" --seed 1' "$root/dv/scripts/scenario.py"
}

run_one() {
  local test="$1" seed="$2" name="$3" log="$out/logs/$1_$3_$2.log"
  mkdir -p "$out/logs"
  if [ ! -x "$out/build_$name/Vtb" ]; then
    echo "FAIL $test seed $seed ($name): no testbench binary, see $out/build_$name/build.log" | tee "$log"
    return 1
  fi
  mkdir -p "$out/coverage"
  local start=$SECONDS
  DV_COVERAGE_FILE="$out/coverage/$1_$3_$2.dat" "$out/build_$name/Vtb" "$test" "$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" > "$log" 2>&1
  local status=$?
  echo "$test $seed $name $((SECONDS - start))" >> "$out/times.txt"
  tail -n 1 "$log"
  return $status
}

# --build NAME only builds the testbench of one build.
if [ "${1:-}" = "--build" ]; then
  build "$2" || { echo "build $2 failed, see $out/build_$2/build.log"; exit 1; }
  exit 0
fi

# --cases writes the scenario cases and clears the coverage data and times of earlier runs.
if [ "${1:-}" = "--cases" ]; then
  rm -rf "$out/coverage" "$out/times.txt"
  scenarios || { echo "scenario generation failed"; exit 1; }
  exit 0
fi

# --run TEST SEED NAME runs one test on the testbench and cases that are already there.
if [ "${1:-}" = "--run" ]; then
  run_one "$2" "$3" "$4"
  exit $?
fi

# --model builds the reference model alone and runs its self-tests on the cases.
if [ "${1:-}" = "--model" ]; then
  passed=0
  failed=0
  mkdir -p "$out/model"
  if g++ -std=c++17 -O2 -Wall -o "$out/model/model_test" "$root"/dv/model/model_*.cpp "$root"/dv/model/scenario_io.cpp; then
    for check in "self" "fft" "acq acq_l2c_cm 1024" "acq acq_l2c_cm 4096" "acq acq_l1c_pilot 4096" "acq e1_acq 4096" \
        "lane acq_l1c_pilot" "lane acq_l2c_cm" "track track_l1c" "l2c l2c_track" \
        "cl l2c_cl 1024"; do
      set -- $check
      case "$1" in
        self) "$out/model/model_test" ;;
        fft) python3 "$root/dv/model/check_fft.py" "$out/model/model_test" "$out/model" ;;
        acq) "$out/model/model_test" acq "$out/cases/$2" "$3" | tail -n 1 ;;
        lane) "$out/model/model_test" lane "$out/cases/$2" | tail -n 1 ;;
        track) "$out/model/model_test" track "$out/cases/$2" | tail -n 1 ;;
        l2c) "$out/model/model_test" l2c "$out/cases/$2" | tail -n 1 ;;
        cl) "$out/model/model_test" cl "$out/cases/$2" "$3" | tail -n 1 ;;
      esac
      if [ "${PIPESTATUS[0]}" -eq 0 ]; then passed=$((passed + 1)); else failed=$((failed + 1)); echo "FAIL model $check"; fi
    done
  else
    failed=$((failed + 1))
    echo "FAIL model build"
  fi
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit $?
fi

if [ $# -ge 2 ]; then
  scenarios || { echo "scenario generation failed"; echo "0 passed, 1 failed"; exit 1; }
  name="${3:-r1k}"
  # DV_NO_BUILD=1 reuses an existing testbench binary.
  if [ -z "${DV_NO_BUILD:-}" ] || [ ! -x "$out/build_$name/Vtb" ]; then
    build "$name" || echo "build $name failed, see $out/build_$name/build.log"
  fi
  run_one "$1" "$2" "$name"
  exit $?
fi

# The model checks, every build and every listed test, scheduled by the test runner. A test starts
# once its build is there, the longest chains first (times.txt).
exec python3 "$root/dv/run_tests.py" --top "$list" --top-out "$out" --build "$out/runs" \
  --jobs "${TEST_JOBS:-$(nproc)}" --build-jobs "${DV_JOBS:-2}"
