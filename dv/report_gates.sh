#!/usr/bin/env bash
# =============================================================================
# report_gates.sh : record of a gate-level run
# =============================================================================
# Usage: dv/report_gates.sh FOLDER
# Prints the netlist and the figures that each gate-level test checked, and
# exits non-zero when the netlist, a result or a figure line is missing or a
# test did not pass. A time-out is a failed result with its reason.
set -u

folder=$1
problems=()

# Netlist
synth=$folder/synth
if [ -s "$synth/netlist.v" ]; then
  revision=$(cat "$synth/revision" 2>/dev/null)
  cells=$(awk '$1 == "cells" { print $2 }' "$synth/results.txt" 2>/dev/null)
  seconds=$(awk '{ print $5 }' "$synth/summary.txt" 2>/dev/null)
  echo "netlist   $synth/netlist.v"
  echo "revision  ${revision:-not recorded}"
  echo "cells     ${cells:-not found}, synthesized in ${seconds:+${seconds%s} s}"
  [ -n "$cells" ] || problems+=("no cell count in $synth/results.txt")
else
  problems+=("no netlist in $synth")
fi

# One test: its result line, then the figure lines it must print
check_test() {
  local name=$1 pattern=$2 count=$3
  local log=$folder/$name/sim.log
  local result found
  if [ ! -s "$folder/$name/result" ]; then
    problems+=("$name left no result")
    return
  fi
  read -r result _ <"$folder/$name/result"
  echo "result    $(cat "$folder/$name/result")"
  [ "$result" = PASS ] || problems+=("$name: $(cut -d' ' -f4- "$folder/$name/result")")
  found=$(grep -c -E "$pattern" "$log" 2>/dev/null)
  grep -E "$pattern" "$log" 2>/dev/null | sed 's/^/          /'
  [ "${found:-0}" -eq "$count" ] || problems+=("$name printed ${found:-0} of $count figure lines")
}

# Twelve control outputs, each known in reset and after it
check_test gates_reset_from_x \
  '^FIGURE [a-z_]+ +[01xz] in reset, [01xz] at the end, unknown for [0-9]+ cycles$' 12

# Pixels against the reference model, and the output underflow
check_test gates_world_panels \
  '^FIGURE (pixels checked [0-9]+, within 1 LSB|underflow cycles left)' 2

if [ "${#problems[@]}" -eq 0 ]; then
  echo "gates: netlist, results and figures present, every test passed"
  exit 0
fi
for problem in "${problems[@]}"; do
  echo "gates: $problem"
done
exit 1
