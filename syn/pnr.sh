#!/usr/bin/env bash
# ASAP7 layout of single units
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: pnr.sh BUILD_DIR [UNIT...]" >&2
  exit 2
fi
build=$(realpath -m "$1")
shift
# Every unit instance of anf_top_ci, largest first so that the longest runs
# start early. The glue (slices and the two synchronizers) is not laid out on
# its own.
units=(anf_recov anf_bf anf_enc anf_chan anf_gc_move anf_recov_rebuild anf_gc
  anf_regs anf_dsched anf_map anf_stage anf_alloc anf_cmdq anf_dec_arb
  anf_read_arb)
if [ $# -gt 0 ]; then
  units=("$@")
fi
root=$(cd "$(dirname "$0")/.." && pwd)
machine_cores=$(nproc)
cores=${PNR_CORES:-2}
jobs=${PNR_JOBS:-$((machine_cores / cores > 0 ? machine_cores / cores : 1))}
memory_floor_gb=${PNR_MEMORY_GB:-10}
# Detailed routing of one unit peaks at 9 to 12 GB, and two runs at once were
# killed for memory on 24 GB, so routes take turns on more threads.
memory_total_gb=$(awk '/^MemTotal:/ {print int($2 / 1048576)}' /proc/meminfo)
route_jobs=${PNR_ROUTE_JOBS:-$((memory_total_gb / 16 > 0 ? memory_total_gb / 16 : 1))}
route_cores=${PNR_ROUTE_CORES:-$((machine_cores / 2 > cores ? machine_cores / 2 : cores))}
route_memory_gb=${PNR_ROUTE_MEMORY_GB:-14}
memory_wait_s=${PNR_MEMORY_WAIT:-7200}
steps=(synth floorplan place cts grt route finish)

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "pnr: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp

# Top parameters of a unit, by default the CI configuration. anf_dec_arb is
# sized by anf_top instead: three sources, one claim per recovery context of
# ANF_CFG_CI, and sources 0 and 1 as peers. The units whose cell count falls
# at the reduced size of ANF_CFG_LAYOUT are laid out at that size, because
# they are past 40,000 cells at the CI size. anf_stage, anf_enc, anf_bf and
# anf_recov are sized by their datapaths and stay at the CI size.
declare -A unit_params=(
  [anf_dec_arb]="SOURCES 3 CLAIMS 4 PEER_SOURCES 3"
  [anf_dsched]="CFG anf_pkg::ANF_CFG_LAYOUT"
  [anf_map]="CFG anf_pkg::ANF_CFG_LAYOUT"
  [anf_alloc]="CFG anf_pkg::ANF_CFG_LAYOUT"
  [anf_cmdq]="CFG anf_pkg::ANF_CFG_LAYOUT"
)
default_params="CFG anf_pkg::ANF_CFG_CI"

# Cells kept out of the layouts: the platform's list without the HB hold
# buffers. Every input of a unit is timed against a neighbour clock 55 ps
# after the clock port, while the flops of anf_recov_rebuild are clocked
# 350 to 440 ps after it at WC, so each input that loads a flop directly needs
# about 300 ps of hold delay, which took anf_recov_rebuild past the repair's
# buffer limit without the HB cells.
layout_dont_use="*x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*"

# Floorplan of a unit that does not route at the config's density, as
# semicolon-separated settings. anf_chan stopped in detailed routing with
# violations open at 40 and 0.55.
declare -A unit_floorplan=(
  [anf_chan]="CORE_UTILIZATION=25;PLACE_DENSITY=0.40"
)

# Override the table for every unit of this run
override=()
if [ -n "${PNR_CORE_UTILIZATION:-}" ]; then
  override+=(CORE_UTILIZATION="$PNR_CORE_UTILIZATION")
fi
if [ -n "${PNR_PLACE_DENSITY:-}" ]; then
  override+=(PLACE_DENSITY="$PNR_PLACE_DENSITY")
fi

# Wait until the machine has room for a layout step
wait_for_memory() {
  local floor=$1
  local waited=0
  local available
  while true; do
    available=$(awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo)
    if [ "$available" -ge "$floor" ]; then
      return 0
    fi
    if [ "$waited" -ge "$memory_wait_s" ]; then
      echo "pnr: only $available GB available after waiting $waited s, need $floor GB" >&2
      return 1
    fi
    if [ $((waited % 600)) -eq 0 ]; then
      echo "pnr: $available GB available, waiting for $floor GB"
    fi
    sleep 30
    waited=$((waited + 30))
  done
}

# Run one flow step, detailed routing in one of the route slots
run_step() {
  local step=$1
  shift
  if [ "$step" != route ]; then
    "$@" NUM_CORES="$cores" "$step"
    return
  fi
  local slot
  while true; do
    for ((slot = 0; slot < route_jobs; slot++)); do
      exec {lock}> "$build/.route_slot_$slot"
      if flock -n "$lock"; then
        local status=0
        if wait_for_memory "$route_memory_gb"; then
          "$@" NUM_CORES="$route_cores" "$step" || status=$?
        else
          status=1
        fi
        flock -u "$lock"
        exec {lock}>&-
        return "$status"
      fi
      exec {lock}>&-
    done
    sleep 30
  done
}

# Lay out one unit and leave PASS or FAIL in its result file
layout() {
  local unit=$1
  local work=$build/$unit
  local floorplan=()
  local step
  local start
  local begin
  local cells
  local utilization
  local die
  local result=FAIL
  mkdir -p "$work"
  rm -f "$work/result"
  IFS=';' read -r -a floorplan <<< "${unit_floorplan[$unit]:-}"
  floorplan+=("${override[@]}")
  local flow=(make --no-print-directory -C "$FLOW_HOME"
    DESIGN_CONFIG="$root/syn/config.mk"
    DONT_USE_CELLS="$layout_dont_use"
    WORK_HOME="$work"
    DESIGN_NAME="$unit"
    VERILOG_TOP_PARAMS="${unit_params[$unit]:-$default_params}")

  # Run the stock flow one step at a time, from RTL to the final layout
  echo "pnr: $unit (${unit_params[$unit]:-$default_params}) into $work ${floorplan[*]}"
  start=$(date +%s)
  for step in "${steps[@]}"; do
    if ! wait_for_memory "$memory_floor_gb"; then
      echo "$result" > "$work/result"
      return
    fi
    begin=$(date +%s)
    echo "pnr: $unit $step"
    if ! run_step "$step" "${flow[@]}" "${floorplan[@]}" >> "$work/flow.log" 2>&1; then
      echo "pnr: $unit $step failed after $(($(date +%s) - begin)) s, see $work/flow.log" >&2
      tail -20 "$work/flow.log" >&2
      echo "$result" > "$work/result"
      return
    fi
    echo "pnr: $unit $step done in $(($(date +%s) - begin)) s"

    # Report the size, and size the die of a unit by its ports
    if [ "$step" = synth ]; then
      local stat=$work/reports/asap7/$unit/base/synth_stat.txt
      cells=$(awk '$NF == "cells" && NF == 3 {count = $1} END {print count}' "$stat")
      echo "pnr: $unit has ${cells:-no} cells after synthesis"
      if [ -z "$cells" ]; then
        echo "pnr: $unit has no cell count in $stat" >&2
        echo "$result" > "$work/result"
        return
      fi

      # Give a unit whose ports do not fit around the die at its utilization
      # a square die just large enough for them, with pins on M4 and M6 at the
      # top and bottom and M5 and M7 at the sides. The pin placer keeps two
      # tracks per pin (0.096 um on M4 and M5, 0.128 um on M6 and M7), and 10%
      # of the edge is kept spare.
      utilization=$("${flow[@]}" "${floorplan[@]}" -s print-CORE_UTILIZATION \
        | sed 's/^CORE_UTILIZATION: //')
      die=$(awk -v util="$utilization" '
        /- port bits$/ {pins = $1}
        /Chip area for module/ {split($0, field, ":"); area = field[2]}
        END {
          core = sqrt(area / (util / 100)) + 2
          if (pins * 0.096 / 4 * 1.1 > core) {
            side = pins / (1 / 0.096 + 1 / 0.128) / 4 * 1.1
            printf "%d", (side > core ? side : core) + 1
          }
        }' "$stat")
      if [ -n "$die" ]; then
        floorplan+=(CORE_UTILIZATION= DIE_AREA="0 0 $die $die" CORE_AREA="1 1 $((die - 1)) $((die - 1))"
          IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7")
        echo "pnr: $unit gets a die of $die um by $die um for its ports, pins on M4 to M7"
      fi
    fi
  done
  echo "pnr: $unit flow done in $(($(date +%s) - start)) s"
  "${flow[@]}" "${floorplan[@]}" elapsed || true

  # Check routing, DRC and both corners from the flow's own reports
  if python3 "$root/syn/pnr_check.py" "$work" "$unit"; then
    result=PASS
  fi
  echo "$result" > "$work/result"
}

# Start each unit when a job slot and enough memory are free
echo "pnr: ${#units[@]} units, $jobs at a time on $cores threads each, $route_jobs route at a time on $route_cores"
running=()
for unit in "${units[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  wait_for_memory "$memory_floor_gb" || true
  mkdir -p "$build/$unit"
  layout "$unit" > >(tee "$build/$unit/pnr.log") 2>&1 &
  running+=("$unit")
  sleep 5
done
wait

# Summary of every unit of this run
status=0
for unit in "${running[@]}"; do
  result=$(cat "$build/$unit/result" 2>/dev/null || echo FAIL)
  echo "pnr: $unit $result"
  if [ "$result" != PASS ]; then
    status=1
  fi
done
exit "$status"
