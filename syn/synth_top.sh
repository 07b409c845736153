#!/usr/bin/env bash
# ASAP7 synthesis of the whole block by units, and timing of the assembled netlist
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: synth_top.sh BUILD_DIR" >&2
  exit 2
fi
build=$(realpath -m "$1")
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${SYNTH_JOBS:-2}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "synth_top: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp

# Units synthesized on their own. anf_cmdq stays in the glue run, because a
# module with type parameters cannot be a blackbox there. Every channel is its
# own run, because CHANNEL sets the phase of its data-out frame.
# anf_recov holds three anf_ms, which are synthesized once on their own and
# timed inside it through their model, because anf_recov as a whole does not
# finish in Yosys.
units=(anf_ms anf_dsched anf_regs anf_map anf_alloc anf_gc anf_gc_move anf_enc
  anf_bf anf_recov anf_stage anf_recov_rebuild)
glue_units=(anf_regs anf_map anf_alloc anf_gc anf_gc_move anf_dsched anf_enc
  anf_bf anf_recov anf_stage anf_recov_rebuild)
inner_unit=anf_ms
outer_unit=anf_recov
channels=8

# Units listed in ANF_STUB_UNITS are left as empty shells with their ports
# only, so that the other units can be synthesized and timed on their own
# while one cannot. Such a run always ends in failure.
stubs=(${ANF_STUB_UNITS:-})
runs=()
for unit in "${units[@]}"; do
  if [[ " ${stubs[*]} " != *" $unit "* ]]; then
    runs+=("$unit")
  fi
done
for channel in $(seq 0 $((channels - 1))); do
  runs+=("anf_chan:$channel")
done

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk")
glue_blackboxes="${glue_units[*]} anf_chan"
libs=$("${flow[@]}" -s print-LIB_FILES | sed 's/^LIB_FILES: //')
lefs="$("${flow[@]}" -s print-TECH_LEF | sed 's/^TECH_LEF: //') \
$("${flow[@]}" -s print-SC_LEF | sed 's/^SC_LEF: //') \
$("${flow[@]}" -s print-ADDITIONAL_LEFS | sed 's/^ADDITIONAL_LEFS: //')"

