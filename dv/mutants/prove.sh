#!/usr/bin/env bash
# Prove the surviving mutants listed in equivalent.tsv equal to the original RTL with eqy.
# Usage: prove.sh [ID...]  (all listed rows when no ID is given)
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
build=${BUILD:-build}/mutants-prove
case "$build" in /*) ;; *) build="$root/$build" ;; esac
mkdir -p "$build"
status=0

while IFS=$'\t' read -r id top nomatch files; do
  case "$id" in '#'*|'') continue ;; esac
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then continue; fi
  row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
  [ -n "$row" ] || { echo "mutant $id: not in the table" >&2; status=1; continue; }
  file=$(cut -f3 <<< "$row"); line=$(cut -f4 <<< "$row")
  old=$(cut -f6 <<< "$row"); new=$(cut -f7 <<< "$row")

  work="$build/$id"
  rm -rf "$work"; mkdir -p "$work/gate"
  cp -r rtl "$work/gate/"
  if [ "$(sed -n "${line}p" "$work/gate/$file")" != "$old" ]; then
    line=$(OLD="$old" awk '$0 == ENVIRON["OLD"] {print NR}' "$work/gate/$file")
    [ "$(wc -w <<< "$line")" = 1 ] || { echo "mutant $id: line gone" >&2; status=1; continue; }
  fi
  NEW="$new" awk -v n="$line" 'NR == n {print ENVIRON["NEW"]; next} {print}' "$root/$file" > "$work/gate/$file"

  gold_files=""; gate_files=""
  for source in $files; do
    gold_files+=" $root/$source"; gate_files+=" $work/gate/$source"
  done
  {
    printf '[gold]\nread_slang -D SYNTHESIS%s --top %s\nprep -top %s\n\n' "$gold_files" "$top" "$top"
    printf '[gate]\nread_slang -D SYNTHESIS%s --top %s\nprep -top %s\n\n' "$gate_files" "$top" "$top"
    if [ "$nomatch" != "-" ]; then
      printf '[match %s]\n' "$top"
      for signal in ${nomatch//,/ }; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$signal" "$signal"; done
      printf '\n'
    fi
    # One partition for the whole top. Split by output bit, the ring stop
    # gives about 2,150 partitions that each start a solver, about 40 minutes
    # on two cores, where the one partition takes a few minutes of one.
    printf '[collect %s]\ngroup *\n\n' "$top"
    printf '[strategy sby]\nuse sby\ndepth 5\nengine smtbmc bitwuzla\n'
  } > "$work/proof.eqy"
  if (cd "$work" && eqy -f proof.eqy -j "${JOBS:-$(nproc)}" -d run > eqy.log 2>&1); then
    echo "mutant $id: proved equivalent"
  else
    echo "mutant $id: not proved (see $work/eqy.log)"; status=1
  fi
done < dv/mutants/equivalent.tsv
exit $status
