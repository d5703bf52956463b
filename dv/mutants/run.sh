#!/usr/bin/env bash
# Run each mutant of the table against its test on a copy of the tree
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
waived="$root/dv/mutants/waived.tsv"
work="${MUTANT_WORK:-$root/build/mutants}"
only="${1:-}"
mkdir -p "$work"
results="$work/results.tsv"
: > "$results"

killed=0
survived=0
waived_count=0
tail -n +2 "$table" | while IFS=$'\t' read -r id kind file line old new test; do
  [ -n "$only" ] && [[ ! " $only " =~ " $test " ]] && continue
  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/Makefile" "$copy/"

  # Apply the one-line change only if the drawn text is still on its line
  current="$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')"
  if [ "$current" != "$old" ]; then
    echo "mutant: $id line gone ($file:$line)"
    printf '%s\tgone\n' "$id" >> "$results"
    continue
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY

  echo "mutant: $id $file:$line against $test"
  output="$(timeout 900 make -C "$copy" --no-print-directory BUILD="$copy/build" "unit-$test" 2>&1)"
  status=$?
  if [ "$status" -eq 124 ]; then
    verdict="timeout"
  elif grep -q "^FAIL: $test (build)" <<< "$output"; then
    verdict="no-build"
  elif grep -q "^PASS: $test" <<< "$output"; then
    if grep -qx "$id" <(cut -f1 "$waived" 2>/dev/null); then verdict="waived"; else verdict="survived"; fi
  else
    verdict="killed"
  fi
  echo "mutant: $id $verdict"
  printf '%s\t%s\n' "$id" "$verdict" >> "$results"
  rm -rf "$copy"
done

killed=$(grep -c $'\tkilled$' "$results")
survived=$(grep -c $'\tsurvived$' "$results")
waived_count=$(grep -c $'\twaived$' "$results")
nobuild=$(grep -c $'\tno-build$' "$results")
gone=$(grep -c $'\tgone$' "$results")
timeouts=$(grep -c $'\ttimeout$' "$results")
echo "mutants: $killed killed, $survived survived, $waived_count waived, $nobuild did not build, $gone lines gone, $timeouts timed out"
if [ "$survived" -eq 0 ] && [ "$timeouts" -eq 0 ] && [ "$killed" -gt 0 ]; then
  echo "PASS: mutants"
else
  echo "FAIL: mutants $survived survived, $timeouts timed out"
  exit 1
fi
