#!/usr/bin/env bash
# =============================================================================
# synth_summary.sh : table of synthesis results and failing units
# =============================================================================
# Usage: tools/synth_summary.sh FOLDER DESIGN..
# Fails if a design has no summary. Negative slack is listed, not failed.
set -u

folder=$1
shift
failed=0
table=$folder/summary.txt

{
  printf '%-18s %9s %12s %10s %8s  %s\n' design cells "area_um2" "est_ps" time "worst slack per clock (ps)"
  for design in "$@"; do
    if [ -s "$folder/$design/summary.txt" ]; then
      read -r name cells area estimate seconds clocks <"$folder/$design/summary.txt"
      printf '%-18s %9s %12s %10s %8s  %s\n' "$name" "$cells" "$area" "$estimate" "$seconds" "$clocks"
    else
      printf '%-18s %s\n' "$design" "FAILED, see $folder/$design/synth.log"
      failed=1
    fi
  done
} | tee "$table"

# Units of the whole block with negative slack, worst first
units=$folder/slv_top/units.txt
if [ -s "$units" ]; then
  echo
  echo "Units of slv_top with negative slack, timed with wires from the die area and with pin loads alone:"
  awk '!/^#/ && ($2 < 0 || $3 < 0) { printf "  %-40s %10s %10s ps %7d endpoints  worst at %s\n", $1, $2, $3, $4, $5 }' "$units" \
    | sort -k2 -g | tee "$folder/failing_units.txt"
  [ -s "$folder/failing_units.txt" ] || echo "  none"
  echo "Worst path of every unit: $folder/slv_top/unit_paths.txt and unit_paths_pins.txt"
fi

exit $failed
