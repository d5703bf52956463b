#!/usr/bin/env bash
# Routed-design checks of every layout run
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
record="python3 $root/syn/pnr_record.py"
pnr_dirs=("$@")
export TMPDIR=/tmp

# Name the RTL revision that a run folder was made from. make pnr writes it when
# it synthesizes. A folder without it takes the commit of the tree that holds it,
# if that tree's RTL is clean and the commit is older than the run's netlist.
revision_of() {
  local work="$1" netlist="$2" tree commit
  if [ -f "$work/revision" ]; then
    cat "$work/revision"
    return
  fi
  tree="$(git -C "$work" rev-parse --show-toplevel 2>/dev/null)" || return 1
  [ -z "$(git -C "$tree" status --porcelain -- rtl syn/constraint.sdc)" ] || return 1
  commit="$(git -C "$tree" rev-parse HEAD)" || return 1
  [ -f "$netlist" ] || return 1
  [ "$(git -C "$tree" log -1 --format=%ct "$commit")" -le "$(stat -c %Y "$netlist")" ] || return 1
  echo "$commit"
}

failed=()
summary=()
for run in $($record runs); do
  echo "check_pnr: checking $run"
  work=""
  for pnr_dir in "${pnr_dirs[@]}"; do
    if [ -f "$pnr_dir/$run/settings" ]; then
      work="$pnr_dir/$run"
      break
    fi
  done

  # Take a run without a folder from the record, while its RTL is unchanged
  if [ -z "$work" ]; then
    mapfile -t recorded < <($record lookup "$run")
    case "${recorded[0]}" in
      current)
        IFS=$'\t' read -r _ revision cells area wc_setup wc_hold bc_setup bc_hold drc minutes peak \
          <<< "${recorded[1]}"
        echo "check_pnr: $run recorded at ${revision:0:10}, RTL unchanged since"
        summary+=("| $run | ${revision:0:10} | $cells | $area | $wc_setup | $wc_hold | $bc_setup | $bc_hold | $drc | $minutes min, $peak GB | recorded |")
        ;;
      missing)
        echo "check_pnr: $run has no run folder and no record"
        failed+=("$run")
        summary+=("| $run | | | | | | | | | | FAIL, missing |")
        ;;
      *)
        echo "check_pnr: $run record is ${recorded[0]}"
        failed+=("$run")
        summary+=("| $run | | | | | | | | | | FAIL, record ${recorded[0]%%:*} |")
        ;;
    esac
    continue
  fi

  results="$work/results/asap7/$run/base"
  reports="$work/reports/asap7/$run/base"
  logs="$work/logs/asap7/$run/base"
  if [ ! -f "$results/6_final.odb" ]; then
    echo "check_pnr: $run has no routed design in $work"
    grep -h -m1 "^\[ERROR" "$logs"/*.log 2>/dev/null | sed "s/^/check_pnr: $run stopped on /" || true
    failed+=("$run")
    summary+=("| $run | | | | | | | | | | FAIL, not routed |")
    continue
  fi

  # Read back the flow settings that the run was made with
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
  log="$(mktemp)"
  HGM_RESULTS="$results" CORNERS="$(setting CORNERS)" \
    WC_LIB_FILES="$(setting WC_LIB_FILES)" BC_LIB_FILES="$(setting BC_LIB_FILES)" \
    openroad -no_init -no_splash -exit "$root/syn/check_pnr.tcl" > "$log" 2>&1 || status=1
  grep "^check_pnr:" "$log"
  figure() {
    sed -n "s/^check_pnr: $1 \([-0-9.]*\).*/\1/p" "$log"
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
  grep -q "^check_pnr: unrouted signal nets 0$" "$log" || status=1
  [ "$drc" = 0 ] || status=1
  rm -f "$log"

  # Add up wall time and take the peak memory of the flow steps
  read -r minutes peak < <(cat "$logs"/*.log | awk '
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
    END { printf "%d %.1f\n", total / 60 + 0.5, peak / 1048576 }')
  echo "check_pnr: $run layout time and peak memory $minutes min, $peak GB"

  if [ "$status" -ne 0 ]; then
    failed+=("$run")
    summary+=("| $run | | $cells | $area | ${slacks[0]} | ${slacks[1]} | ${slacks[2]} | ${slacks[3]} | $drc | $minutes min, $peak GB | FAIL |")
    continue
  fi

  # Record the clean run with the revision of its RTL. It counts only while that
  # RTL is unchanged here.
  netlist="$(sed -n 's/^HGM_PNR_NETLIST=//p' "$work/settings")"
  revision="$(revision_of "$work" "${netlist:-$results/1_2_yosys.v}")"
  if ! [[ "$revision" =~ ^[0-9a-f]{40}$ ]] ||
    ! $record add "$run" "$revision" "$cells" "$area" "${slacks[@]}" "$drc" "$minutes" "$peak"; then
    echo "check_pnr: $run is not recorded, because the RTL revision it was made from is not known"
    failed+=("$run")
    summary+=("| $run | | $cells | $area | ${slacks[0]} | ${slacks[1]} | ${slacks[2]} | ${slacks[3]} | $drc | $minutes min, $peak GB | FAIL, revision unknown |")
    continue
  fi
  echo "check_pnr: $run recorded at ${revision:0:10}"
  state="$($record lookup "$run" | head -1)"
  if [ "$state" = current ]; then
    verdict="routed here"
  else
    echo "check_pnr: $run is $state"
    failed+=("$run")
    verdict="FAIL, ${state%%:*}"
  fi
  summary+=("| $run | ${revision:0:10} | $cells | $area | ${slacks[0]} | ${slacks[1]} | ${slacks[2]} | ${slacks[3]} | $drc | $minutes min, $peak GB | $verdict |")
done

echo "| Run | RTL revision | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Layout time, peak memory | Result |"
echo "|---|---|---|---|---|---|---|---|---|---|---|"
printf '%s\n' "${summary[@]}"
if [ "${#failed[@]}" -gt 0 ]; then
  echo "check_pnr: FAILED ${failed[*]}"
  exit 1
fi
echo "check_pnr: every run routed, with no router DRC violation and no negative slack"
