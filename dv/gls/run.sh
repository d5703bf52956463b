#!/usr/bin/env bash
# Gate-level reset check in Icarus
set -euo pipefail

netlist="$1"
out="$(mkdir -p "$2" && cd "$2" && pwd)"
check=gls_reset
step_limit="${GLS_STEP_LIMIT:-14400}"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
models="dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_64x64.v"

if [ ! -f "$netlist" ]; then
  echo "gls_reset: no netlist at $netlist"
  echo "FAIL: gls_reset (no netlist)"
  exit 1
fi
netlist="$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")"
cd "$(dirname "$0")/../.."
source dv/gls/step.sh

# Check the register-file models on their own first
echo "gls_reset: checking the register-file models"
step macro_compile "$out/macro_compile.log" \
  iverilog -g2012 -o "$out/macro" -s tb_macro dv/gls/tb_macro.sv $models || exit 1
step macro_run "$out/macro.log" vvp -n "$out/macro" || exit 1
cat "$out/macro.log"
grep -q "^PASS: gls_macro" "$out/macro.log" || {
  echo "FAIL: gls_reset (register-file models)"
  exit 1
}

# Compile without specify blocks. The cells then keep their function only, and
# Icarus drives the delayed clock and data nets of the flops from CLK and D.
echo "gls_reset: compiling $netlist in Icarus"
step compile "$out/compile.log" iverilog -g2012 -gno-specify -o "$out/sim" -s tb_gls \
  dv/gls/tb_gls.sv $models "$netlist" "$cells"/asap7sc7p5t_*RVT*.v "$cells/empty.v" || exit 1

echo "gls_reset: simulating reset from X"
step simulate "$out/sim.log" vvp -n "$out/sim" || exit 1
cat "$out/sim.log"
grep -q "^PASS: gls_reset" "$out/sim.log" || {
  echo "FAIL: gls_reset (no result)"
  exit 1
}
