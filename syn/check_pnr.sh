#!/usr/bin/env bash
# Routed-design checks of every layout run
set -uo pipefail

pnr_dir="$1"
shift
runs=("$@")
root="$(cd "$(dirname "$0")/.." && pwd)"
export TMPDIR=/tmp

failed=()
summary=()
for run in "${runs[@]}"; do
  work="$pnr_dir/$run"
  results="$work/results/asap7/$run/base"
  reports="$work/reports/asap7/$run/base"
  logs="$work/logs/asap7/$run/base"
  echo "check_pnr: checking $run"

  # Read back the flow settings that the run was made with
  if [ ! -f "$work/settings" ] || [ ! -f "$results/6_final.odb" ]; then
    echo "check_pnr: $run has no routed design"
    grep -h -m1 "^\[ERROR" "$logs"/*.log 2>/dev/null | sed "s/^/check_pnr: $run stopped on /" || true
    failed+=("$run")
    summary+=("| $run | not routed | | | | | | | |")
    continue
  fi
  mapfile -t settings < "$work/settings"
  flow=(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" "${settings[@]}")
  setting() {
    "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
  }

  # Count router DRC violations
  status=0
  if [ -f "$reports/5_route_drc.rpt" ]; then
    drc="$(grep -c "violation type" "$reports/5_route_drc.rpt")"
  else
    echo "check_pnr: $run has no router DRC report"
    drc=missing
    status=1
  fi

  # Time the routed design at both corners
  HGM_RESULTS="$results" CORNERS="$(setting CORNERS)" \
    WC_LIB_FILES="$(setting WC_LIB_FILES)" BC_LIB_FILES="$(setting BC_LIB_FILES)" \
    openroad -no_init -no_splash -exit "$root/syn/check_pnr.tcl" > "$work/check_pnr.log" 2>&1 || status=1
  grep "^check_pnr:" "$work/check_pnr.log"
  figure() {
    sed -n "s/^check_pnr: $1 \([-0-9.]*\).*/\1/p" "$work/check_pnr.log"
  }
  cells="$(figure cells)"
  area="$(figure area)"
  slacks=()
  for check in "WC setup" "WC hold" "BC setup" "BC hold"; do
    slack="$(figure "$check worst slack")"
    [ -n "$slack" ] || status=1
    slacks+=("${slack:-missing}")
  done
  [ -n "$cells" ] && [ -n "$area" ] || status=1
  grep -q "^check_pnr: unrouted signal nets 0$" "$work/check_pnr.log" || status=1
  [ "$drc" = 0 ] || status=1

  # Add up wall time and take the peak memory of the flow steps
  usage="$(cat "$logs"/*.log | awk '
    /^Elapsed time: / {
      clock = $3
      sub(/\[.*/, "", clock)
      count = split(clock, part, ":")
      seconds = 0
      for (i = 1; i <= count; i++) seconds = seconds * 60 + part[i]
      total += seconds
    }
    /Peak memory: / {
      kb = $NF
      sub(/KB\./, "", kb)
      if (kb + 0 > peak) peak = kb + 0
    }
    END { printf "%d min, %.1f GB", total / 60 + 0.5, peak / 1048576 }')"
  echo "check_pnr: $run layout time and peak memory $usage"

  if [ "$status" -eq 0 ]; then
    verdict=pass
  else
    verdict=FAIL
    failed+=("$run")
  fi
  summary+=("| $run | $cells | $area | ${slacks[0]} | ${slacks[1]} | ${slacks[2]} | ${slacks[3]} | $drc | $verdict |")
done

echo "| Run | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Result |"
echo "|---|---|---|---|---|---|---|---|---|"
printf '%s\n' "${summary[@]}"
if [ "${#failed[@]}" -gt 0 ]; then
  echo "check_pnr: FAILED ${failed[*]}"
  exit 1
fi
echo "check_pnr: every run routed, with no router DRC violation and no negative slack"
