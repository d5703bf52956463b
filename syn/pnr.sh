#!/usr/bin/env bash
# Reduced-build layout, unit by unit
set -euo pipefail

pnr_dir="$1"
jobs="$2"
root="$(cd "$(dirname "$0")/.." && pwd)"
cell_limit="${HGM_PNR_CELL_LIMIT:-60000}"
plan_only="${HGM_PNR_PLAN_ONLY:-0}"
plan="$root/syn/pnr_plan.txt"
export TMPDIR=/tmp

# Read the runs of the plan, lanes first, because their abstracts are placed in
# the units
declare -A lane_lists=() unit_of=()
lanes=()
units=()
while read -r run unit kind cut; do
  unit_of[$run]="$unit"
  if [ "$kind" = lane ]; then
    lanes+=("$run")
    lane_lists[$run]="$cut"
  elif [[ " ${units[*]} " != *" $unit "* ]]; then
    units+=("$unit")
    unit_of[$unit]="$unit"
  fi
done < <(sed 's/#.*//' "$plan" | awk 'NF >= 3')

# Take a selection of lanes, units or single runs of a unit
read -r -a selection <<< "${HGM_PNR_RUNS:-${lanes[*]} ${units[*]}}"
for run in "${selection[@]}"; do
  if [ -z "${unit_of[$run]:-}" ]; then
    echo "pnr: $run is not a run or unit of the layout plan"
    exit 1
  fi
done

abstracts="$pnr_dir/abstract"
top_netlist="$pnr_dir/top/results/asap7/hgm_reduced/base/1_2_yosys.v"
top_elaborated="$pnr_dir/top/results/asap7/hgm_reduced/base/1_1_yosys_canonicalize.rtlil"
mkdir -p "$abstracts" "$pnr_dir/netlist"
started="$(mktemp)"

flow() {
  local work="$1"
  shift
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="$jobs" "$@" < /dev/null
}

# Name the revision of the RTL, marked when the tree holds changes to it
revision() {
  local commit
  commit="$(git -C "$root" rev-parse HEAD)"
  if [ -n "$(git -C "$root" status --porcelain -- rtl syn/constraint.sdc)" ]; then
    commit="$commit-modified"
  fi
  echo "$commit"
}

# Synthesize the reduced top with its hierarchy kept and the lanes as black boxes.
# Only the units of this pass are kept, so a selection that the last synthesis
# does not hold needs a new one. HGM_PNR_KEEP adds units to keep for later passes.
selected=()
for run in "${selection[@]}"; do
  unit="${unit_of[$run]}"
  if [[ " ${lanes[*]} " != *" $run "* ]] && [[ " ${selected[*]} " != *" $unit "* ]]; then
    selected+=("$unit")
  fi
done
if [ "${#selected[@]}" -gt 0 ]; then
  kept="$(cat "$pnr_dir/top/units" 2>/dev/null || true)"
  for unit in "${selected[@]}" ${HGM_PNR_KEEP:-}; do
    if [[ " $kept " != *" $unit "* ]]; then
      kept="$(printf '%s\n' "${selected[@]}" ${HGM_PNR_KEEP:-} | sort -u | xargs)"
      rm -rf "$pnr_dir/top"
      mkdir -p "$pnr_dir/top"
      echo "$kept" > "$pnr_dir/top/units"
      break
    fi
  done
  echo "pnr: synthesizing the reduced top for $kept"
  flow "$pnr_dir/top" HGM_BUILD=reduced HGM_PNR_BLACKBOXES="${lanes[*]}" \
    HGM_PNR_UNITS="$kept" "$top_netlist" > "$pnr_dir/top.log" 2>&1 || {
    tail -20 "$pnr_dir/top.log"
    echo "pnr: synthesis FAILED (see $pnr_dir/top.log)"
    exit 1
  }
  if [ "$top_netlist" -nt "$started" ]; then
    revision > "$pnr_dir/top/revision"
  fi
fi

failed=()

# Lay out one run, and write its abstract when another run places it
lay_out() {
  local run="$1" cells="$2" abstract="$3"
  shift 3
  local work="$pnr_dir/$run"
  mkdir -p "$work"
  printf '%s\n' "$@" > "$work/settings"
  if [ "$abstract" = 1 ]; then
    rm -f "$abstracts/$run".lef "$abstracts/$run"_*.lib
  fi

  # Refuse a run that this machine cannot hold in memory. About 60,000 cells
  # already take 18 GB on ASAP7.
  echo "pnr: $run has $cells cells after synthesis"
  if [ "$cells" -eq 0 ] || [ "$cells" -gt "$cell_limit" ]; then
    echo "pnr: $run is not laid out (no netlist, or over the $cell_limit-cell limit)"
    failed+=("$run")
    return 1
  fi

  echo "pnr: laying out $run"
  if ! flow "$work" "$@" > "$work/flow.log" 2>&1; then
    grep -m3 "ERROR" "$work/flow.log" || true
    echo "pnr: $run layout FAILED (see $work/flow.log)"
    failed+=("$run")
    return 1
  fi

  if [ "$abstract" = 1 ]; then
    # Write the abstract from the finished results. The flow's own
    # generate_abstract target would first lay the run out again, because a run
    # from a netlist has no canonicalized RTL for its synthesis target.
    if flow "$work" "$@" do-generate_abstract > "$work/abstract.log" 2>&1; then
      cp "$work/results/asap7/$run/base/$run"{.lef,_WC.lib,_BC.lib} "$abstracts/"
    else
      echo "pnr: $run abstract FAILED (see $work/abstract.log)"
      failed+=("$run")
      return 1
    fi
  fi
}

