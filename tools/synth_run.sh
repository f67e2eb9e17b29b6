#!/usr/bin/env bash
# =============================================================================
# synth_run.sh : one gatesyn run with checks on its log and reports
# =============================================================================
# Usage: tools/synth_run.sh FOLDER TOP, with the SYN_* variables of synth.tcl
# in the environment. Writes FOLDER/summary.txt and fails on an error, an SDC
# line that did not run, or a missing report.
set -u

folder=$1
top=$2
log=$folder/synth.log

start=$(date +%s)
gatesyn --run-record "$folder/run.json" tools/synth.tcl >"$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

problems=()
[ "$status" -eq 0 ] || problems+=("exit status $status")
grep -q '^ERROR: ' "$log" && problems+=("errors in the log")
grep -q 'SDC-00[0-9]' "$log" && problems+=("constraints not read")
for report in netlist.v results.txt cells.txt area.txt clocks.txt units.txt endpoints.txt endpoints_pins.txt unit_paths.txt unit_paths_pins.txt; do
  [ -s "$folder/$report" ] || problems+=("no $report")
done
result=$(grep -m1 '^Note: \[FLOW-040\]' "$log")
[ -n "$result" ] || problems+=("no result note")

# Cells, area and the slack of the layout estimate
cells=$(awk '$1 == "cells" { print $2 }' "$folder/results.txt" 2>/dev/null)
area=$(awk '$1 == "area" { print $2 }' "$folder/results.txt" 2>/dev/null)
estimate=$(sed -n -E 's/.* (met with|missed by) (-?[0-9.]+) ps.*/\1 \2/p' <<<"$result" \
  | awk '{ print ($1 == "met") ? $3 : -$3 }')
[ -n "$cells" ] && [ -n "$area" ] && [ -n "$estimate" ] || problems+=("figures not found")

# Worst slack of each clock with ideal clocks
clocks=$(awk '!/^#/ { printf "%s=%.0f ", $1, $3 }' "$folder/clocks.txt" 2>/dev/null)

if [ "${#problems[@]}" -eq 0 ]; then
  echo "$top ${cells} ${area} ${estimate} ${seconds}s ${clocks}" >"$folder/summary.txt"
  echo "synth $top: ${cells} cells, area ${area} um2, estimated slack ${estimate} ps, ${clocks}(${seconds} s)"
  exit 0
fi
joined=$(printf '%s, ' "${problems[@]}")
echo "synth $top: FAILED (${joined%, }), log in $log"
grep -E '^(ERROR|Warning): ' "$log" | head -n 20
exit 1
