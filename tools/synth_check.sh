#!/usr/bin/env bash
# Checks the results of one synthesis run and prints its figures.
set -euo pipefail

out=$1
status=0

# REPORT SECTIONS
for file in mls_gnss.v synth.log results.rpt cells.rpt memories.rpt paths.rpt endpoints.rpt estimate.rpt design_rules.rpt crossing.rpt summary.rpt; do
  if [ ! -s "$out/$file" ]; then
    echo "synth check: $file is missing or empty"
    status=1
  fi
done
grep -q "^Endpoint .*slack" "$out/paths.rpt" 2>/dev/null || { echo "synth check: paths.rpt holds no timed path"; status=1; }
grep -q "\[FLOW-040\]" "$out/synth.log" 2>/dev/null || { echo "synth check: the log has no layout estimate (FLOW-040)"; status=1; }
[ "$status" -eq 0 ] || exit 1

# FIGURES
cells=$(awk '/^cells / { print $2 }' "$out/results.rpt")
registers=$(awk '/^registers / { print $2 }' "$out/results.rpt")
area=$(awk '/^area / { print $2 }' "$out/results.rpt")
wns=$(awk '/^worst slack / { print $3 }' "$out/results.rpt")
tns=$(awk '/^total negative slack / { print $4 }' "$out/results.rpt")
macros=$(awk '$3 ~ /^(fakeram|fakeregfile)/ { sum += $1 } END { print sum + 0 }' "$out/cells.rpt")
estimate=$(grep -o "\[FLOW-040\].*" "$out/synth.log" | head -n 1)
estimate_slack=$(echo "$estimate" | sed -nE 's/.* is met with ([0-9.]+) ps to spare.*/\1/p; s/.* is missed by ([0-9.]+) ps.*/-\1/p')

echo "cells      $cells"
echo "registers  $registers"
echo "macros     $macros"
echo "area       $area um2"
echo "WNS        $estimate_slack ps (layout estimate, buffered)"
echo "WNS        $wns ps (netlist before repair)"
echo "TNS        $tns ps (netlist before repair)"

for value in "$cells" "$registers" "$macros" "$wns" "$tns" "$estimate_slack"; do
  [ -n "$value" ] || { echo "synth check: a figure is missing from the reports"; exit 1; }
done

# CROSSINGS
# Every band must list the write pointer and the storage read, and each line
# must hold the slack of a bounded path that is not negative.
for band in l1 l2; do
  for group in write_pointer storage_read; do
    worst=$(awk -v band="$band" -v group="$group" '
      $1 == band && $2 == group {
        found = 1
        if (NF != 4 || $4 !~ /^-?[0-9]+(\.[0-9]+)?$/) { bad = 1; next }
        if (worst == "" || $4 + 0 < worst + 0) { worst = $4 }
      }
      END { if (!found || bad) { print "none" } else { print worst } }' "$out/crossing.rpt")
    echo "crossing   $band $group $worst ps"
    if [ "$worst" = "none" ]; then
      echo "synth check: no bounded $group path of $band in crossing.rpt"
      status=1
    elif awk -v slack="$worst" 'BEGIN { exit !(slack < 0) }'; then
      echo "synth check: $group slack of $band is negative"
      status=1
    fi
  done
done
while read -r line; do
  case "$line" in
    "l1 write_pointer "* | "l1 storage_read "* | "l2 write_pointer "* | "l2 storage_read "*) ;;
    *) echo "synth check: unparsed line in crossing.rpt: $line"; status=1 ;;
  esac
done < "$out/crossing.rpt"
[ "$status" -eq 0 ] || exit 1

# SETUP SLACK
# The netlist leaves wide nets, macro address pins among them, for the router to
# buffer, so its own slack is shown but not judged. The layout estimate counts
# those buffers and is the figure that must not be negative.
if awk -v slack="$estimate_slack" 'BEGIN { exit !(slack < 0) }'; then
  echo "synth check: worst setup slack is negative"
  exit 1
fi
echo "synth check: passed"
