#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh : eqcheck proof of a routed unit against its RTL
# =============================================================================
# Usage: tools/pnr_equiv.sh FOLDER UNIT [synthesis], with SYN_LIST,
# SYN_DEFINES, SYN_LIBS, EQUIV_BUDGET (seconds for each step), EQUIV_CORES and
# EQUIV_BOXES (the RAM macros, compared at their pins) in the environment,
# and EQUIV_MEMORY (gigabytes for each step) where it is set.
# EQUIV_STEPS can name one step, and the other is then reported as not run,
# which fails. With the third word only the synthesis step is run and needed,
# for a netlist synthesized for the proof alone: EQUIV_PARAMS then gives the
# parameters of the top and EQUIV_CUT the modules that both designs keep as
# boxes, compared at their pins like the macros.
# The proof is a chain of two steps. The RTL is proved equal to the netlist of
# synthesis from a reset of two clocks, guided by the stages of synthesis in
# FOLDER/synth/stages. That step runs in mode replace, where each power-up of
# the netlist has to act as some power-up of the RTL. Mode reset asks for
# every power-up of the RTL's unreset registers, and fails where synthesis
# ties off an unreset register whose every load is a constant (the ray
# generator's tag bits 16 and 28). A unit without a reset, such as a
# floating-point pipeline, is proved from any power-up. That netlist is then
# proved equal to the routed one register by register, since layout only
# sizes, buffers and adds clock trees.
# No answer within the budget fails.
set -u
start=$(date +%s)

folder=$(cd "$1" && pwd)
unit=$2
claim=${3:-routed}
steps=${EQUIV_STEPS:-synthesis layout}
[ "$claim" = synthesis ] && steps=synthesis
work=$folder/equiv
rm -rf "$work"
mkdir -p "$work/synthesis/in" "$work/layout/in"

options=()
for define in $SYN_DEFINES; do
  options+=(-D "$define")
done
if [ "$claim" = synthesis ]; then
  for param in ${EQUIV_PARAMS:-}; do
    options+=(-G "$param")
  done
  for module in ${EQUIV_CUT:-}; do
    options+=(--blackbox "$module")
  done
  [ -n "${EQUIV_CUT:-}" ] && options+=(--boxes-by-parameters)
fi
for library in $SYN_LIBS; do
  name=$(basename "$library" .lib)
  grep -q -w "$name" <<<"${EQUIV_BOXES:-}" && options+=(--lib "$library")
done
if ! gatesyn ref --top "$unit" -o "$work/synthesis/in/ref.v" --findings "$work/synthesis/in/findings.txt" \
  "${options[@]}" -F "$SYN_LIST" >"$work/ref.log" 2>&1; then
  echo "not run (no reference)" >"$folder/equiv.txt"
  echo "equiv $unit: FAILED (no reference), log in $work/ref.log"
  exit 1
fi
cp "$folder/synth/netlist.v" "$work/synthesis/in/net.v"
cp -r "$folder/synth/stages" "$work/synthesis/in/stages"
if [ "$claim" = routed ]; then
  cp "$folder/synth/netlist.v" "$work/layout/in/ref.v"
  cp "$folder/results/asap7/$unit/base/6_final.v" "$work/layout/in/net.v"
  cp "$work/synthesis/in/ref.v.boxes" "$work/layout/in/ref.v.boxes"
fi

# Clocks and resets that the unit has
header=$(sed -n "/^module $unit\b/,/;/p" "$work/synthesis/in/ref.v")
clocks=()
resets=()
for port in clk pclk; do
  grep -q -w "$port" <<<"$header" && clocks+=("'$port'")
done
for port in rst_n presetn; do
  grep -q -w "$port" <<<"$header" && resets+=("$port: 0")
done
# An x of the RTL (x, undriven, full_case or parallel_case in the findings)
# may take any value in the netlist, as synthesis is free to choose it.
golden_x=free
grep -q -E '^(x|undriven|full_case|parallel_case) ' "$work/synthesis/in/findings.txt" && golden_x=dont_care

libraries=$(printf "'%s', " $SYN_LIBS)

# Keys of both steps
common() {
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [${libraries%, }]"
  echo "clock: [$(IFS=,; echo "${clocks[*]}")]"
  [ "${#clocks[@]}" -gt 1 ] && echo "control_rule: off"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
  echo "threads: ${EQUIV_CORES:-4}"
  echo "budget_wall_s: ${EQUIV_BUDGET:-1800}"
  [ -n "${EQUIV_MEMORY:-}" ] && echo "budget_rss_gb: $EQUIV_MEMORY"
}

{
  common
  echo "mode: replace"
  # A pipeline without a reset is claimed from any power-up
  if [ "${#resets[@]}" -gt 0 ]; then
    echo "reset: {$(IFS=,; echo "${resets[*]}")}"
    echo "reset_cycles: 2"
  fi
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "hints: ['in/stages']"
} >"$work/synthesis/job.yaml"

{
  common
  echo "registers: paired"
} >"$work/layout/job.yaml"

# Both steps run, so that each gives its own answer
results=()
passed=0
for step in synthesis layout; do
  [ "$claim" = synthesis ] && [ "$step" = layout ] && continue
  if ! grep -q -w "$step" <<<"$steps"; then
    results+=("$step not run")
    continue
  fi
  (cd "$work/$step" && eqcheck --config job.yaml >run.log 2>&1)
  status=$?
  case $status in
    0) answer="equivalent" ;;
    1) answer="not equivalent" ;;
    2) answer="no answer" ;;
    *) answer="not run (eqcheck exit $status)" ;;
  esac
  [ "$status" -eq 0 ] && passed=$((passed + 1))
  results+=("$step $answer")
done
echo "equiv $(($(date +%s) - start))" >>"$folder/times.txt"

start_state="from reset"
[ "${#resets[@]}" -eq 0 ] && start_state="from any power-up"
if [ "$claim" = synthesis ] && [ "$passed" -eq 1 ]; then
  echo "equivalent" >"$folder/equiv.txt"
  echo "equiv $unit: netlist of synthesis equivalent to the RTL $start_state ($(($(date +%s) - start)) s)"
  exit 0
fi
if [ "$claim" = routed ] && [ "$passed" -eq 2 ]; then
  echo "equivalent" >"$folder/equiv.txt"
  echo "equiv $unit: routed netlist equivalent to the RTL from reset"
  exit 0
fi
joined=$(printf '%s, ' "${results[@]}")
echo "${joined%, }" >"$folder/equiv.txt"
echo "equiv $unit: FAILED (${joined%, }, $(($(date +%s) - start)) s), logs in $work/*/run.log"
exit 1
