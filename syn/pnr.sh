#!/usr/bin/env bash
# ASAP7 layout of single units at the CI size
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: pnr.sh BUILD_DIR [UNIT...]" >&2
  exit 2
fi
build=$(realpath -m "$1")
shift
units=("${@:-anf_chan}")
root=$(cd "$(dirname "$0")/.." && pwd)

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "pnr: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp

status=0
for unit in "${units[@]}"; do
  work=$build/$unit
  mkdir -p "$work"

  # Run the stock flow from RTL to the final layout
  echo "pnr: $unit at the CI size into $work"
  start=$(date +%s)
  if ! make --no-print-directory -C "$FLOW_HOME" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work" \
    DESIGN_NAME="$unit" \
    VERILOG_TOP_PARAMS="CFG anf_pkg::ANF_CFG_CI" > "$work/flow.log" 2>&1; then
    echo "pnr: $unit flow failed after $(($(date +%s) - start)) s, see $work/flow.log" >&2
    tail -20 "$work/flow.log" >&2
    status=1
    continue
  fi
  echo "pnr: $unit flow done in $(($(date +%s) - start)) s"

  # Check routing, DRC and both corners from the flow's own reports
  if ! python3 "$root/syn/pnr_check.py" "$work" "$unit"; then
    status=1
  fi
done
exit "$status"
