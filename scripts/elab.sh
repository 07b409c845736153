#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops and driver faults
set -euo pipefail

filelist=$1
top=$2
outdir=$3
mkdir -p "$outdir"
export TMPDIR=/tmp

# Read the file list relative to the repository root
sources=$(grep -v '^\s*#' "$filelist" | grep -v '^\s*$' | tr '\n' ' ')

echo "elab: $top from $filelist"
yosys -q -l "$outdir/$top.log" -p "
  read_slang -DSYNTHESIS $sources --top $top;
  hierarchy -check -top $top;
  proc;
  flatten;
  opt_clean;
  opt_dff -nodffe -nosdff;
  check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr t:\$aldff;
  stat
" >/dev/null
echo "elab: $top clean"
