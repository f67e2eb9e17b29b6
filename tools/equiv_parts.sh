#!/usr/bin/env bash
# =============================================================================
# equiv_parts.sh : eqcheck proof of a unit in parts, cut at its boxes
# =============================================================================
# Usage: tools/equiv_parts.sh UNIT, with MAKE, EQUIV_BUILD, EQUIV_PARAMS (the
# parameters of the unit) and EQUIV_CUT_<module> (the boxes of each module's
# proof) in the environment.
# The unit is proved with the modules of its EQUIV_CUT_<unit> kept as boxes.
# Every box that the reference lists in ref.v.boxes is then proved alone at
# the parameters that its instance gives it, cut again at the modules of its
# own EQUIV_CUT_<module>, until no proof is left with an unproved box. Every
# part must be equivalent, and a part that gives no answer, fails or is not
# run fails the whole proof.
set -u
start=$(date +%s)

unit=$1
build=${EQUIV_BUILD:?}
summary=$build/${unit}${EQUIV_PARAMS:+_$(tr -d '= ' <<<"$EQUIV_PARAMS")}_parts.txt
mkdir -p "$build"

# Folder of one proof, named as equiv_folder in syn/syn.mk
folder_of() {
  local name=$1 param module
  for param in $2; do
    name+="_${param/=/}"
  done
  for module in $3; do
    name+="_cut_$module"
  done
  echo "$build/$name"
}

# Parameter value of a box line (32'h00000010) as a decimal number
decimal() {
  local value=$1
  case $value in
    *\'h*) echo $((16#${value#*\'h})) ;;
    *\'d*) echo $((10#${value#*\'d})) ;;
    *\'b*) echo $((2#${value#*\'b})) ;;
    [0-9]*) echo $((10#$value)) ;;
    *) return 1 ;;
  esac
}

# Boxes of one proof as "box|module|NAME=VALUE ..." lines. A box named by its
# parameters has a comment line "// box: module #(.NAME(VALUE), ..)" and
# any other box has its module's own name and default parameters.
boxes_of() {
  local file=$1 line box module list item name value params
  declare -A named=()
  while IFS= read -r line; do
    if [[ $line =~ ^//\ ([A-Za-z0-9_]+):\ ([A-Za-z0-9_]+)\ \#\((.*)\)$ ]]; then
      box=${BASH_REMATCH[1]}
      module=${BASH_REMATCH[2]}
      list=${BASH_REMATCH[3]}
      params=""
      while [[ $list =~ ^\.([A-Za-z0-9_]+)\(([^()]+)\)(,\ ?)?(.*)$ ]]; do
        name=${BASH_REMATCH[1]}
        value=$(decimal "${BASH_REMATCH[2]}") || return 1
        params+="${params:+ }$name=$value"
        list=${BASH_REMATCH[4]}
      done
      [ -z "$list" ] || return 1
      named[$box]="$module|$params"
    elif [[ $line =~ ^module\ ([A-Za-z0-9_]+)\( ]]; then
      box=${BASH_REMATCH[1]}
      echo "$box|${named[$box]:-$box|}"
    fi
  done <"$file"
}

# Modules that the proof of a module keeps as boxes
cut_of() {
  local name=EQUIV_CUT_$1
  echo "${!name:-}"
}

queue=("$unit|${EQUIV_PARAMS:-}")
declare -A seen=()
declare -A box_item=()
rows=()
failed=0

while [ "${#queue[@]}" -gt 0 ]; do
  item=${queue[0]}
  queue=("${queue[@]:1}")
  [ -n "${seen[$item]:-}" ] && continue
  seen[$item]=1
  module=${item%%|*}
  params=${item#*|}
  cut=$(cut_of "$module")
  folder=$(folder_of "$module" "$params" "$cut")

  rm -f "$folder/equiv.txt"
  $MAKE --no-print-directory equiv-run-"$module" EQUIV_PARAMS="$params" EQUIV_CUT="$cut"
  result=$(cat "$folder/equiv.txt" 2>/dev/null || echo "not run")
  [ "$result" = equivalent ] || failed=$((failed + 1))

  # Cells, proof time and peak memory of this part
  cells=$(awk '$1 == "cells" { print $2 }' "$folder/synth/results.txt" 2>/dev/null)
  report=$folder/equiv/synthesis/report.json
  wall=$(grep -o '"wall_s":[0-9.]*' "$report" 2>/dev/null | head -n 1 | cut -d: -f2)
  memory=$(grep -o '"peak_rss_mb":[0-9]*' "$report" 2>/dev/null | head -n 1 | cut -d: -f2)
  rows+=("$(printf '%-22s %-16s %8s %6s %6s  %-16s %s' "$module" "$(tr " " "," <<<"${params:--}")" "${cells:--}" \
    "$(printf '%.0f' "${wall:-0}")" "${memory:--}" "$result" "${cut:--}")")

  # Each box of an equivalent part is proved alone
  [ "$result" = equivalent ] || continue
  if ! boxes=$(boxes_of "$folder/equiv/synthesis/in/ref.v.boxes"); then
    echo "equiv $unit: FAILED (boxes of $module not read from $folder/equiv/synthesis/in/ref.v.boxes)"
    failed=$((failed + 1))
    continue
  fi
  while IFS= read -r box; do
    [ -n "$box" ] || continue
    queue+=("${box#*|}")
    box_item[${box%%|*}]=${box#*|}
  done <<<"$boxes"
done

# The netlists of the parts as one design, each box filled by the netlist of
# its part under the box's name
stitched=${summary%.txt}.v
rm -f "$stitched"
[ "$failed" -eq 0 ] && {
  echo "// Netlists of the parts of $unit, each under the name of its box"
  cat "$(folder_of "$unit" "${EQUIV_PARAMS:-}" "$(cut_of "$unit")")/synth/netlist.v"
  for box in "${!box_item[@]}"; do
    item=${box_item[$box]}
    module=${item%%|*}
    sed -E "s/^module $module\(/module $box(/" \
      "$(folder_of "$module" "${item#*|}" "$(cut_of "$module")")/synth/netlist.v"
  done
} >"$stitched"

{
  echo "# module parameters cells proof_s peak_mb result cut"
  printf '%s\n' "${rows[@]}"
} >"$summary"
seconds=$(($(date +%s) - start))
if [ "$failed" -eq 0 ]; then
  echo "equiv $unit: ${#rows[@]} parts, each equivalent to its RTL with its boxes ($seconds s), in $summary"
  exit 0
fi
echo "equiv $unit: FAILED ($failed of ${#rows[@]} parts not equivalent, $seconds s), in $summary"
exit 1
