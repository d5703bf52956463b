#!/usr/bin/env bash
# Reduced-build layout, unit by unit
set -euo pipefail

pnr_dir="$1"
jobs="$2"
root="$(cd "$(dirname "$0")/.." && pwd)"
cell_limit="${HGM_PNR_CELL_LIMIT:-60000}"
export TMPDIR=/tmp

# Lanes first, because their abstracts are placed in the units, then units
lanes=(hgm_fma32 hgm_dequant)
units=(hgm_fault_mgr hgm_mem_port hgm_gather_issue hgm_regs hgm_return_buf hgm_reduce
  hgm_desc_fetch hgm_fair_arb hgm_csr_stream hgm_align_conv hgm_out_writer)
declare -A macros=([hgm_reduce]=hgm_fma32 [hgm_align_conv]=hgm_dequant)
read -r -a runs <<< "${HGM_PNR_RUNS:-${lanes[*]} ${units[*]}}"

abstracts="$pnr_dir/abstract"
top_netlist="$pnr_dir/top/results/asap7/hgm_reduced/base/1_2_yosys.v"
mkdir -p "$abstracts" "$pnr_dir/netlist"

flow() {
  local work="$1"
  shift
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="$jobs" "$@"
}

# Synthesize the reduced top with its hierarchy kept and the lanes as black boxes.
# Only the units of this pass are kept, so a new selection needs a new synthesis.
selected=()
for run in "${runs[@]}"; do
  [[ " ${units[*]} " == *" $run "* ]] && selected+=("$run")
done
if [ "${#selected[@]}" -gt 0 ]; then
  if [ "$(cat "$pnr_dir/top/units" 2>/dev/null)" != "${selected[*]}" ]; then
    rm -rf "$pnr_dir/top"
    mkdir -p "$pnr_dir/top"
    echo "${selected[*]}" > "$pnr_dir/top/units"
  fi
  echo "pnr: synthesizing the reduced top for ${selected[*]}"
  flow "$pnr_dir/top" HGM_BUILD=reduced HGM_PNR_BLACKBOXES="${lanes[*]}" \
    HGM_PNR_UNITS="${selected[*]}" "$top_netlist" > "$pnr_dir/top.log" 2>&1 || {
    tail -20 "$pnr_dir/top.log"
    echo "pnr: synthesis FAILED (see $pnr_dir/top.log)"
    exit 1
  }
fi

failed=()
for run in "${runs[@]}"; do
  work="$pnr_dir/$run"
  mkdir -p "$work"

  # Take a lane from its own RTL and a unit from the top netlist
  if [[ " ${lanes[*]} " == *" $run "* ]]; then
    settings=(HGM_UNIT="$run" HGM_UNIT_LIST=rtl/dp.f)
    cells="$(flow "$work" "${settings[@]}" synth > "$work/synth.log" 2>&1 &&
      awk '$NF == "cells" {count = $1} END {print count + 0}' \
        "$work/reports/asap7/$run/base/synth_stat.txt")" || cells=0
  else
    netlist="$pnr_dir/netlist/$run.v"
    if bash "$root/syn/pnr_netlist.sh" "$top_netlist" "$run" "u_${run#hgm_}" > "$netlist.new"; then
      cmp -s "$netlist.new" "$netlist" || mv "$netlist.new" "$netlist"
      cells="$(grep -c "_ASAP7_75t_R \|fakeregfile_" "$netlist" || true)"
    else
      cells=0
    fi
    rm -f "$netlist.new"
    settings=(HGM_UNIT="$run" HGM_PNR_NETLIST="$netlist")
    if [ -n "${macros[$run]:-}" ]; then
      settings+=(HGM_PNR_MACROS="${macros[$run]}" HGM_PNR_ABSTRACTS="$abstracts")
    fi
  fi
  printf '%s\n' "${settings[@]}" > "$work/settings"

  # Refuse a run that this machine cannot hold in memory. About 60,000 cells
  # already take 18 GB on ASAP7.
  echo "pnr: $run has $cells cells after synthesis"
  if [ "$cells" -eq 0 ] || [ "$cells" -gt "$cell_limit" ]; then
    echo "pnr: $run is not laid out (no netlist, or over the $cell_limit-cell limit)"
    failed+=("$run")
    continue
  fi

  echo "pnr: laying out $run"
  if ! flow "$work" "${settings[@]}" > "$work/flow.log" 2>&1; then
    grep -m3 "ERROR" "$work/flow.log" || true
    echo "pnr: $run layout FAILED (see $work/flow.log)"
    failed+=("$run")
    continue
  fi

  # Write the abstract of a lane for the units that place it
  if [[ " ${lanes[*]} " == *" $run "* ]]; then
    if flow "$work" "${settings[@]}" generate_abstract > "$work/abstract.log" 2>&1; then
      cp "$work/results/asap7/$run/base/$run"{.lef,_WC.lib,_BC.lib} "$abstracts/"
    else
      echo "pnr: $run abstract FAILED (see $work/abstract.log)"
      failed+=("$run")
    fi
  fi
done

echo "pnr: checking the routed runs"
status=0
bash "$root/syn/check_pnr.sh" "$pnr_dir" "${runs[@]}" || status=1
if [ "${#failed[@]}" -gt 0 ]; then
  echo "pnr: FAILED ${failed[*]}"
  status=1
fi
exit "$status"
