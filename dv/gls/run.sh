#!/usr/bin/env bash
# Gate-level checks of the synthesized netlist: reset from X in Icarus, one
# top-level test in Verilator
set -euo pipefail

build_dir="$(cd "$1" && pwd)"
out="$build_dir/gls"
netlist="$build_dir/flow_full/hgm_full_netlist.v"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"

cd "$(dirname "$0")/../.."
if [ ! -f "$netlist" ]; then
  echo "gls: no netlist at $netlist, run make synth first"
  echo "FAIL: gls_reset (no netlist)"
  exit 1
fi
mkdir -p "$out"

# Check the macro models on their own first
echo "gls: checking the register-file models"
iverilog -g2012 -o "$out/macro" -s tb_macro \
  dv/gls/tb_macro.sv dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_64x64.v
vvp -n "$out/macro" | tee "$out/macro.log"
grep -q "^PASS: gls_macro" "$out/macro.log"

echo "gls: compiling $netlist"
# The cell models use edge-sensitive ifnone paths, which Icarus skips with a
# warning. Functional behavior is unaffected.
iverilog -g2012 -o "$out/sim" -s tb_gls \
  dv/gls/tb_gls.sv dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_64x64.v \
  "$netlist" "$cells"/asap7sc7p5t_*.v "$cells/empty.v" > "$out/compile.log" 2>&1 || {
  grep -v "sorry: ifnone" "$out/compile.log" | tail -20
  echo "FAIL: gls_reset (compile)"
  exit 1
}

echo "gls: simulating the reset from X"
vvp -n "$out/sim" | tee "$out/sim.log"
grep -q "^PASS: gls_reset" "$out/sim.log"

bash dv/gls/run_top.sh full "$netlist" "$out"
