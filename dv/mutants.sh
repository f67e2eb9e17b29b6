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
folder=$root/build/mutants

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

# Reads the file list with the file's module as top
builds() {
  local copy=$1 file=$2
  slang -q -F "$copy/rtl/slv_rtl.f" --top "$(basename "$file" .sv)" >/dev/null 2>&1
}

draw() {
  local test=$1 count=$2
  shift 2
  [ -f "$table" ] || printf 'id\tfile\tline\ttest\told\tnew\n' >"$table"
  local next scratch
  next=$(wc -l <"$table")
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
run_row() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy=$folder/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git -C "$root" archive HEAD | tar -x -C "$copy"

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
    if ! builds "$copy" "$file"; then
      status="no build"
    elif make -C "$copy" --no-print-directory "test-$test" >"$copy/test.log" 2>&1; then
      status="survived"
    else
      status="caught"
    fi
  fi
  echo "$status" >"$copy/status"
}

run() {
  mkdir -p "$folder"
  local ids=("$@")
  awk -F '\t' 'NR > 1' "$table" | while IFS=$'\t' read -r id file line test old new; do
    if [ "${#ids[@]}" -eq 0 ] || [[ " ${ids[*]} " == *" $id "* ]]; then
      printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
    fi
  done | xargs -0 -n 6 -P "$(nproc)" bash -c "$(declare -f run_row replace_line builds); folder=$folder root=$root run_row \"\$@\"" _

  printf '%-4s %-34s %-22s %-10s %s\n' id line test status fault
  awk -F '\t' 'NR > 1' "$table" | while IFS=$'\t' read -r id file line test old new; do
    [ -f "$folder/$id/status" ] || continue
    printf '%-4s %-34s %-22s %-10s %s  ->  %s\n' "$id" "$file:$line" "$test" \
      "$(cat "$folder/$id/status")" "$old" "$new"
  done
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
