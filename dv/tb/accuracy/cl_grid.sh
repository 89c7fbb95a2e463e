#!/bin/bash
# Runs the CL grid study on the reference model at the given C/N0 (56 dB-Hz by default).
set -eu
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${TEST_BUILD:-${BUILD_DIR:-${TMPDIR:-/tmp}/mls_cl_grid}}
cn0=${1:-56}
model="$root/dv/model"
mkdir -p "$build"

python3 - "$root/dv/tests/cases/acq_cl.json" "$build/acq_cl_$cn0.json" "$cn0" <<'PY'
import json
import sys
case = json.load(open(sys.argv[1]))
case["cn0_dbhz"] = float(sys.argv[3])
json.dump(case, open(sys.argv[2], "w"))
PY
python3 "$root/dv/scripts/scenario.py" "$build/acq_cl_$cn0.json" "$build/acq_cl_$cn0" --seed 1

# shellcheck disable=SC2046
g++ -std=c++17 -O2 -I"$model" -o "$build/cl_grid" "$here/cl_grid.cpp" \
  $(ls "$model"/model_*.cpp | grep -v model_test.cpp) "$model/scenario_io.cpp"
"$build/cl_grid" "$build/acq_cl_$cn0"