# Synthesize one run: the glue, a unit, or a channel given as anf_chan:N
if [ "${2:-}" = --run ]; then
  run=$3
  unit=${run%%:*}
  params=()
  if [ "$run" = glue ]; then
    work=$build/glue
    unit=anf_top
    params=(SYNTH_BLACKBOXES="$glue_blackboxes")
  elif [[ $run == *:* ]]; then
    work=$build/units/${unit}_ch${run##*:}
    params=(VERILOG_TOP_PARAMS="CHANNEL ${run##*:}")
  else
    work=$build/units/$unit
  fi
  if [ "$unit" = "$outer_unit" ]; then
    params=(SYNTH_BLACKBOXES="$inner_unit")
  fi
  base=$work/results/asap7/$unit/base
  reports=$work/reports/asap7/$unit/base
  yosys_log=$work/logs/asap7/$unit/base/1_2_yosys.log

  # The glue stops at the Yosys netlist, because OpenROAD cannot read the
  # parameters that Yosys writes on blackbox instances. assemble.py drops them.
  # A unit ends with its buffered netlist and timing model.
  target=synth
  finished=$base/model.lib
  if [ "$run" = glue ]; then
    target=$base/1_2_yosys.v
    finished=$base/1_2_yosys.v
  elif [ "$unit" = "$outer_unit" ]; then
    target=$base/1_2_yosys.v
  fi

  # Time a unit again from its earlier Yosys result, or keep a finished run
  # when resuming
  retime=${SYNTH_RETIME:-0}
  if [ "$run" = glue ]; then
    retime=0
  fi
  if [ "$retime" = 1 ]; then
    yosys_result=$base/1_synth.odb
    if [ "$unit" = "$outer_unit" ]; then
      yosys_result=$base/1_2_yosys.v
    fi
    if [ ! -s "$yosys_result" ] || ! grep -q "^End of script" "$yosys_log" 2>/dev/null; then
      echo "synth_top: $run has no finished Yosys result to time again" >&2
      touch "$work.failed"
      exit 1
    fi
  elif [ "${SYNTH_RESUME:-0}" = 1 ] && [ -s "$finished" ] \
    && grep -q "^End of script" "$yosys_log" 2>/dev/null; then
    echo "synth_top: $run kept from an earlier run"
    touch "$work.done"
    exit 0
  fi

  begin=$(date +%s)
  mkdir -p "$(dirname "$work")"
  echo "synth_top: $run started"
  rm -f "$work.failed" "$work.done"
  if [ "$retime" = 1 ]; then
    echo "synth_top: $run timed again from $yosys_result" > "$work.log"
    rm -f "$base/model.lib" "$base/buffered.v" "$reports/summary.txt"
  elif ! "${flow[@]}" WORK_HOME="$work" DESIGN_NAME="$unit" "${params[@]}" "$target" \
    > "$work.log" 2>&1; then
    echo "synth_top: $run failed after $(($(date +%s) - begin)) s, see $work.log" >&2
    touch "$work.failed"
    exit 1
  fi
  if [ "$run" = glue ]; then
    echo "synth_top: $run done in $(($(date +%s) - begin)) s"
    touch "$work.done"
    exit 0
  fi

  # Buffer and time the unit, and write its model. A unit that misses
  # timing still gives its model, so that the block report shows the paths.
  model_name=$unit
  if [[ $run == *:* ]]; then
    model_name=${unit}_ch${run##*:}
  fi
  if [ "$unit" = "$outer_unit" ]; then
    # Wait for this build's model of the inner unit, then buffer against it
    inner=$build/units/$inner_unit
    inner_model=$inner/results/asap7/$inner_unit/base/model.lib
    while [ ! -e "$inner.done" ]; do
      if [ -e "$inner.failed" ]; then
        echo "synth_top: $run has no model of $inner_unit, see $inner.log" >&2
        touch "$work.failed"
        exit 1
      fi
      sleep 30
    done
    python3 "$root/syn/assemble.py" strip "$base/1_2_yosys.v" --out "$base/1_2_open.v" \
      >> "$work.log" 2>&1
    python3 "$root/syn/model_lef.py" "$inner_model" --out "$base/model_$inner_unit.lef" \
      >> "$work.log" 2>&1
    ANF_TOP=$unit \
      ANF_MODEL_NAME=$model_name \
      ANF_REPORT_DIR=$reports \
      ANF_RESULT_DIR=$base \
      ANF_NETLIST=$base/1_2_open.v \
      ANF_SDC=$root/syn/constraint.sdc \
      ANF_LIB_FILES="$libs $inner_model" \
      ANF_LEF_FILES="$lefs $base/model_$inner_unit.lef" \
      openroad -no_init -exit "$root/syn/timing.tcl" >> "$work.log" 2>&1 || true
  else
    ANF_TOP=$unit \
      ANF_MODEL_NAME=$model_name \
      ANF_REPORT_DIR=$reports \
      ANF_DB=$base/1_synth.odb \
      ANF_SDC=$root/syn/constraint.sdc \
      ANF_LIB_FILES="$libs" \
      openroad -no_init -exit "$root/syn/timing.tcl" >> "$work.log" 2>&1 || true
  fi
  if [ ! -s "$base/model.lib" ] || [ ! -s "$reports/summary.txt" ]; then
    echo "synth_top: $run timing failed after $(($(date +%s) - begin)) s, see $work.log" >&2
    touch "$work.failed"
    exit 1
  fi
  echo "synth_top: $run done in $(($(date +%s) - begin)) s," \
    "$(grep worst_setup_slack_ps "$reports/summary.txt")"
  touch "$work.done"
  exit 0
fi

# Run the glue and the units, a few at a time
mkdir -p "$build/units"
start=$(date +%s)
if ! printf '%s\n' glue "${runs[@]}" | xargs -P "$jobs" -n 1 bash "$0" "$build" --run; then
  echo "synth_top: a synthesis run failed" >&2
  exit 1
fi

# An empty shell has no timing model, so nothing past the units is timed
if [ ${#stubs[@]} -gt 0 ]; then
  python3 "$root/syn/synth_report.py" "$build" || true
  echo "synth_top: INCOMPLETE, not synthesized and the block not timed: ${stubs[*]}" >&2
  exit 1
fi

# Buffer the glue against the unit models
results=$build/results/asap7/anf_top/base
reports=$build/reports/asap7/anf_top/base
mkdir -p "$results" "$reports"
python3 "$root/syn/assemble.py" glue --build "$build" --channels "$channels" \
  --out "$results/glue_open.v"
models=()
model_lefs=()
for run in "${glue_units[@]}" $(seq -f "anf_chan_ch%g" 0 $((channels - 1))); do
  top=${run%_ch*}
  model=$build/units/$run/results/asap7/$top/base/model.lib
  lef=$results/model_$run.lef
  python3 "$root/syn/model_lef.py" "$model" --out "$lef"
  models+=("$model")
  model_lefs+=("$lef")
done
echo "synth_top: buffering the glue"
rm -f "$reports/summary.txt"
ANF_TOP=anf_top \
  ANF_BUFFER_PORTS=0 \
  ANF_REPORT_DIR=$reports \
  ANF_RESULT_DIR=$results \
  ANF_NETLIST=$results/glue_open.v \
  ANF_SDC=$root/syn/constraint.sdc \
  ANF_LIB_FILES="$libs ${models[*]}" \
  ANF_LEF_FILES="$lefs ${model_lefs[*]}" \
  openroad -no_init -exit "$root/syn/timing.tcl" > "$reports/glue_timing.log" 2>&1 || true
if [ ! -s "$results/buffered.v" ] || [ ! -s "$reports/census.txt" ]; then
  echo "synth_top: the glue was not buffered, see $reports/glue_timing.log" >&2
  exit 1
fi

# Time the glue with the unit models in OpenSTA
timing_status=0
model_args=()
for model in "${models[@]}"; do
  model_args+=(--model "$model")
done
bash "$root/syn/sta.sh" "$reports/sta_hier.txt" anf_top "${model_args[@]}" \
  "$results/buffered.v" || timing_status=1

# Time the flat netlist of the block in OpenSTA, unless it does not fit
if [ "${SYNTH_FLAT:-1}" = 1 ]; then
  python3 "$root/syn/assemble.py" block --build "$build" --channels "$channels" \
    --glue "$results/buffered.v" --out "$results/anf_top.v" "${units[@]}"
  bash "$root/syn/sta.sh" "$reports/sta_flat.txt" anf_top "$results/anf_top.v" \
    || timing_status=1
fi
echo "synth_top: finished in $(($(date +%s) - start)) s"

# List every run with its size, time and memory
report_status=0
python3 "$root/syn/synth_report.py" "$build" > "$reports/runs.txt" || report_status=$?
cat "$reports/runs.txt"
if [ "$report_status" -ne 0 ]; then
  echo "synth_top: a run's log or report is missing, or a unit misses 1667 ps" >&2
fi
if [ "$timing_status" -ne 0 ]; then
  echo "synth_top: setup fails at 1667 ps or a timing report failed its check" >&2
fi
if [ "${SYNTH_FLAT:-1}" != 1 ]; then
  echo "synth_top: INCOMPLETE, the flat netlist was not timed (SYNTH_FLAT=0)" >&2
  exit 1
fi
if [ "$report_status" -ne 0 ]; then
  exit 1
fi
exit "$timing_status"
