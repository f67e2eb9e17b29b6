#!/usr/bin/env bash
# =============================================================================
# mutants.sh : one-line RTL faults, drawn once and run against their tests
# =============================================================================
# Usage: dv/mutants.sh draw TEST COUNT FILE...   add COUNT rows to the table
#        dv/mutants.sh run [ID...]               run the rows, print the results
# The table dv/mutants.tsv holds one fault a row: id, file, line, test, old
# text and new text (both without indentation). Rows are only ever added.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants.tsv
known=$root/dv/mutants_known.tsv
folder=$root/build/mutants
jobs=${NPROC:-$(nproc)}
EQUIVALENCE_TIMEOUT=${EQUIVALENCE_TIMEOUT:-900}

# -----------------------------------------------------------------------------
# Fault operators, in the sed syntax of one substitution each
# -----------------------------------------------------------------------------
operators=(
  's/ == / != /'
  's/ != / == /'
  's/ \&\& / || /'
  's/ || / \&\& /'
  's/ < / <= /'
  's/ > / >= /'
  's/ + / - /'
  's/ - / + /'
  's/ \& / | /'
  's/ | / \& /'
  "s/1'b0/1'b1/"
  "s/1'b1/1'b0/"
  's/!\([a-z_(]\)/\1/'
  's/~\([a-z_(]\)/\1/'
  "s/ <= [^;]*;/ <= '0;/"
  "s/ = [^;]*;/ = '0;/"
)

# Lines that some operator changes, less comments, declarations and ports
eligible() {
  local file=$1 op
  for op in "${operators[@]}"; do
    sed -e "$op" "$file" | paste -d '\n' "$file" - |
      awk 'NR % 2 == 1 { line = $0; next } $0 != line { print NR / 2 }'
  done | sort -n -u | while read -r number; do
    sed -n "${number}p" "$file" |
      grep -v -E '^\s*(//|module|import|input|output|logic|parameter|localparam|typedef|\.)' |
      sed -e "s|^|$file:$number:|"
  done
}

# Writes FILE with line LINE replaced by TEXT, keeping its indentation
replace_line() {
  local source=$1 line=$2 text=$3 target=$4
  local indent
  indent=$(sed -n "${line}p" "$source" | sed -e 's/[^ ].*//')
  awk -v n="$line" -v text="$indent$text" 'NR == n { print text; next } { print }' \
    "$source" >"$target.new"
  mv "$target.new" "$target"
}

# The file's module elaborates with the design, and the test's own sources
# elaborate wherever they did before the fault
builds() {
  local copy=$1 file=$2 test=${3:-}
  slang -q -F "$copy/rtl/slv_rtl.f" --top "$(basename "$file" .sv)" >/dev/null 2>&1 || return 1
  [ -n "$test" ] || return 0
  test_elaborates "$root" "$test" || return 0
  test_elaborates "$copy" "$test"
}

test_elaborates() {
  local tree=$1 test=$2
  local top sources parameters
  top=$(awk -v name="$test" '$1 == name { print $2 }' "$tree/dv/tests.list")
  [ -n "$top" ] || return 1
  mapfile -t sources < <(awk -v name="$test" '$1 == name { print $3 }' "$tree/dv/tests.list" |
    tr ',' '\n' | grep -v '\.c$' | sed -e "s|^\(.*\.f\)$|-F\n$tree/\1|; t; s|^|$tree/|")
  mapfile -t parameters < <(awk -v name="$test" \
    '$1 == name { for (i = 6; i <= NF; i++) if ($i !~ /^\+/) print "-G" $i }' "$tree/dv/tests.list")
  slang -q --timescale 1ns/1ps "${sources[@]}" --top "$top" "${parameters[@]}" >/dev/null 2>&1
}

# Next free row number
next_id() {
  awk -F '\t' '$1 ~ /^[0-9]+$/ && $1 > last { last = $1 } END { print last + 1 }' "$table"
}

