#!/usr/bin/env bash
# =============================================================================
# elab.sh : structural rule check of one build by the synthesis reader
# =============================================================================
# Usage: tools/elab.sh FOLDER FILE_LIST TOP [NAME=VALUE ...]
# Fails on a refusal, a warning, a line it cannot read or a missing report.
set -u

folder=$1
list=$2
top=$3
shift 3

params=()
for param in "$@"; do
  params+=(-G "$param")
done

rm -rf "$folder"
mkdir -p "$folder/lists"
log=$folder/elab.log

gatesyn lint --top "$top" --rules chip --no-latches --lists "$folder/lists/" \
  "${params[@]}" -F "$list" >"$log" 2>&1
status=$?

problems=()
[ "$status" -eq 0 ] || problems+=("exit status $status")

# Every line is the banner, a note, or a warning or error with its code
unread=$(grep -c -v -E '^(generated-by: |(Note|Warning|ERROR): \[[A-Z]+-[0-9]+(/[0-9.]+)?\] )' "$log")
[ "$unread" -eq 0 ] || problems+=("$unread lines not understood")
grep -q -E '^(Warning|ERROR): ' "$log" && problems+=("warnings or errors")

# The run must end with its report, and the latch list must be empty
grep -q -E '^Note: \[BASE-009\] .*latch\.txt=' "$log" || problems+=("no report")
if [ ! -f "$folder/lists/latch.txt" ]; then
  problems+=("no latch list")
elif [ -s "$folder/lists/latch.txt" ]; then
  problems+=("latches listed")
fi

if [ "${#problems[@]}" -eq 0 ]; then
  echo "elab $top $*: clean"
  exit 0
fi
joined=$(printf '%s, ' "${problems[@]}")
echo "elab $top $*: FAILED (${joined%, }), log in $log"
grep -v -E '^(generated-by: |Note: )' "$log" | head -n 40
exit 1
