#!/usr/bin/env bash
# Time one unit inside the synthesized top netlist at the slow corner
set -euo pipefail

flow_dir="$1"
build="$2"
unit="$3"
root="$(cd "$(dirname "$0")/.." && pwd)"
netlist="$flow_dir/results/asap7/hgm_$build/base/1_2_yosys.v"
work="$flow_dir/units"
export TMPDIR=/tmp

[ -f "$netlist" ] || { echo "module_timing: missing $netlist"; exit 1; }

# Find the module that synthesis made for the unit instance
module="$(sed -n "s/^module \\\\\?\(${unit}\(\\\$[^ (]*\)\?\) *(.*/\1/p" "$netlist" | head -1)"
[ -n "$module" ] || { echo "module_timing: no module for $unit in $netlist"; exit 1; }

flow=(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" HGM_BUILD="$build"
  WORK_HOME="$flow_dir")
setting() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}

echo "module_timing: timing $module"
mkdir -p "$work"
HGM_LEFS="$(setting TECH_LEF) $(setting SC_LEF) $(setting ADDITIONAL_LEFS)" \
  HGM_LIBS="$(setting WC_LIB_FILES)" HGM_NETLIST="$netlist" HGM_TOP="$module" \
  HGM_SDC="$root/syn/constraint.sdc" HGM_REPORT="$work/$unit.rpt" \
  openroad -no_init -no_splash -exit "$root/syn/sta_synth.tcl" > "$work/$unit.log" 2>&1 || {
  tail -20 "$work/$unit.log"
  echo "module_timing: $unit FAILED (see $work/$unit.log)"
  exit 1
}
grep -E "^(Unbuffered|worst slack|tns)" "$work/$unit.rpt"
echo "module_timing: report in $work/$unit.rpt"
