#!/usr/bin/env bash
# Draw mutant lines for the units named on the command line (each needs a test in units.tsv
# and has no rows yet).
# Rows are only ever added; the table is committed before any run.
set -euo pipefail
cd "$(dirname "$0")/../.."
requested=" $* "
table=dv/mutants/mutants.tsv
[ -f "$table" ] || printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
next_id=$(awk -F'\t' 'NR > 1 && $1 + 0 > max {max = $1 + 0} END {print max + 1}' "$table")

# Fixed operator list: kind, sed pattern, sed replacement (GNU basic regular expressions)
operators=(
  'control@==@!='
  'control@!=@=='
  'control@&&@||'
  'control@||@\&\&'
  'control@if (!@if ('
  'control@if (\([a-z_]\)@if (!\1'
  'control@ >= @ > '
  'control@ < @ <= '
  'data@+ 1@- 1'
  'data@ + @ - '
  "data@1'b1@1'b0"
  "data@1'b0@1'b1"
  'data@ & @ | '
  'data@ | @ \& '
  'data@ ^ @ \& '
  'data@~@'
)

seed_source() { yes "$1" 2>/dev/null; }

candidates() {
  # file:line:text of logic lines before the assertion section, without comments or declarations
  local kind=$1; shift
  for file in "$@"; do
    awk -v kind="$kind" -v file="$file" '
      /^`ifndef SYNTHESIS/ || /^[[:space:]]*\/\/ *[Aa]ssertions[[:space:]]*$/ {stop = 1}
      stop {next}
      /^[[:space:]]*\/\// || /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|function|end)/ {next}
      {
        control = ($0 ~ /if \(|case \(| \? |==|!=|&&|\|\|/)
        if ((kind == "control" && control) || (kind == "data" && !control && $0 ~ /(<=|=) /))
          print file ":" NR ":" $0
      }' "$file"
  done
}

# Print "pattern@replacement@new text" for one applicable operator, chosen by shuf
pick_operator() {
  local kind=$1 text=$2 seed=$3 entry class pattern replacement new
  for entry in "${operators[@]}"; do
    IFS='@' read -r class pattern replacement <<< "$entry"
    [ "$class" = "$kind" ] || continue
    new=$(printf '%s\n' "$text" | sed "s#$pattern#$replacement#")
    [ "$new" = "$text" ] || printf '%s\n' "$new"
  done | shuf -n 1 --random-source=<(seed_source "$seed")
}

while IFS=$'\t' read -r unit rows test files; do
  case "$unit" in '#'*|'') continue ;; esac
  case "$requested" in *" $unit "*) ;; *) continue ;; esac
  [ "$test" != "-" ] || { echo "$unit: no test named in units.tsv" >&2; exit 1; }
  if awk -F'\t' -v unit="$unit" '$2 == unit {found = 1} END {exit !found}' "$table"; then continue; fi
  # shellcheck disable=SC2086
  set -- $files
  [ -e "$1" ] || { echo "$unit: no RTL yet" >&2; continue; }
  control_rows=${rows%+*}
  data_rows=${rows#*+}
  for kind in control data; do
    count=$control_rows
    [ "$kind" = data ] && count=$data_rows
    [ "$count" -gt 0 ] || continue
    candidates "$kind" "$@" | shuf --random-source=<(seed_source "$unit$kind") | while IFS= read -r row; do
      [ "$count" -gt 0 ] || break
      file=${row%%:*}; rest=${row#*:}; line=${rest%%:*}; text=${rest#*:}
      new=$(pick_operator "$kind" "$text" "$unit$line")
      [ -n "$new" ] || continue
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" "$text" "$new" "$test" >> "$table"
      next_id=$((next_id + 1))
      count=$((count - 1))
    done
    next_id=$(awk -F'\t' 'NR > 1 && $1 + 0 > max {max = $1 + 0} END {print max + 1}' "$table")
  done
done < dv/mutants/units.tsv