# Rows of the table, without comments and the heading
rows() {
  awk -F '\t' '!/^#/ && $1 ~ /^[0-9]+$/' "$table"
}

draw() {
  local test=$1 count=$2
  shift 2
  local next scratch
  next=$(next_id)
  scratch=$(mktemp -d)
  cp -r "$root/rtl" "$scratch/"

  local file line text
  while IFS=: read -r file line text; do
    local old new op
    old=$(sed -e 's/^\s*//' <<<"$text")
    new=""
    while read -r op; do
      new=$(sed -e "$op" <<<"$old")
      # A fault must change the line, not zero a zero, and still build
      if [ "$new" != "$old" ] && ! { [[ $op == *"'0;/" ]] && grep -q -E "= ('0|[0-9]*'[bdh]0+|0);" <<<"$old"; }; then
        replace_line "$root/$file" "$line" "$new" "$scratch/$file"
        builds "$scratch" "$file" && break
        cp "$root/$file" "$scratch/$file"
      fi
      new=""
    done < <(printf '%s\n' "${operators[@]}" | shuf)
    cp "$root/$file" "$scratch/$file"
    [ -n "$new" ] || continue
    printf '%d\t%s\t%d\t%s\t%s\t%s\n' "$next" "$file" "$line" "$test" "$old" "$new" >>"$table"
    next=$((next + 1))
  done < <(for file in "$@"; do eligible "$file"; done | shuf -n "$count")
  rm -rf "$scratch"
}

# -----------------------------------------------------------------------------
# One row in its own copy of the repository
# -----------------------------------------------------------------------------
# The status is one of: caught, survived, equivalent, not equivalent, no build,
# timed out, line gone. Only a test that ran to its own verdict can catch.
run_row() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy=$folder/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git -C "$root" archive HEAD | tar -x -C "$copy"
  local start=$SECONDS

  # A line that has moved is found again by its text, if that text is unique
  local status matches
  if [ "$(sed -n "${line}p" "$copy/$file" | sed -e 's/^\s*//')" != "$old" ]; then
    matches=$(sed -e 's/^\s*//' "$copy/$file" | grep -n -x -F -- "$old" | cut -d: -f1)
    [ "$(wc -w <<<"$matches")" -eq 1 ] && line=$matches
  fi
  if [ "$(sed -n "${line}p" "$copy/$file" | sed -e 's/^\s*//')" != "$old" ]; then
    status="line gone"
  else
    replace_line "$copy/$file" "$line" "$new" "$copy/$file"
    if ! builds "$copy" "$file" "$test"; then
      status="no build"
    else
      make -C "$copy" --no-print-directory "test-$test" >"$copy/test.log" 2>&1
      local result reason
      result=$(cat "$copy/build/test/$test/result" 2>/dev/null)
      reason=$(cut -d' ' -f4- <<<"$result")
      case $result in
        PASS*) status="survived" ;;
        FAIL*"timed out"*) status="timed out" ;;
        FAIL*) status="caught" ;;
        *) status="no result" ;;
      esac
      # A row whose fault a later test was written for runs that test too
      if [ "$status" = survived ] && [ "$(known_verdict "$id")" = test ]; then
        local other
        other=$(awk -F '\t' -v id="$id" '$1 == id { print $4 }' "$known")
        make -C "$copy" --no-print-directory "test-$other" >>"$copy/test.log" 2>&1
        case $(cat "$copy/build/test/$other/result" 2>/dev/null) in
          PASS*) ;;
          FAIL*"timed out"*) status="timed out" ;;
          FAIL*) status="caught" ;;
          *) status="no result" ;;
        esac
      fi
      if [ "$status" = survived ] && [ "$(known_verdict "$id")" = equivalent ]; then
        prove_equivalent "$copy" "$file" "$id" && status="equivalent" || status="not equivalent"
      fi
    fi
  fi
  echo "$status" >"$copy/status"
  echo "$line" >"$copy/line"
  echo "$((SECONDS - start))" >"$copy/seconds"
}

