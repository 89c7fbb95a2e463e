#!/usr/bin/env bash
# Proves a routed unit netlist equal to its RTL with eqcheck. Only exit 0 passes.
# Usage: equiv.sh UNIT TOP SYNTH_DIR NETLIST OUT
set -euo pipefail

unit=$1
top=$2
synth=$3
netlist=$4
out=$5

for file in "$synth/ref/$top.v" "$synth/ref/$top.v.boxes" "$netlist"; do
  [ -s "$file" ] || { echo "equiv: $unit: $file is missing"; exit 1; }
done
[ -d "$synth/stages" ] || { echo "equiv: $unit: $synth/stages is missing"; exit 1; }

# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below a real working folder.
rm -rf "$out"
mkdir -p "$out/in/lib"
out=$(realpath "$out")
cp "$synth/ref/$top.v" "$out/in/ref.v"
cp "$synth/ref/$top.v.boxes" "$out/in/ref.v.boxes"
cp "$netlist" "$out/in/net.v"
cp -r "$synth/stages" "$out/in/stages"

libs=()
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  zcat "$lib_dir/asap7sc7p5t_$group.lib.gz" > "$out/in/lib/$group.lib"
  libs+=("'in/lib/$group.lib'")
done
cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/in/lib/SEQ_RVT_SS_nldm_220123.lib"
libs+=("'in/lib/SEQ_RVT_SS_nldm_220123.lib'")
# The SRAM macros are library cells in both designs and are compared at their pins.
for macro in $(grep -ohE "^\s*fake(ram|regfile)\w+" "$out/in/ref.v" "$out/in/net.v" | tr -d ' ' | sort -u); do
  cp "$lib_dir/$macro.lib" "$out/in/lib/$macro.lib"
  libs+=("'in/lib/$macro.lib'")
done

# CLOCKS
# The front-end port has its sample clock beside the core clock. Glitches on
# clocks and resets are then not looked for, because the job has two clocks.
clocks="'i_clk'"
extra=""
if grep -qw "i_fe_clk" "$out/in/ref.v"; then
  clocks="'i_clk', 'i_fe_clk'"
  extra="control_rule: off"
fi

lib_list=$(IFS=,; echo "${libs[*]}" | sed "s/,/, /g")
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: [$clocks]
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-3600}
threads: ${EQUIV_THREADS:-2}
report_json: report.json
log_file: eqcheck.log
$extra
JOB

status=0
(cd "$out" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
grep "Verdict" "$out/run.log" | tail -n 1 | sed "s/^.*Verdict/equiv: $unit: verdict/"
if [ "$status" -ne 0 ]; then
  echo "equiv: $unit: failed with exit $status, log in $out/run.log"
  exit 1
fi
echo "equiv: $unit: proved"
