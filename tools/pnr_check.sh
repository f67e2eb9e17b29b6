#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : routed unit checks from the open flow's reports
# =============================================================================
# Usage: tools/pnr_check.sh FOLDER UNIT
# Fails on a routing DRC, an unrouted net or negative slack at any corner.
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
print(route.get("detailedroute__route__drc_errors", "none"),
      final.get("finish__design__instance__count__stdcell", "none"),
      final.get("finish__design__instance__area", "none"))
PYTHON
) || problems+=("no metrics")
read -r drc cells area <<<"$metrics"
[ "$drc" = "0" ] || problems+=("$drc routing DRC errors")
grep -q -E '^\[ERROR|unrouted' "$logs/5_2_route.log" && problems+=("routing errors")

summary=""
while read -r corner setup hold; do
  [ "$corner" = "#" ] && continue
  summary+="$corner setup $setup hold $hold, "
  awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }' && problems+=("negative slack at $corner")
done <"$slacks"

echo "pnr $unit: $cells cells, area $area um2, DRC errors $drc, ${summary%, } (ps)"
if [ "${#problems[@]}" -ne 0 ]; then
  joined=$(printf '%s, ' "${problems[@]}")
  echo "pnr $unit: FAILED (${joined%, })"
  exit 1
fi
