#!/bin/bash
# Builds the jump engine unit test and runs it for a few seeds.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-/tmp/jump/tb}
source "$root/dv/cover/unit.sh" "$build" mls_lfsr_jump
seeds=${SEEDS:-"1 2 3"}
rounds=${ROUNDS:-300}
bound=$(sed -n 's/.*JUMP_LATENCY_MAX = \([0-9]*\);.*/\1/p' "$root/rtl/pkg/mls_pkg.sv")
if [ -z "$bound" ]; then
  echo "FAIL no JUMP_LATENCY_MAX in the package"
  exit 1
fi

mkdir -p "$build/obj"
if ! verilator "${cover_args[@]}" --cc --exe --build -j 2 --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
    --top-module mls_lfsr_jump \
    -CFLAGS "-O2 -std=c++17 -DJUMP_LATENCY_MAX=$bound" --Mdir "$build/obj" -o tb_jump \
    "$root/rtl/lint/waivers.vlt" "$root/rtl/pkg/mls_pkg.sv" "$root/rtl/common/mls_ram_1p.sv" \
    "$root"/rtl/macros/fakeram*.sv "$root/rtl/common/mls_lfsr_jump.sv" "$here/tb_jump.cpp" \
    > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL build"
  exit 1
fi

passed=0
failed=0
for seed in $seeds; do
  if "$build/obj/tb_jump" "$seed" "$rounds" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$build/seed$seed.log" && grep -q ' 0 failed$' "$build/seed$seed.log"; then
    passed=$((passed + 1))
  else
    echo "FAIL seed $seed"
    failed=$((failed + 1))
  fi
done

# Reset with random initial values only, so that the RAM checks see the first edges in reset
for seed in $(seq 1 ${RESET_SEEDS:-64}); do
  if ! "$build/obj/tb_jump" "$seed" 0 +verilator+rand+reset+2 +verilator+seed+"$seed" > "$build/reset$seed.log" 2>&1 \
      || ! grep -q ' 0 failed$' "$build/reset$seed.log"; then
    grep -m 3 'Error' "$build/reset$seed.log"
    echo "FAIL reset seed $seed"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
