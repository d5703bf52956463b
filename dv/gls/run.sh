#!/usr/bin/env bash
# Gate-level reset check in Icarus
set -euo pipefail

netlist="$(cd "$(dirname "$1")" && pwd)/$(basename "$1")"
out="$(mkdir -p "$2" && cd "$2" && pwd)"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"

cd "$(dirname "$0")/../.."
if [ ! -f "$netlist" ]; then
  echo "gls: no netlist at $netlist"
  echo "FAIL: gls_reset (no netlist)"
  exit 1
fi

# Check the register-file models on their own first
echo "gls: checking the register-file models"
iverilog -g2012 -o "$out/macro" -s tb_macro \
  dv/gls/tb_macro.sv dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_64x64.v
vvp -n "$out/macro" | tee "$out/macro.log"
grep -q "^PASS: gls_macro" "$out/macro.log" || {
  echo "FAIL: gls_reset (register-file models)"
  exit 1
}

# Compile without specify blocks. The cells then keep their function only, and
# the delayed clock and data nets of the flops follow CLK and D.
echo "gls: compiling $netlist in Icarus"
start=$SECONDS
/usr/bin/time -o "$out/compile.time" -f "%M" \
  iverilog -g2012 -gno-specify -o "$out/sim" -s tb_gls \
  dv/gls/tb_gls.sv dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_64x64.v \
  "$netlist" "$cells"/asap7sc7p5t_*RVT*.v "$cells/empty.v" > "$out/compile.log" 2>&1 || {
  tail -20 "$out/compile.log"
  echo "FAIL: gls_reset (compile)"
  exit 1
}
echo "gls: compiled in $((SECONDS - start)) s, peak $(($(tail -1 "$out/compile.time") / 1024)) MB"

echo "gls: simulating reset from X"
start=$SECONDS
set +e
/usr/bin/time -o "$out/sim.time" -f "%M" vvp -n "$out/sim" > "$out/sim.log" 2>&1
set -e
cat "$out/sim.log"
echo "gls: simulated in $((SECONDS - start)) s, peak $(($(tail -1 "$out/sim.time") / 1024)) MB"
grep -q "^PASS: gls_reset" "$out/sim.log" || {
  grep -q "^FAIL: gls_reset" "$out/sim.log" || echo "FAIL: gls_reset (no result)"
  exit 1
}
