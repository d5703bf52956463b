#!/usr/bin/env bash
# Yosys elaboration check
set -euo pipefail

build="$1"
out="$2"
params=""
if [ "$build" = "reduced" ]; then
  params="-G NUM_QUEUES=4 -G RB_SLOTS=64 -G NUM_TAGS=16 -G ACC_VECTORS=64 -G CSR_CHUNKS=16"
fi

# Expand the file lists into one list of sources
sources=$(bash syn/filelist.sh rtl/hgm_top.f)

echo "elab: reading the $build build"
export TMPDIR=/tmp
yosys -q -l "$out/elab_$build.log" -p "
  read_slang --top hgm_top $params $sources
  hierarchy -check -top hgm_top
  proc
  flatten
  opt_clean
  tee -o $out/latches_$build.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  select -assert-none a:init
  check -assert
  scc -select
  tee -o $out/loops_$build.txt select -list
  select -assert-none %
" || { echo "elab: $build build FAILED (see $out/elab_$build.log)"; exit 1; }
echo "elab: $build build clean"
