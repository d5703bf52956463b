#!/usr/bin/env bash
# Synthesize one unit and time it at the slow corner
set -euo pipefail

unit="$1"
shift
lists="$*"
blackboxes="${BLACKBOXES:-}"
root="$(cd "$(dirname "$0")/.." && pwd)"
work="$root/build/syn/${SYN_RUN_NAME:-$unit}"
results="$work/results/asap7/$unit/base"
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  HGM_UNIT="$unit" HGM_UNIT_LIST="$lists" HGM_UNIT_BLACKBOXES="$blackboxes"
  NUM_CORES="${JOBS:-4}")

echo "unit_timing: synthesizing $unit"
mkdir -p "$work"
"${flow[@]}" "$results/1_2_yosys.v" > "$work/synth.log" 2>&1 || {
  tail -20 "$work/synth.log"
  echo "unit_timing: $unit synthesis FAILED (see $work/synth.log)"
  exit 1
}

# Drop parameter overrides on black-box instances, which the STA reader rejects,
# and stitch in the netlist of each black-box module from its own unit run
netlists="$work/netlist.v"
perl -0pe 's/\n(\s+)(\w+) #\(\n.*?\n\s+\) (\S+\s+\()/\n$1$2 $3/gs' \
  "$results/1_2_yosys.v" > "$work/netlist.v"
for module in $blackboxes; do
  part="$root/build/syn/$module/results/asap7/$module/base/1_2_yosys.v"
  [ -f "$part" ] || { echo "unit_timing: run $module first"; exit 1; }
  netlists="$netlists $part"
done

echo "unit_timing: timing $unit"
setting() {
  "${flow[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}
libs="$(setting WC_LIB_FILES)"
lefs="$(setting TECH_LEF) $(setting SC_LEF) $(setting ADDITIONAL_LEFS)"
HGM_LEFS="$lefs" HGM_LIBS="$libs" HGM_NETLIST="$netlists" HGM_TOP="$unit" \
  HGM_SDC="$root/syn/constraint.sdc" HGM_REPORT="$work/timing.rpt" \
  openroad -no_init -no_splash -exit "$root/syn/sta_synth.tcl" > "$work/sta.log" 2>&1 || {
  tail -20 "$work/sta.log"
  echo "unit_timing: $unit timing FAILED (see $work/sta.log)"
  exit 1
}

grep -m3 -E "^(Unbuffered|worst slack|tns)" "$work/timing.rpt" || true
awk '/^(Failing outputs|Reset rst_n)/ { on = 1 } /^Startpoint/ { on = 0 } on' "$work/timing.rpt"
grep -m1 "Chip area for top module" "$work/reports/asap7/$unit/base/synth_stat.txt" || true
echo "unit_timing: $unit done, report in $work/timing.rpt"
