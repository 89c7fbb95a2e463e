#!/bin/bash
# Builds the replica testbench per FFT size and checks each case against the NumPy model.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${TEST_BUILD:-$(mktemp -d)}
source "$root/dv/cover/unit.sh" "$build" tb_replica
passed=0
failed=0

build_sim() {
  local points=$1
  local dir="$build/replica_$points"
  if [ ! -x "$dir/obj/sim" ]; then
    mkdir -p "$dir"
    if ! verilator "${cover_args[@]}" --binary --timing -j 2 -Wall -Wno-fatal --assert \
        -GFFT_POINTS="$points" --top-module tb_replica -Mdir "$dir/obj" -o sim \
        "$root/rtl/lint/waivers.vlt" "$root/rtl/pkg/mls_pkg.sv" "$root/rtl/acq/mls_acq_pkg.sv" \
        "$root"/rtl/macros/fakeram*.sv "$root/rtl/common/mls_ram_1p.sv" \
        "$root/rtl/common/mls_lfsr_jump.sv" \
        "$root/rtl/common/mls_code_gen.sv" "$root/rtl/acq/mls_replica_code.sv" \
        "$root/rtl/acq/mls_replica.sv" "$here/tb_replica.sv" > "$dir/build.log" 2>&1; then
      tail -20 "$dir/build.log"
      return 1
    fi
  fi
}

# signal points dwell [options], accumulate when points <= dwell, fill otherwise
cases=(
  "pilot 1024 4092"
  "pilot 4096 4092"
  "cm 1024 4092"
  "cm 4096 4092"
  "cl 1024 4092"
  "cl 4096 4092"
  "pilot 1024 2560"
  "pilot 1024 4092 --code-len 330 --rate 0x40001234 --busy 37"
  "cm 4096 4092 --code-len 330 --rate 0x40001234"
  "cl 1024 4092 --code-len 330 --lfsr-len 97 --busy 5"
  "pilot 1024 4092 --code-len 990 --rate 0xB0000000"
  "pilot 4096 4092 --code-len 33 --rate 0xB0000000"
  "cm 1024 2560 --rate 0x7FFFFFFF --code-len 660"
  "pilot 1024 204800 --rate 0x200000"
  "pilot 4096 4092 --abort 1"
  "pilot 1024 4092 --abort 1 --grant 5 --latency 9"
  "cl 4096 4092 --abort 1"
  "cl 4096 8184 --cl-chip 123 --lfsr-len 1800"
  "cl 1024 8184 --cl-chip 1700 --lfsr-len 1800"
  "cl 4096 8184 --cl-chip 1799 --lfsr-len 1800 --abort 1 --busy 20"
  "cl 1024 4092 --cl-chip 40 --lfsr-len 97"
  "cm 1024 327360"
  "pilot 1024 261120 --rate 0x80000"
  "cl 1024 262144 --cl-chip 500 --lfsr-len 1800"
  "cm 1024 2800 --rate 0xC0000000"
  "pilot 4096 4092 --code-len 330 --rate 0xC0000000"
  "e1c 1024 8184"
  "e1c 4096 8184"
  "e1c 4096 2040 --code-len 255"
  "e1c 1024 8184 --rate 0x40001234 --busy 17"
  "e1c 1024 8184 --rate 0x3FFFE000"
  "e1c 1024 4092 --code-len 990 --rate 0xB0000000"
  "e1c 4096 4092 --code-len 33 --rate 0xC0000000"
  "e1c 1024 8184 --abort 1 --grant 5 --latency 9"
  "e1c 1024 32736 --rate 0x10000000"
)

for points in 1024 4096; do
  if ! build_sim "$points"; then
    echo "FAIL build for $points points"
    failed=$((failed + 1))
  fi
done

seed=1
for case in "${cases[@]}"; do
  set -- $case
  signal=$1
  points=$2
  dwell=$3
  shift 3
  if [ ! -x "$build/replica_$points/obj/sim" ]; then
    echo "FAIL $case: no simulator"
    failed=$((failed + 1))
    continue
  fi
  # The simulator writes coverage.dat into its working folder.
  if (cd "$build" && python3 "$here/check_replica.py" --sim "$build/replica_$points/obj/sim" \
      --work "$build/replica_$points" --signal "$signal" --points "$points" \
      --dwell "$dwell" --seed "$seed" "$@"); then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  seed=$((seed + 1))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
