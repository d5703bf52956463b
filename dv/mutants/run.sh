#!/usr/bin/env bash
# Run every mutant of the table against its test, each on a copy of the tree
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
waived="$root/dv/mutants/waived.tsv"
work="${MUTANT_WORK:-$root/build/mutants}"
jobs="${MUTANT_JOBS:-$(nproc)}"
mkdir -p "$work"
results="$work/results.tsv"
: > "$results"

# Apply one mutant to a fresh copy and run its test
run_one() {
  local id="$1" kind file line old new test
  IFS=$'\t' read -r id kind file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/Makefile" "$copy/"

  # Find the drawn text on its line, or on the nearest line it moved to
  line="$(python3 - "$copy/$file" "$line" "$old" <<'PY'
import sys
path, line, old = sys.argv[1], int(sys.argv[2]), sys.argv[3]
hits = [n for n, text in enumerate(open(path).read().split("\n"), 1) if text.strip() == old]
print(min(hits, key=lambda n: abs(n - line)) if hits else 0)
PY
)"
  if [ "$line" -eq 0 ]; then
    echo "mutant: $id line gone ($file)"
    printf '%s\tgone\n' "$id" >> "$results"
    rm -rf "$copy"
    return
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY

  echo "mutant: $id $file:$line against $test"
  local output status verdict
  output="$(timeout 900 make -C "$copy" --no-print-directory BUILD="$copy/build" JOBS=1 "unit-$test" 2>&1)"
  status=$?
  if [ "$status" -eq 124 ]; then
    verdict="timeout"
  elif grep -q "^FAIL: $test (build)" <<< "$output"; then
    verdict="no-build"
  elif grep -q "^PASS: $test" <<< "$output"; then
    if cut -f1 "$waived" 2>/dev/null | grep -qx "$id"; then verdict="waived"; else verdict="survived"; fi
  else
    verdict="killed"
  fi
  echo "mutant: $id $verdict"
  printf '%s\t%s\n' "$id" "$verdict" >> "$results"
  rm -rf "$copy"
}
export -f run_one
export root work results waived table

# MUTANT_ONLY picks rows by a pattern, for example "M03|M17"
tail -n +2 "$table" | cut -f1 | grep -xE "${MUTANT_ONLY:-.*}" \
  | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# Summarize
count() { grep -c $'\t'"$1"'$' "$results"; }
killed=$(count killed)
survived=$(count survived)
echo "mutants: $killed killed, $survived survived, $(count waived) waived, $(count no-build) did not build, $(count gone) lines gone, $(count timeout) timed out"
if [ "$survived" -eq 0 ] && [ "$(count timeout)" -eq 0 ] && [ "$killed" -gt 0 ]; then
  echo "PASS: mutants"
else
  echo "FAIL: mutants $survived survived, $(count timeout) timed out"
  exit 1
fi
