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
# register files stay black boxes and take the models in dv/gls.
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
  opt_clean
  stat
  write_verilog -noattr $out/netlist_functions.v
" || exit 1

# Build the top-level harness around the netlist
echo "gls_top: building the harness around the netlist"
step build "$out/build.log" verilator --cc --exe --build -Wno-fatal -Wno-lint -Wno-style \
  -j "$jobs" --x-assign unique --x-initial unique --output-split 20000 --top-module hgm_top \
  "$out/lanes.vlt" "$out/netlist_functions.v" dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_64x64.v \
  -CFLAGS "-O1 -std=c++17 -I$PWD/dv/model -I$PWD/dv/top -I$PWD/sw -DHGM_REDUCED_BUILD" \
  -Mdir "$out/obj" -o ../Vhgm_top "${sources[@]}" || exit 1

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
