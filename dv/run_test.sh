#!/usr/bin/env bash
# =============================================================================
# run_test.sh : one registered test in its own folder
# =============================================================================
# Usage: dv/run_test.sh NAME FOLDER TIMEOUT KNOWN COMMAND...
# Writes FOLDER/result as "STATUS NAME SECONDS REASON" and the processor
# seconds of the run (user and system) to FOLDER/processor. A test fails when it
# exits non-zero, runs past TIMEOUT seconds, or prints a FAIL line or no PASS
# line. KNOWN=yes marks a known failure (XFAIL, or XPASS once it passes).
set -u

name=$1
folder=$2
limit=$3
known=$4
shift 4

rm -rf "$folder"
mkdir -p "$folder"
cd "$folder" || exit 1

# The time keyword counts the processor time of every thread of the run
TIMEFORMAT='%U %S'
start=$(date +%s)
{ time timeout --kill-after=10 "$limit" "$@" >sim.log 2>&1 </dev/null; } 2>processor.raw
status=$?
seconds=$(($(date +%s) - start))
awk '{ printf "%.1f\n", $1 + $2 }' processor.raw >processor && rm -f processor.raw

reason=""
if [ "$status" -eq 124 ] || { [ "$status" -eq 137 ] && [ "$seconds" -ge "$limit" ]; }; then
  reason="timed out after ${limit} s"
elif [ "$status" -eq 137 ]; then
  reason="killed after ${seconds} s"
elif [ "$status" -ne 0 ]; then
  reason="exit status $status"
elif grep -q '^FAIL' sim.log; then
  reason="FAIL line"
elif ! grep -q '^PASS' sim.log; then
  reason="no PASS line"
fi

if [ -z "$reason" ]; then
  result=PASS
  [ "$known" = yes ] && result=XPASS
else
  result=FAIL
  [ "$known" = yes ] && result=XFAIL
fi

echo "$result $name $seconds $reason" >result
printf '%-6s %-32s %4d s  %s\n' "$result" "$name" "$seconds" "$reason"
