#!/usr/bin/env bash
# Mutant table run
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
waived="$root/dv/mutants/waived.tsv"
work="${MUTANT_WORK:-$root/build/mutants}"
jobs="${MUTANT_JOBS:-$(nproc)}"
limit="${MUTANT_TIMEOUT:-1200}"
mkdir -p "$work"
results="$work/results.tsv"
: > "$results"

# Apply one mutant to a fresh copy and run its test
run_one() {
  local id="$1" kind file line old new test found
  IFS=$'\t' read -r id kind file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/Makefile" "$copy/"

  # Find the old text on its line or the nearest line it moved to
  found="$(python3 "$root/dv/mutants/draw.py" locate "$copy/$file" "$line" "$old")"
  if [ "$found" -eq 0 ]; then
    echo "mutant: $id line gone, old text no longer in $file"
    printf '%s\tgone\t%s\n' "$id" "$test" >> "$results"
    rm -rf "$copy"
    return
  fi
  python3 "$root/dv/mutants/draw.py" apply "$copy/$file" "$found" "$old" "$new"

  echo "mutant: $id $file:$found against $test"
  local output status verdict
  output="$(timeout "$limit" make -C "$copy" --no-print-directory BUILD="$copy/build" JOBS=1 "unit-$test" 2>&1)"
  status=$?
  if [ "$status" -eq 124 ]; then
    verdict="timeout"
  elif grep -q "^FAIL: $test (build)" <<< "$output"; then
    verdict="no-build"
  elif grep -q "^PASS: " <<< "$output" && ! grep -q "^FAIL: " <<< "$output"; then
    if cut -f1 "$waived" 2>/dev/null | grep -qx "$id"; then verdict="waived"; else verdict="survived"; fi
  else
    verdict="killed"
  fi
  echo "mutant: $id $verdict"
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$test" >> "$results"
  rm -rf "$copy"
}
export -f run_one
export root work results waived table limit

# Start the rows whose test ran longest in make test first, so that a long run
# does not start last. Without make test's logs the rows keep the table order
last_run() {
  sed -n "s/^time: unit-$1 \([0-9]*\) s$/\1/p" "${MUTANT_TIMES:-}/unit-$1.log" 2>/dev/null | tail -1
}
order=()
while IFS=$'\t' read -r id test; do
  seconds="$(last_run "$test")"
  order+=("${seconds:-0} $id")
done < <(grep -v '^#' "$table" | tail -n +2 | cut -f1,7 | grep -E "^(${MUTANT_ONLY:-.*})"$'\t')
echo "mutants: running ${#order[@]} rows with $jobs jobs, slowest tests first"

# Run the rows in parallel. MUTANT_ONLY picks rows by a pattern, for example "M03|M17"
if [ "${#order[@]}" -gt 0 ]; then
  printf '%s\n' "${order[@]}" | sort -s -k1,1nr | cut -d' ' -f2 \
    | xargs -P "$jobs" -I{} bash -c 'run_one {}'
fi

# Report every row, then the totals
count() { cut -f2 "$results" | grep -cx "$1"; }
while IFS=$'\t' read -r id verdict test; do
  case "$verdict" in
    killed | waived) echo "PASS: mutant_$id $verdict by $test" ;;
    gone) echo "mutant: $id gone, retire it with draw.py retire" ;;
    no-build) echo "FAIL: mutant_$id does not build, retire it with draw.py retire" ;;
    timeout) echo "FAIL: mutant_$id wall-clock time-out after $limit s, no verdict" ;;
    *) echo "FAIL: mutant_$id survived $test" ;;
  esac
done < <(sort "$results")
echo "mutants: $(count killed) killed, $(count waived) waived, $(count survived) survived, $(count gone) gone"
if [ "$(count no-build)" -gt 0 ] || [ "$(count timeout)" -gt 0 ]; then
  echo "mutants: $(count no-build) did not build, $(count timeout) timed out"
fi
if [ "$(grep -cv '^\s*$' "$waived" 2>/dev/null)" -gt 2 ]; then
  echo "FAIL: mutants_waived more than two rows in waived.tsv"
fi
if [ ! -s "$results" ]; then
  echo "FAIL: mutants no row ran"
fi
