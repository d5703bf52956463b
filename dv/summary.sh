#!/usr/bin/env bash
# Test summary

log="$1"
known="$2"

# Collect results, one per test name
mapfile -t passed < <(grep -oE '^PASS: [A-Za-z0-9_.-]+' "$log" | awk '{print $2}' | sort -u)
mapfile -t failed < <(grep -oE '^FAIL: [A-Za-z0-9_.-]+' "$log" | awk '{print $2}' | sort -u)
mapfile -t expected < <(grep -vE '^\s*(#|$)' "$known" 2>/dev/null | awk '{print $1}' | sort -u)

unexpected=()
known_failing=()
for name in "${failed[@]}"; do
  if printf '%s\n' "${expected[@]}" | grep -qx "$name"; then
    known_failing+=("$name")
  else
    unexpected+=("$name")
  fi
done

# A test with no result line at all is a failure
if [ "${#passed[@]}" -eq 0 ] && [ "${#failed[@]}" -eq 0 ]; then
  echo "summary: no test reported a result"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "summary: known issues still failing (listed in the README): ${#known_failing[@]} ${known_failing[*]}"
for name in "${expected[@]}"; do
  if printf '%s\n' "${passed[@]}" | grep -qx "$name"; then
    echo "summary: $name is listed as a known failure but passed"
  fi
done
if [ "${#unexpected[@]}" -gt 0 ]; then
  echo "summary: unexpected failures: ${unexpected[*]}"
fi
echo "${#passed[@]} passed, ${#unexpected[@]} failed"
[ "${#unexpected[@]}" -eq 0 ]
