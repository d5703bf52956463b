#!/usr/bin/env bash
# Gate-level netlist of the reduced build
set -euo pipefail

flow_dir="$(mkdir -p "$1" && cd "$1" && pwd)"
root="$(cd "$(dirname "$0")/.." && pwd)"
netlist="$flow_dir/hgm_gls_netlist.v"
top_netlist="$flow_dir/results/asap7/hgm_gls/base/1_2_yosys.v"
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES="${JOBS:-2}")
setting() {
  make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" HGM_BUILD=gls \
    WORK_HOME="$flow_dir" "print-$1" | sed -n "s/^$1: //p"
}

# Run one step under /usr/bin/time and report its time and peak memory
timed() {
  local step="$1"
  local log="$2"
  shift 2
  local start=$SECONDS
  /usr/bin/time -o "$flow_dir/$step.time" -f "%M" "$@" > "$log" 2>&1 || {
    tail -20 "$log"
    echo "gls_netlist: $step FAILED (see $log)"
    exit 1
  }
  echo "gls_netlist: $step took $((SECONDS - start)) s, peak $(($(tail -1 "$flow_dir/$step.time") / 1024)) MB"
}

# Remove the last netlist first, so that a failed run leaves none to check
rm -f "$netlist"

# Read the reduced build flat, lanes as black boxes
echo "gls_netlist: reading the reduced build flat"
timed flat_read "$flow_dir/flat_read.log" bash "$root/syn/flat_rtl.sh" "$flow_dir" gls

# Map the top. The parameters are already applied by the flat read, and the
# flow's Verilog reader rejects them on the flat module.
echo "gls_netlist: mapping the top to ASAP7 cells"
timed synth_top "$flow_dir/synth_top.log" "${flow[@]}" WORK_HOME="$flow_dir" HGM_BUILD=gls \
  VERILOG_TOP_PARAMS= "$top_netlist"

# Reject conflicting drivers and drivers resolved to a constant
logs="$flow_dir/flat_rtl.log $flow_dir/logs/asap7/hgm_gls/base/1_1_yosys_canonicalize.log"
logs+=" $flow_dir/logs/asap7/hgm_gls/base/1_2_yosys.log"
conflicts="$(cat $logs | grep -c -e "Driver-driver conflict" -e "is connected to constants" \
  -e "multiple conflicting drivers" || true)"
if [ "$conflicts" -ne 0 ]; then
  echo "gls_netlist: $conflicts driver conflicts in the synthesis logs"
  exit 1
fi

# Map each lane once and append it. Parameter overrides on the lane instances
# are dropped, because the lanes are mapped with their defaults.
stitched="$netlist.new"
perl -0pe 's/\n(\s+)(\w+) #\(\n.*?\n\s+\) (\S+\s+\()/\n$1$2 $3/gs' "$top_netlist" > "$stitched"
lanes="$(setting SYNTH_BLACKBOXES)"
for lane in $(setting HGM_LANES); do
  module="${lane%%:*}"
  case " $lanes " in *" $module "*) ;; *) continue ;; esac
  part="$flow_dir/lanes/results/asap7/$module/base/1_2_yosys.v"
  echo "gls_netlist: mapping $module"
  timed "synth_$module" "$flow_dir/synth_$module.log" "${flow[@]}" WORK_HOME="$flow_dir/lanes" \
    HGM_UNIT="$module" HGM_UNIT_LIST="${lane#*:}" "$part"
  grep -q "^module $module(" "$part" || {
    echo "gls_netlist: no $module in $part"
    exit 1
  }
  cat "$part" >> "$stitched"
done
mv "$stitched" "$netlist"

# Count the cells and check that nothing but cells and macros is left undefined
echo "gls_netlist: checking $netlist"
libs="$(setting LIB_FILES)"
yosys -q -l "$flow_dir/netlist_check.log" -p "
  read_liberty -lib $libs
  read_verilog $netlist
  hierarchy -check -top hgm_top
  tee -o $flow_dir/netlist_stat.txt stat
" > /dev/null 2>&1 || {
  tail -5 "$flow_dir/netlist_check.log"
  echo "gls_netlist: netlist check FAILED"
  exit 1
}
for module in hgm_top $lanes; do
  cells="$(sed -n "/^=== $module ===/,/^===/s/^ *\([0-9]\+\) *[0-9.]* *cells$/\1/p" \
    "$flow_dir/netlist_stat.txt" | head -1)"
  echo "gls_netlist: $module ${cells:-?} cells"
done
echo "gls_netlist: wrote $netlist"
