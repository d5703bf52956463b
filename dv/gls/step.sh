# Timed steps of the gate-level checks

# Run one step within step_limit seconds and report its time and peak memory.
# A step that fails or runs out of time prints the FAIL line of the caller's
# check.
step() {
  local name="$1"
  local log="$2"
  shift 2
  local start=$SECONDS
  local status=0
  local peak
  timeout "$step_limit" /usr/bin/time -o "$log.time" -f "%M" "$@" > "$log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    echo "$check: $name stopped at the limit of $step_limit s (see $log)"
    echo "FAIL: $check ($name timed out)"
    return 1
  fi
  peak="$(tail -1 "$log.time" 2>/dev/null | grep -x '[0-9]*' || echo 0)"
  echo "$check: $name took $((SECONDS - start)) s, peak $((peak / 1024)) MB"
  if [ "$status" -ne 0 ]; then
    tail -20 "$log"
    echo "FAIL: $check ($name, exit status $status)"
    return 1
  fi
}
