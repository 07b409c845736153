#!/usr/bin/env bash
# ASAP7 layout of single units at the CI size
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: pnr.sh BUILD_DIR [UNIT...]" >&2
  exit 2
fi
build=$(realpath -m "$1")
shift
# Every unit instance of anf_top_ci. The glue (slices and the two
# synchronizers) is not laid out on its own.
units=(anf_read_arb anf_dec_arb anf_recov_rebuild anf_regs anf_cmdq anf_map
  anf_alloc anf_gc anf_gc_move anf_dsched anf_enc anf_bf anf_recov anf_stage
  anf_chan)
if [ $# -gt 0 ]; then
  units=("$@")
fi
root=$(cd "$(dirname "$0")/.." && pwd)
cores=${PNR_CORES:-2}
memory_floor_gb=${PNR_MEMORY_GB:-8}
memory_wait_s=${PNR_MEMORY_WAIT:-1800}
max_cells=${PNR_MAX_CELLS:-40000}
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

# Top parameters of a unit, by default the CI configuration. anf_dec_arb is
# sized by anf_top instead: three sources, one claim per recovery context of
# ANF_CFG_CI, and sources 0 and 1 as peers.
declare -A unit_params=(
  [anf_dec_arb]="SOURCES 3 CLAIMS 4 PEER_SOURCES 3"
)
default_params="CFG anf_pkg::ANF_CFG_CI"

# Floorplan of a unit that does not route at the config's density.
# anf_chan stopped in detailed routing with violations open at 40 and 0.55.
declare -A unit_floorplan=(
  [anf_chan]="CORE_UTILIZATION=25 PLACE_DENSITY=0.40"
)

# Override the table for every unit of this run
override=()
if [ -n "${PNR_CORE_UTILIZATION:-}" ]; then
  override+=(CORE_UTILIZATION="$PNR_CORE_UTILIZATION")
fi
if [ -n "${PNR_PLACE_DENSITY:-}" ]; then
  override+=(PLACE_DENSITY="$PNR_PLACE_DENSITY")
fi

status=0
for unit in "${units[@]}"; do
  work=$build/$unit
  mkdir -p "$work"
  floorplan=(${unit_floorplan[$unit]:-} "${override[@]}")
  flow=(make --no-print-directory -C "$FLOW_HOME"
    DESIGN_CONFIG="$root/syn/config.mk"
    WORK_HOME="$work"
    DESIGN_NAME="$unit"
    NUM_CORES="$cores"
    VERILOG_TOP_PARAMS="${unit_params[$unit]:-$default_params}")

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
    if ! "${flow[@]}" "${floorplan[@]}" "$step" >> "$work/flow.log" 2>&1; then
      echo "pnr: $unit $step failed after $(($(date +%s) - begin)) s, see $work/flow.log" >&2
      tail -20 "$work/flow.log" >&2
      failed=1
      break
    fi
    echo "pnr: $unit $step done in $(($(date +%s) - begin)) s"

    # Stop a unit that is too large to lay out at the CI size
    if [ "$step" = synth ]; then
      stat=$work/reports/asap7/$unit/base/synth_stat.txt
      cells=$(awk '$NF == "cells" && NF == 3 {count = $1} END {print count}' "$stat")
      echo "pnr: $unit has ${cells:-no} cells after synthesis"
      if [ -z "$cells" ] || [ "$cells" -gt "$max_cells" ]; then
        echo "pnr: $unit not laid out, past $max_cells cells or no count" >&2
        failed=1
        break
      fi

      # Give a unit whose ports do not fit around the die at its utilization
      # a square die just large enough for them. The pin placer needs 0.096 um
      # of edge per pin at two tracks on M4 and M5, and 10% is kept spare.
      utilization=$("${flow[@]}" "${floorplan[@]}" -s print-CORE_UTILIZATION \
        | sed 's/^CORE_UTILIZATION: //')
      die=$(awk -v util="$utilization" '
        /- port bits$/ {pins = $1}
        /Chip area for module/ {split($0, field, ":"); area = field[2]}
        END {
          core = sqrt(area / (util / 100)) + 2
          side = pins * 0.096 / 4 * 1.1
          if (side > core) printf "%d", side + 1
        }' "$stat")
      if [ -n "$die" ]; then
        floorplan+=(CORE_UTILIZATION= DIE_AREA="0 0 $die $die" CORE_AREA="1 1 $((die - 1)) $((die - 1))")
        echo "pnr: $unit gets a die of $die um by $die um for its ports"
      fi
    fi
  done
  if [ "$failed" -ne 0 ]; then
    status=1
    continue
  fi
  echo "pnr: $unit flow done in $(($(date +%s) - start)) s"
  "${flow[@]}" "${floorplan[@]}" elapsed || true

  # Check routing, DRC and both corners from the flow's own reports
  if ! python3 "$root/syn/pnr_check.py" "$work" "$unit"; then
    status=1
  fi
done
exit "$status"