# Find the abstract of a lane or part. One laid out in another copy of the tree
# (a pnr folder named in HGM_PNR_FROM) is taken when it was made from the same
# RTL revision as this pass, or for a part from the same netlist, port budgets
# and timing constraints. Such a part keeps the floorplan settings of its own run. The
# source attributes name the copy's own path and are not compared.
take_abstract() {
  local macro="$1" netlists="$2" source theirs made same
  [ -f "$abstracts/$macro.lef" ] && return 0
  for source in ${HGM_PNR_FROM:-}; do
    theirs="$source/netlist/${netlists##*/}/$macro.v"
    [ -f "$source/abstract/$macro.lef" ] && [ -f "$source/$macro/revision" ] || continue
    made="$(cat "$source/$macro/revision")"
    same=0
    if [ -f "$netlists/$macro.v" ]; then
      [ -f "$theirs" ] && cmp -s <(grep -v '^ *(\*' "$netlists/$macro.v") <(grep -v '^ *(\*' "$theirs") ||
        continue
      cmp -s <(grep -v '^source ' "$netlists/$macro.sdc" 2>/dev/null) \
        <(grep -v '^source ' "${theirs%.v}.sdc" 2>/dev/null) || continue
      [[ "$made" =~ ^[0-9a-f]{40}$ ]] &&
        git -C "$root" diff --quiet "$made" HEAD -- syn/constraint.sdc 2>/dev/null && same=1
    fi
    if [ "$same" = 1 ] || [ "$made" = "$(cat "$pnr_dir/top/revision")" ]; then
      echo "pnr: taking the abstract of $macro from $source, made at ${made:0:10}"
      cp "$source/abstract/$macro"{.lef,_WC.lib,_BC.lib} "$abstracts/"
      return 0
    fi
  done
  return 1
}

for lane in "${lanes[@]}"; do
  [[ " ${selection[*]} " == *" $lane "* ]] || continue
  [ "$plan_only" = 1 ] && continue

  # Take a lane from its own RTL. It keeps to M6 like every run that is placed
  # as a macro.
  settings=(HGM_UNIT="$lane" HGM_UNIT_LIST="${lane_lists[$lane]}" HGM_PNR_MACRO_RUN=1)
  work="$pnr_dir/$lane"
  mkdir -p "$work"
  cells="$(flow "$work" "${settings[@]}" synth > "$work/synth.log" 2>&1 &&
    awk '$NF == "cells" {count = $1} END {print count + 0}' \
      "$work/reports/asap7/$lane/base/synth_stat.txt")" || cells=0
  if [ "$work/results/asap7/$lane/base/1_2_yosys.v" -nt "$started" ]; then
    revision > "$work/revision"
  fi
  lay_out "$lane" "$cells" 1 "${settings[@]}" || true
done

