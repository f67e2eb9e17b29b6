#!/usr/bin/env bash
# =============================================================================
# pnr_summary.sh : table of routed units, proofs and run times
# =============================================================================
# Usage: tools/pnr_summary.sh FOLDER UNIT..
# Fails if a unit did not route clean with its timing met or was not proved.
set -u

folder=$1
shift
failed=0
table=$folder/summary.txt

printf '%-16s %-9s %-9s %-8s %s\n' unit "synth_s" "layout_s" "equiv_s" "layout and proof" >"$table"
for unit in "$@"; do
  run=$folder/$unit
  synth=$(awk '{ sub(/s$/, "", $5); print $5 }' "$run/synth/summary.txt" 2>/dev/null)
  layout=$(awk '$1 == "layout" { value = $2 } END { print value }' "$run/times.txt" 2>/dev/null)
  equiv=$(awk '$1 == "equiv" { value = $2 } END { print value }' "$run/times.txt" 2>/dev/null)
  result=$(head -n 1 "$run/layout.txt" 2>/dev/null)
  verdict=$(cat "$run/equiv.txt" 2>/dev/null)
  printf '%-16s %-9s %-9s %-8s %s, equivalence %s\n' "$unit" "${synth:--}" "${layout:--}" "${equiv:--}" \
    "${result:-no layout}" "${verdict:-not run}" >>"$table"
  if [ -z "$result" ] || grep -q FAILED "$run/layout.txt" || [ "$verdict" != "equivalent" ]; then
    failed=1
  fi
done

cat "$table"
exit $failed
