#!/usr/bin/env bash
# =============================================================================
# report_tests.sh : totals of a test run
# =============================================================================
# Usage: [SUMMARY=FILE] dv/report_tests.sh FOLDER NAME...
# The closing line is also kept in FOLDER/summary, or in FOLDER/FILE. The
# line before it sums the processor time that the tests' runs left in
# FOLDER/NAME/processor.
# Known failures are listed apart and do not count as failed. Exits non-zero
# when any other test failed or left no result.
set -u

folder=$1
summary=$folder/${SUMMARY:-summary}
shift

passed=0
failed=0
known=()
for name in "$@"; do
  result=FAIL
  [ -f "$folder/$name/result" ] && read -r result _ <"$folder/$name/result"
  case $result in
    PASS) passed=$((passed + 1)) ;;
    XPASS)
      passed=$((passed + 1))
      echo "note: $name passes but is listed as a known failure"
      ;;
    XFAIL) known+=("$name") ;;
    *)
      failed=$((failed + 1))
      echo "failed: $name (log in $folder/$name/sim.log)"
      ;;
  esac
done

[ "${#known[@]}" -eq 0 ] || echo "known failures: ${known[*]}"
for name in "$@"; do
  cat "$folder/$name/processor" 2>/dev/null || echo "none $name"
done | awk '$1 == "none" { missing++; next }
  { sum += $1; if ($1 > most) most = $1 }
  END { printf "processor time %.0f s in all, longest test %.0f s", sum, most
        if (missing) printf ", %d tests without a figure", missing
        printf "\n" }'
echo "$passed passed, $failed failed" | tee "$summary"
[ "$failed" -eq 0 ]