for unit in "${units[@]}"; do
  # Lay out the whole unit when it is selected, or else its selected runs
  wanted=()
  for run in "${selection[@]}"; do
    if [ "$run" = "$unit" ] || [ "${unit_of[$run]}" = "$unit" ]; then
      wanted+=("$run")
    fi
  done
  [ "${#wanted[@]}" -gt 0 ] || continue

  # Cut the unit's runs from the top netlist
  netlists="$pnr_dir/netlist/$unit"
  rm -rf "$netlists.new"
  if ! cut="$(python3 "$root/syn/pnr_netlist.py" "$top_netlist" "$top_elaborated" "$unit" \
    "u_${unit#hgm_}" "$netlists.new" --plan "$plan" --lanes "${lanes[*]}")"; then
    echo "pnr: $unit could not be cut from the top netlist"
    failed+=("$unit")
    continue
  fi
  mkdir -p "$netlists"
  for netlist in "$netlists.new"/*.v; do
    cmp -s "$netlist" "$netlists/${netlist##*/}" || mv "$netlist" "$netlists/"
  done
  rm -rf "$netlists.new"
  sed "s/^/pnr: plan /" <<< "$cut"

  # Budget the part ports from the timing of the whole unit before its parts
  # are laid out, with every lane placed from its abstract. The glue run places
  # the laid-out parts and times every path across their ports as assembled.
  parts=()
  unit_lanes=()
  budgeted=1
  while read -r name cells role macros; do
    if [ "$role" = part ] && { [[ " ${wanted[*]} " == *" $unit "* ]] || [[ " ${wanted[*]} " == *" $name "* ]]; }; then
      parts+=("$name")
    fi
    for macro in $macros; do
      [[ " ${lanes[*]} " == *" $macro "* ]] && unit_lanes+=("$macro")
    done
  done <<< "$cut"
  if [ "${#parts[@]}" -gt 0 ]; then
    budgeted=0
    all_parts="$(awk '$3 == "part" {print $1}' <<< "$cut" | xargs)"
    missing=()
    for lane in $(printf '%s\n' "${unit_lanes[@]}" | sort -u); do
      take_abstract "$lane" "$netlists" || missing+=("$lane")
    done
    if [ "${#missing[@]}" -gt 0 ]; then
      echo "pnr: the part budgets of $unit need the abstracts of ${missing[*]}"
    else
      echo "pnr: budgeting the part ports of $unit"
      glue_settings=(HGM_UNIT="${unit}_glue" HGM_PNR_NETLIST="$netlists/${unit}_glue.v"
        HGM_PNR_MACROS="$(printf '%s\n' "${unit_lanes[@]}" | sort -u | xargs)" HGM_PNR_ABSTRACTS="$abstracts")
      setting() {
        make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$pnr_dir/${unit}_glue" \
          "${glue_settings[@]}" "print-$1" | sed -n "s/^$1: //p"
      }
      rm -rf "$netlists.budget"
      mkdir -p "$netlists.budget"
      if CORNERS="$(setting CORNERS)" WC_LIB_FILES="$(setting WC_LIB_FILES)" BC_LIB_FILES="$(setting BC_LIB_FILES)" \
        HGM_LEFS="$(setting TECH_LEF) $(setting SC_LEF) $(setting ADDITIONAL_LEFS)" \
        HGM_NETLIST="$netlists/${unit}_glue.v $(for part in $all_parts; do printf '%s ' "$netlists/$part.v"; done)" \
        HGM_TOP="${unit}_glue" HGM_PARTS="$all_parts" HGM_SDC="$root/syn/constraint.sdc" \
        HGM_BUDGETS="$netlists.budget" openroad -no_init -no_splash -exit "$root/syn/part_budget.tcl" \
        > "$netlists.budget.log" 2>&1; then
        grep "^part_budget: .* \(ports\|slack\)" "$netlists.budget.log" | sed "s/^part_budget:/pnr:/"
        for budget in "$netlists.budget"/*.sdc; do
          cmp -s "$budget" "$netlists/${budget##*/}" || mv "$budget" "$netlists/"
        done
        budgeted=1
      else
        tail -5 "$netlists.budget.log"
        echo "pnr: the part budgets of $unit FAILED (see $netlists.budget.log)"
      fi
      rm -rf "$netlists.budget"
    fi
  fi

  # Stop at the plan and the budgets when asked
  [ "$plan_only" = 1 ] && continue

  while read -r name cells role macros; do
    if [[ " ${wanted[*]} " != *" $unit "* ]] && [[ " ${wanted[*]} " != *" $name "* ]]; then
      continue
    fi
    settings=(HGM_UNIT="$name" HGM_PNR_NETLIST="$netlists/$name.v")
    if [ "$role" = part ]; then
      if [ "$budgeted" = 0 ]; then
        failed+=("$name")
        continue
      fi
      settings+=(HGM_PNR_MACRO_RUN=1 HGM_PNR_SDC="$netlists/$name.sdc")
    fi
    missing=()
    for macro in $macros; do
      take_abstract "$macro" "$netlists" || missing+=("$macro")
    done
    if [ -n "$macros" ]; then
      settings+=(HGM_PNR_MACROS="$macros" HGM_PNR_ABSTRACTS="$abstracts")
    fi
    if [ "${#missing[@]}" -gt 0 ]; then
      echo "pnr: $name needs the abstracts of ${missing[*]}"
      failed+=("$name")
      continue
    fi
    mkdir -p "$pnr_dir/$name"
    if [ -f "$pnr_dir/top/revision" ]; then
      cp "$pnr_dir/top/revision" "$pnr_dir/$name/revision"
    else
      rm -f "$pnr_dir/$name/revision"
    fi
    lay_out "$name" "$cells" "$([ "$role" = part ] && echo 1 || echo 0)" "${settings[@]}" || true
  done <<< "$cut"
done
rm -f "$started"

if [ "$plan_only" = 1 ]; then
  [ "${#failed[@]}" -eq 0 ] || echo "pnr: FAILED ${failed[*]}"
  exit "$(( ${#failed[@]} > 0 ))"
fi

echo "pnr: checking every run of the plan"
status=0
bash "$root/syn/check_pnr.sh" "$pnr_dir" || status=1
if [ "${#failed[@]}" -gt 0 ]; then
  echo "pnr: FAILED ${failed[*]}"
  status=1
fi
exit "$status"
