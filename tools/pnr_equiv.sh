#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh : eqcheck proof of a routed unit against its RTL
# =============================================================================
# Usage: tools/pnr_equiv.sh FOLDER UNIT, with SYN_LIST, SYN_DEFINES, SYN_LIBS,
# EQUIV_BUDGET (seconds) and EQUIV_CORES in the environment. The proof starts
# from a reset of two clocks and is guided by the stages of the unit's
# synthesis in FOLDER/synth/stages. No answer within the budget fails.
set -u
start=$(date +%s)

folder=$(cd "$1" && pwd)
unit=$2
work=$folder/equiv
rm -rf "$work"
mkdir -p "$work/in"

defines=()
for define in $SYN_DEFINES; do
  defines+=(-D "$define")
done
if ! gatesyn ref --top "$unit" -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
  "${defines[@]}" -F "$SYN_LIST" >"$work/ref.log" 2>&1; then
  echo "not run (no reference)" >"$folder/equiv.txt"
  echo "equiv $unit: FAILED (no reference), log in $work/ref.log"
  exit 1
fi
cp "$folder/results/asap7/$unit/base/6_final.v" "$work/in/net.v"
hints=()
if [ -d "$folder/synth/stages" ]; then
  cp -r "$folder/synth/stages" "$work/in/stages"
  hints+=("'in/stages'")
fi

# Clocks and resets that the unit has
header=$(sed -n "/^module $unit\b/,/;/p" "$work/in/ref.v")
clocks=()
resets=()
for port in clk pclk; do
  grep -q -w "$port" <<<"$header" && clocks+=("'$port'")
done
for port in rst_n presetn; do
  grep -q -w "$port" <<<"$header" && resets+=("$port: 0")
done
libraries=$(printf "'%s', " $SYN_LIBS)

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [${libraries%, }]"
  echo "mode: reset"
  echo "reset: {$(IFS=,; echo "${resets[*]}")}"
  echo "reset_cycles: 2"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [$(IFS=,; echo "${clocks[*]}")]"
  [ "${#clocks[@]}" -gt 1 ] && echo "control_rule: off"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
  [ "${#hints[@]}" -gt 0 ] && echo "hints: [${hints[*]}]"
  echo "threads: ${EQUIV_CORES:-4}"
  echo "budget_wall_s: ${EQUIV_BUDGET:-1800}"
} >"$work/job.yaml"

cd "$work" && eqcheck --config job.yaml >run.log 2>&1
status=$?
echo "equiv $(($(date +%s) - start))" >>"$folder/times.txt"
case $status in
  0) result="equivalent" ;;
  1) result="not equivalent" ;;
  2) result="no answer" ;;
  *) result="not run (eqcheck exit $status)" ;;
esac
echo "$result" >"$folder/equiv.txt"
if [ "$status" -eq 0 ]; then
  echo "equiv $unit: routed netlist equivalent to the RTL from reset"
  exit 0
fi
echo "equiv $unit: FAILED ($result), log in $work/run.log"
grep -E 'Verdict|UNCHECKABLE|NOT' "$work/run.log" | head -n 5
exit 1
