#!/usr/bin/env bash
# Flat elaboration of the top for the synthesis flow
set -euo pipefail

flow_dir="$(mkdir -p "$1" && cd "$1" && pwd)"
build="$2"
root="$(cd "$(dirname "$0")/.." && pwd)"
export TMPDIR=/tmp

flow=(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" HGM_BUILD="$build"
  WORK_HOME="$flow_dir")
setting() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}

# Collect the reader arguments from the flow configuration
top="$(setting DESIGN_NAME)"
netlist="$(setting VERILOG_FILES)"
libs="$(setting ADDITIONAL_LIBS)"
args="-D SYNTHESIS $(setting VERILOG_DEFINES) --compat=vcs --ignore-assertions --top $top"
set -- $(setting VERILOG_TOP_PARAMS)
while [ $# -ge 2 ]; do
  args+=" -G $1=$2"
  shift 2
done
macros=""
for lib in $libs; do
  macros+=" =$(basename "$lib" .lib)"
  args+=" --blackboxed-module $(basename "$lib" .lib)"
done
lanes="$(setting SYNTH_BLACKBOXES)"
for module in $lanes; do
  args+=" --blackboxed-module $module"
done

# Read without --keep-hierarchy, because a unit kept as a module would drive
# every slice of the interface arrays it shares with other units. Map the
# memories to flops here, because the Verilog reader splits an array written
# from two processes into registers with two drivers. Remove dead wires before
# the check, because slang leaves an undriven copy of a loop-local variable for
# each case branch that a loop constant rules out.
echo "flat_rtl: elaborating $top flat"
log="$flow_dir/flat_rtl.log"
yosys -q -l "$log" -p "
  read_liberty -lib $libs
  read_slang $args $(setting HGM_RTL_FILES)
  hierarchy -check -top $top
  proc
  opt_clean
  check -assert
  memory_collect
  select t:\$mem_v2
  write_json -selected $flow_dir/flat_memories.json
  select -clear
  memory_map
  opt_expr
  opt_clean
  bwmuxmap
  write_verilog -noattr $netlist.top
  delete $macros
  write_verilog -noattr -blackboxes $netlist.boxes
" > /dev/null 2>&1 || { echo "flat_rtl: elaboration FAILED (see $log)"; exit 1; }

# Refuse a memory over the flow's limit, which the flow no longer sees
python3 "$FLOW_HOME/scripts/mem_dump.py" --max-bits "$(setting SYNTH_MEMORY_MAX_BITS)" \
  "$flow_dir/flat_memories.json" > "$flow_dir/flat_memories.txt" || {
  tail -5 "$flow_dir/flat_memories.txt"
  echo "flat_rtl: memory over the limit"
  exit 1
}

# Drop the parameters that slang copies onto black-box instances, because the
# Verilog reader looks for them in the empty module
pattern="$(echo $lanes | tr ' ' '|')"
perl -0pe "s/\n(\s+)($pattern) #\(\n.*?\n\s+\) /\n\$1\$2 /gs" "$netlist.top" \
  | cat - "$netlist.boxes" > "$netlist.new"
rm -f "$netlist.top" "$netlist.boxes"

# Replace the netlist only when it changed, so that the flow does not rerun
if cmp -s "$netlist.new" "$netlist"; then
  rm "$netlist.new"
  echo "flat_rtl: $netlist unchanged"
else
  mv "$netlist.new" "$netlist"
  echo "flat_rtl: wrote $netlist"
fi
