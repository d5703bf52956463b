#!/usr/bin/env bash
# Routed-design checks: routing, router DRC, setup and hold at both corners
set -euo pipefail

flow_dir="$1"
design="$2"
shift 2
root="$(cd "$(dirname "$0")/.." && pwd)"
results="$flow_dir/results/asap7/$design/base"
reports="$flow_dir/reports/asap7/$design/base"
export TMPDIR=/tmp

flow=(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$flow_dir" "$@")
setting() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}

[ -f "$results/6_final.odb" ] || { echo "check_pnr: no routed design in $results"; exit 1; }
[ -f "$reports/5_route_drc.rpt" ] || { echo "check_pnr: no router DRC report"; exit 1; }

drc="$(grep -c "violation type" "$reports/5_route_drc.rpt" || true)"
echo "check_pnr: router DRC violations $drc"

status=0
HGM_RESULTS="$results" CORNERS="$(setting CORNERS)" \
  WC_LIB_FILES="$(setting WC_LIB_FILES)" BC_LIB_FILES="$(setting BC_LIB_FILES)" \
  openroad -no_init -no_splash -exit "$root/syn/check_pnr.tcl" 2>&1 |
  tee "$flow_dir/check_pnr.log" | grep "^check_pnr:" || status=1
grep -q "check_pnr: unrouted" "$flow_dir/check_pnr.log" || status=1
[ "$drc" -eq 0 ] || status=1

if [ "$status" -ne 0 ]; then
  echo "check_pnr: FAILED (see $flow_dir/check_pnr.log)"
  exit 1
fi
echo "check_pnr: every net routed, no router DRC violation, no negative slack"