# Verdict of a row in the companion list, if it has one
known_verdict() {
  awk -F '\t' -v id="$1" '$1 == id { print $2 }' "$known"
}

# Sequential equivalence of the faulty unit with the original, at the
# parameters of the row's test, by SymbiYosys through eqy. The sat strategy is
# not used, because its problem has no model for a partition that holds a
# register, so it passes any fault there.
prove_equivalent() {
  local copy=$1 file=$2 id=$3
  local top parameters sources
  top=$(basename "$file" .sv)
  parameters=$(awk -F '\t' -v id="$id" '$1 == id { print $4 }' "$known")
  sources=$(sed -e 's|^|rtl/|' "$root/rtl/slv_rtl.f" | tr '\n' ' ')
  local design
  {
    for design in gold gate; do
      local tree=$root
      [ "$design" = gate ] && tree=$copy
      echo "[$design]"
      echo "read_slang $(sed -e "s|rtl/|$tree/rtl/|g" <<<"$sources") --top $top $parameters"
      echo "prep -top $top"
      echo
    done
    echo "[strategy sby]"
    echo "use sby"
    echo "depth 5"
    echo "engine smtbmc bitwuzla"
  } >"$copy/equivalence.eqy"
  (cd "$copy" && TMPDIR=/tmp timeout "$EQUIVALENCE_TIMEOUT" eqy -f equivalence.eqy >equivalence.log 2>&1) &&
    grep -q 'DONE (PASS' "$copy/equivalence.log"
}

run() {
  mkdir -p "$folder"
  local ids=("$@")
  rows | while IFS=$'\t' read -r id file line test old new; do
    if [ "${#ids[@]}" -eq 0 ] || [[ " ${ids[*]} " == *" $id "* ]]; then
      printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
    fi
  done | xargs -0 -n 6 -P "$jobs" bash -c "$(declare -f run_row replace_line builds test_elaborates known_verdict prove_equivalent); folder=$folder root=$root known=$known EQUIVALENCE_TIMEOUT=$EQUIVALENCE_TIMEOUT run_row \"\$@\"" _

  # Every row must be caught or proved equivalent, unless the companion list
  # names it a known survivor or waives it
  local failed=0 counted=0 status verdict summary
  printf '%-4s %-36s %-22s %-14s %5s  %s\n' id line test status time fault
  while IFS=$'\t' read -r id file line test old new; do
    if [ "${#ids[@]}" -ne 0 ] && [[ " ${ids[*]} " != *" $id "* ]]; then
      continue
    fi
    counted=$((counted + 1))
    status=$(cat "$folder/$id/status" 2>/dev/null || echo "no result")
    verdict=$(known_verdict "$id")
    summary=$status
    case $status in
      caught | equivalent) ;;
      survived)
        case $verdict in
          survives) summary="survived, known" ;;
          waived) summary="survived, waived" ;;
          *) failed=$((failed + 1)) ;;
        esac
        ;;
      *) failed=$((failed + 1)) ;;
    esac
    printf '%-4s %-36s %-22s %-14s %4ss  %s  ->  %s\n' "$id" \
      "$file:$(cat "$folder/$id/line" 2>/dev/null || echo "$line")" "$test" "$summary" \
      "$(cat "$folder/$id/seconds" 2>/dev/null || echo '?')" "$old" "$new"
    [ "$summary" = "line gone" ] && echo "error: row $id: no line of $file holds its old text, or more than one does"
  done < <(rows)
  echo "mutants: $((counted - failed)) of $counted rows caught, proved equivalent, known or waived"
  [ "$failed" -eq 0 ]
}

case ${1:-} in
  draw)
    shift
    draw "$@"
    ;;
  run)
    shift
    run "$@"
    ;;
  *)
    echo "usage: $0 draw TEST COUNT FILE... | run [ID...]" >&2
    exit 2
    ;;
esac
