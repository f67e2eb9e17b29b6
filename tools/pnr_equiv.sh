#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh : eqcheck proof of a routed unit against its RTL
# =============================================================================
# Usage: tools/pnr_equiv.sh FOLDER UNIT, with SYN_LIST, SYN_DEFINES and
# SYN_LIBS in the environment. The proof starts from a reset of two clocks.
set -u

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
  echo "equiv $unit: FAILED (no reference), log in $work/ref.log"
  exit 1
fi
cp "$folder/results/asap7/$unit/base/6_final.v" "$work/in/net.v"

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
  echo "budget_wall_s: 1200"
} >"$work/job.yaml"

cd "$work" && eqcheck --config job.yaml >run.log 2>&1
status=$?
if [ "$status" -eq 0 ]; then
  echo "equiv $unit: routed netlist equivalent to the RTL from reset"
  exit 0
fi
echo "equiv $unit: FAILED (eqcheck exit $status), log in $work/run.log"
grep -E 'Verdict|UNCHECKABLE|NOT' "$work/run.log" | head -n 5
exit 1
