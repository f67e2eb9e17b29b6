#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : routed unit checks from the open flow's reports
# =============================================================================
# Usage: tools/pnr_check.sh FOLDER UNIT
# Fails on a routing DRC, an unrouted net or negative slack at any corner, and
# on any figure that cannot be read. Writes FOLDER/layout.txt. Cells are the
# standard cells but taps and fill, area that of cells and macros.
set -u

folder=$1
unit=$2
reports=$folder/reports/asap7/$unit/base
logs=$folder/logs/asap7/$unit/base
problems=()

slacks=$reports/slack_by_corner.txt
[ -s "$slacks" ] || problems+=("no slack report")
metrics=$(python3 - "$logs" <<'PYTHON'
import json, sys
route = json.load(open(sys.argv[1] + "/5_2_route.json"))
final = json.load(open(sys.argv[1] + "/6_report.json"))
print(route["detailedroute__route__drc_errors"],
      final["finish__design__instance__count__stdcell"]
      - final.get("finish__design__instance__count__class:tap_cell", 0),
      final["finish__design__instance__count__macros"],
      final["finish__design__instance__area"])
PYTHON
) || problems+=("no route or final metrics")
read -r drc cells macros area <<<"${metrics:-none none none none}"
[ "$drc" = "0" ] || problems+=("$drc routing DRC errors")
unrouted=$(awk '$1 == "unrouted" { print $2 }' "$slacks" 2>/dev/null)
[ "${unrouted:-none}" = "0" ] || problems+=("${unrouted:-unknown number of} unrouted nets")
grep -q -E '^\[ERROR' "$logs/5_2_route.log" 2>/dev/null && problems+=("routing errors")

summary=""
corners=0
while read -r corner setup hold; do
  case $corner in
    WC | BC) ;;
    *) continue ;;
  esac
  corners=$((corners + 1))
  summary+="$corner setup $setup hold $hold, "
  if ! awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s ~ /^-?[0-9.]+$/ && h ~ /^-?[0-9.]+$/) }'; then
    problems+=("slack at $corner not read")
  elif awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }'; then
    problems+=("negative slack at $corner")
  fi
done < <(cat "$slacks" 2>/dev/null)
[ "$corners" -eq 2 ] || problems+=("$corners corners timed, not 2")

line="$cells cells, $macros macros, area $area um2, DRC errors $drc, unrouted nets ${unrouted:-none}, ${summary%, } (ps)"
echo "pnr $unit: $line"
echo "$line" >"$folder/layout.txt"
if [ "${#problems[@]}" -ne 0 ]; then
  joined=$(printf '%s, ' "${problems[@]}")
  echo "pnr $unit: FAILED (${joined%, })"
  echo "FAILED (${joined%, })" >>"$folder/layout.txt"
  exit 1
fi
