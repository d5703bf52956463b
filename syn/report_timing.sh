#!/usr/bin/env bash
# Slow-corner timing report of the synthesized top
set -euo pipefail

flow_dir="$1"
build="$2"
root="$(cd "$(dirname "$0")/.." && pwd)"
design="hgm_$build"
netlist="$flow_dir/results/asap7/$design/base/1_2_yosys.v"
synth_log="$flow_dir/logs/asap7/$design/base/1_2_yosys.log"
stat="$flow_dir/reports/asap7/$design/base/synth_stat.txt"
report="$flow_dir/timing_$build.rpt"
export TMPDIR=/tmp

for file in "$netlist" "$synth_log" "$stat"; do
  [ -f "$file" ] || { echo "report_timing: missing $file"; exit 1; }
done

flow=(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" HGM_BUILD="$build"
  WORK_HOME="$flow_dir")
setting() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}

# List inferred memories and count the register-file macros
echo "report_timing: memories left to Yosys"
sed -n '/Rows | Width/,/^$/p' "$synth_log" | tee "$flow_dir/memories_$build.txt"
echo "report_timing: register-file macros in the netlist"
for macro in fakeregfile_128x64 fakeregfile_64x64; do
  printf '  %-20s %d\n' "$macro" "$(grep -c "^ *$macro " "$netlist" || true)"
done | tee -a "$flow_dir/memories_$build.txt"

echo "report_timing: timing $design at the slow corner"
rm -f "$report"
HGM_LEFS="$(setting TECH_LEF) $(setting SC_LEF) $(setting ADDITIONAL_LEFS)" \
  HGM_LIBS="$(setting WC_LIB_FILES)" HGM_NETLIST="$netlist" HGM_TOP=hgm_top \
  HGM_SDC="$root/syn/constraint.sdc" HGM_REPORT="$report" \
  openroad -no_init -no_splash -exit "$root/syn/sta_synth.tcl" \
  > "$flow_dir/sta_$build.log" 2>&1 || {
  tail -20 "$flow_dir/sta_$build.log"
  echo "report_timing: STA FAILED (see $flow_dir/sta_$build.log)"
  exit 1
}
grep -q "^worst slack" "$report" || { echo "report_timing: no slack in $report"; exit 1; }

grep -m1 "Chip area for top module" "$stat" || grep -m1 "Chip area" "$stat"
grep -E "^(Unbuffered|worst slack|tns)" "$report"
echo "report_timing: report in $report"
