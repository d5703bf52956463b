#!/usr/bin/env bash
# Top-level test of the synthesized netlist in Verilator
set -euo pipefail

build="$1"
netlist="$2"
out="$3"
test="${4:-fp32_single}"
jobs="${JOBS:-2}"
libs="$FLOW_HOME/platforms/asap7/lib/NLDM"
export TMPDIR=/tmp

cd "$(dirname "$0")/../.."
if [ ! -f "$netlist" ]; then
  echo "gls: no $build netlist at $netlist"
  echo "FAIL: gls_top (no netlist)"
  exit 1
fi
mkdir -p "$out"

defines=""
if [ "$build" = "reduced" ]; then
  defines="-DHGM_REDUCED_BUILD"
fi

# Replace every standard cell by the logic of its Liberty function. The
# register files stay black boxes and take the models in dv/gls. Lanes that the
# netlist holds once stay modules, so Verilator compiles each of them once.
lanes=""
for module in hgm_fma32 hgm_dequant hgm_out_fmul; do
  if grep -q "^module $module(" "$netlist"; then
    lanes="$lanes $module"
  fi
done
: > "$out/lanes.vlt"
echo '`verilator_config' >> "$out/lanes.vlt"
for module in $lanes; do
  echo "no_inline -module \"$module\"" >> "$out/lanes.vlt"
done

echo "gls: flattening the $build netlist to Liberty functions"
yosys -q -l "$out/flatten.log" -p "
  read_liberty -lib $FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
  read_liberty -lib $FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib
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
  write_verilog -noattr $out/netlist_$build.v
" || {
  tail -20 "$out/flatten.log"
  echo "FAIL: gls_top (flatten)"
  exit 1
}

# Build the top-level harness around the netlist
echo "gls: building the harness around the $build netlist"
verilator --cc --exe --build -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
  --x-assign unique --x-initial unique --output-split 20000 --top-module hgm_top \
  "$out/lanes.vlt" "$out/netlist_$build.v" dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_64x64.v \
  -CFLAGS "-O1 -std=c++17 -I$PWD/dv/model -I$PWD/dv/top -I$PWD/sw $defines" \
  -Mdir "$out/obj_$build" -o ../Vhgm_top_$build \
  dv/top/tests.cpp dv/top/harness.cpp dv/top/axi_slave.cpp dv/model/hgm_model.cpp \
  > "$out/build_$build.log" 2>&1 || {
  tail -30 "$out/build_$build.log"
  echo "FAIL: gls_top (build)"
  exit 1
}

echo "gls: running $test on the $build netlist"
set +e
"$out/Vhgm_top_$build" "$test" +verilator+rand+reset+2 +verilator+seed+7 2>&1 | tee "$out/top_$build.log"
set -e
if grep -q "^PASS: $test" "$out/top_$build.log"; then
  echo "PASS: gls_top ($test on the $build netlist)"
else
  echo "FAIL: gls_top ($test on the $build netlist)"
  exit 1
fi
