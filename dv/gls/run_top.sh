#!/usr/bin/env bash
# Top-level test of the reduced netlist in Verilator
set -euo pipefail

netlist="$1"
out="$(mkdir -p "$2" && cd "$2" && pwd)"
test="$3"
shift 3
sources=("$@")
check=gls_top
step_limit="${GLS_STEP_LIMIT:-14400}"
jobs="${JOBS:-2}"
libs="$FLOW_HOME/platforms/asap7/lib/NLDM"
export TMPDIR=/tmp

if [ ! -f "$netlist" ]; then
  echo "gls_top: no netlist at $netlist"
  echo "FAIL: gls_top (no netlist)"
  exit 1
fi
netlist="$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")"
cd "$(dirname "$0")/../.."
source dv/gls/step.sh

# Keep the lanes as modules, so that Verilator compiles each of them once
lanes=""
for module in hgm_fma32 hgm_dequant hgm_out_fmul; do
  if grep -q "^module $module(" "$netlist"; then
    lanes="$lanes $module"
  fi
done
{
  echo '`verilator_config'
  for module in $lanes; do
    echo "no_inline -module \"$module\""
  done
} > "$out/lanes.vlt"

# Replace every standard cell by the logic of its Liberty function. The
# register files stay black boxes and take the models in dv/gls. Internal
# names are dropped, because Verilator holds every named net and its alias in
# memory and the test reads the ports only.
echo "gls_top: flattening the netlist to Liberty functions"
step flatten "$out/flatten.log" yosys -p "
  read_liberty -lib $libs/fakeregfile_128x64.lib $libs/fakeregfile_64x64.lib
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  read_verilog $netlist
  hierarchy -check -top hgm_top
  ${lanes:+setattr -mod -set keep_hierarchy 1 $lanes}
  flatten -noscopeinfo
  rename -hide w:* i:* %d o:* %d
  opt_clean -purge
  stat
  write_verilog -noattr $out/netlist_gates.v
" || exit 1

# Fold every gate net with a single reader into that reader
echo "gls_top: folding single-reader gate nets"
step inline "$out/inline.log" python3 dv/gls/inline_nets.py "$out/netlist_gates.v" \
  "$out/netlist_functions.v" || exit 1
cat "$out/inline.log"

# Verilate the harness around the netlist. DFG optimization is off, because
# on this netlist it takes more memory than the rest of Verilator together.
echo "gls_top: verilating the harness around the netlist"
rm -rf "$out/obj"
step verilate "$out/verilate.log" verilator --cc --exe -Wno-fatal -Wno-lint -Wno-style -fno-dfg \
  --x-assign unique --x-initial unique --output-split 20000 --top-module hgm_top \
  "$out/lanes.vlt" "$out/netlist_functions.v" dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_64x64.v \
  -CFLAGS "-std=c++17 -I$PWD/dv/model -I$PWD/dv/top -I$PWD/sw -DHGM_REDUCED_BUILD" \
  -Mdir "$out/obj" -o ../Vhgm_top "${sources[@]}" || exit 1

# Compile without optimization. A gate-level cycle costs a few milliseconds
# either way, and -O1 takes several times longer to compile.
echo "gls_top: compiling the model with $jobs jobs"
step compile "$out/compile.log" make -C "$out/obj" -f Vhgm_top.mk -j "$jobs" \
  OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 || exit 1

# Run the test from random flop and memory contents, as the RTL tests do
echo "gls_top: running $test on the netlist"
step run "$out/top.log" "$out/Vhgm_top" "$test" +verilator+rand+reset+2 +verilator+seed+7 || exit 1
sed "s/^/  /" "$out/top.log"
if grep -q "^PASS: reduced_$test" "$out/top.log"; then
  echo "PASS: gls_top ($test on the reduced netlist)"
else
  echo "FAIL: gls_top (no result from $test)"
  exit 1
fi
