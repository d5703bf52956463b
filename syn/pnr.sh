#!/usr/bin/env bash
# Layout through the OpenROAD flow, reduced build or one unit
set -euo pipefail

flow_dir="$1"
jobs="$2"
root="$(cd "$(dirname "$0")/.." && pwd)"
cell_limit="${HGM_PNR_CELL_LIMIT:-60000}"
export TMPDIR=/tmp

# Lay out one unit when HGM_UNIT is set, else the reduced top
if [ -n "${HGM_UNIT:-}" ]; then
  design="$HGM_UNIT"
  selection=(HGM_UNIT="$HGM_UNIT" HGM_UNIT_LIST="$HGM_UNIT_LIST")
else
  design=hgm_reduced
  selection=(HGM_BUILD=reduced)
fi
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$flow_dir"
  NUM_CORES="$jobs" "${selection[@]}")

echo "pnr: synthesizing $design"
"${flow[@]}" synth

# Refuse a layout that this flow cannot hold in memory. About 60,000 cells
# already take 18 GB on ASAP7.
stat="$flow_dir/reports/asap7/$design/base/synth_stat.txt"
cells="$(awk '$NF == "cells" {count = $1} END {print count + 0}' "$stat")"
echo "pnr: $design has $cells cells after synthesis"
if [ "$cells" -gt "$cell_limit" ]; then
  echo "pnr: over the $cell_limit-cell limit of this flow, layout not attempted"
  exit 1
fi

echo "pnr: floorplan, placement, clock tree and routing"
"${flow[@]}"

echo "pnr: checking the routed design"
bash "$root/syn/check_pnr.sh" "$flow_dir" "$design" "${selection[@]}"
