#!/usr/bin/env bash
# ASAP7 layout of single units at the CI size
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: pnr.sh BUILD_DIR [UNIT...]" >&2
  exit 2
fi
build=$(realpath -m "$1")
shift
units=(anf_read_arb anf_chan)
if [ $# -gt 0 ]; then
  units=("$@")
fi
root=$(cd "$(dirname "$0")/.." && pwd)
cores=${PNR_CORES:-2}
memory_floor_gb=${PNR_MEMORY_GB:-8}
memory_wait_s=${PNR_MEMORY_WAIT:-1800}
steps=(synth floorplan place cts grt route finish)

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "pnr: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp

# Wait until the machine has room for a layout step. Detailed routing of
# anf_chan peaks above 5 GB, and the machine is shared with other builds.
wait_for_memory() {
  local waited=0
  local available
  while true; do
    available=$(awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo)
    if [ "$available" -ge "$memory_floor_gb" ]; then
      return 0
    fi
    if [ "$waited" -ge "$memory_wait_s" ]; then
      echo "pnr: only $available GB available after waiting $waited s, need $memory_floor_gb GB" >&2
      return 1
    fi
    echo "pnr: $available GB available, waiting for $memory_floor_gb GB"
    sleep 30
    waited=$((waited + 30))
  done
}

status=0
# Lower the floorplan density of a unit that does not route at the config's
floorplan=()
if [ -n "${PNR_CORE_UTILIZATION:-}" ]; then
  floorplan+=(CORE_UTILIZATION="$PNR_CORE_UTILIZATION")
fi
if [ -n "${PNR_PLACE_DENSITY:-}" ]; then
  floorplan+=(PLACE_DENSITY="$PNR_PLACE_DENSITY")
fi

for unit in "${units[@]}"; do
  work=$build/$unit
  mkdir -p "$work"
  flow=(make --no-print-directory -C "$FLOW_HOME"
    DESIGN_CONFIG="$root/syn/config.mk"
    WORK_HOME="$work"
    DESIGN_NAME="$unit"
    NUM_CORES="$cores"
    VERILOG_TOP_PARAMS="CFG anf_pkg::ANF_CFG_CI"
    "${floorplan[@]}")

  # Run the stock flow one step at a time, from RTL to the final layout
  echo "pnr: $unit at the CI size into $work ${floorplan[*]}"
  start=$(date +%s)
  failed=0
  for step in "${steps[@]}"; do
    if ! wait_for_memory; then
      failed=1
      break
    fi
    begin=$(date +%s)
    echo "pnr: $unit $step"
    if ! "${flow[@]}" "$step" >> "$work/flow.log" 2>&1; then
      echo "pnr: $unit $step failed after $(($(date +%s) - begin)) s, see $work/flow.log" >&2
      tail -20 "$work/flow.log" >&2
      failed=1
      break
    fi
    echo "pnr: $unit $step done in $(($(date +%s) - begin)) s"
  done
  if [ "$failed" -ne 0 ]; then
    status=1
    continue
  fi
  echo "pnr: $unit flow done in $(($(date +%s) - start)) s"
  "${flow[@]}" elapsed || true

  # Check routing, DRC and both corners from the flow's own reports
  if ! python3 "$root/syn/pnr_check.py" "$work" "$unit"; then
    status=1
  fi
done
exit "$status"
