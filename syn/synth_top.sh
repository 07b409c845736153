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
units=(anf_regs anf_map anf_alloc anf_gc anf_gc_move anf_dsched anf_enc anf_bf
  anf_recov anf_stage anf_recov_rebuild)
channels=8

# Units listed in ANF_STUB_UNITS are assembled as empty shells with their
# ports only, so that the rest can be timed while one unit cannot be
# synthesized. Such a run always ends in failure.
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
glue_blackboxes="${units[*]} anf_chan"

# Synthesize one run: the glue, a unit, or a channel given as anf_chan:N
if [ "${2:-}" = --run ]; then
  run=$3
  unit=${run%%:*}
  params=()
  if [[ $run == stub:* ]]; then
    unit=${run#stub:}
    work=$build/units/$unit/results/asap7/$unit/base
    mkdir -p "$work"
    echo "synth_top: $unit as an empty shell"
    files=$("${flow[@]}" -s print-VERILOG_FILES | sed 's/^VERILOG_FILES: //')
    macros=$("${flow[@]}" -s print-ADDITIONAL_LIBS | sed 's/^ADDITIONAL_LIBS: //')
    yosys -q -l "$build/units/$unit.stub.log" -p "read_liberty -lib $macros; \
      read_slang -D SYNTHESIS -DANF_ASAP7_MACROS \
      --compat=vcs --ignore-assertions --top $unit $files; \
      hierarchy -top $unit; blackbox $unit; select =$unit; \
      write_verilog -noattr -blackboxes -selected $work/1_2_yosys.v"
    exit 0
  fi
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
  base=$work/results/asap7/$unit/base
  yosys_log=$work/logs/asap7/$unit/base/1_2_yosys.log

  # The glue stops at the Yosys netlist, because OpenROAD cannot read the
  # parameters that Yosys writes on blackbox instances. assemble.py drops them.
  target=synth
  finished=$base/1_synth.odb
  if [ "$run" = glue ]; then
    target=$base/1_2_yosys.v
    finished=$base/1_2_yosys.v
  fi

  # Keep a finished run when resuming
  if [ "${SYNTH_RESUME:-0}" = 1 ] && [ -s "$finished" ] \
    && grep -q "^End of script" "$yosys_log" 2>/dev/null; then
    echo "synth_top: $run kept from an earlier run"
    exit 0
  fi

  begin=$(date +%s)
  echo "synth_top: $run started"
  if "${flow[@]}" WORK_HOME="$work" DESIGN_NAME="$unit" "${params[@]}" "$target" \
    > "$work.log" 2>&1; then
    echo "synth_top: $run done in $(($(date +%s) - begin)) s"
    exit 0
  fi
  echo "synth_top: $run failed after $(($(date +%s) - begin)) s, see $work.log" >&2
  exit 1
fi

# Run the glue and the units, a few at a time
mkdir -p "$build/units"
start=$(date +%s)
for unit in "${stubs[@]}"; do
  bash "$0" "$build" --run "stub:$unit"
done
if ! printf '%s\n' glue "${runs[@]}" | xargs -P "$jobs" -n 1 bash "$0" "$build" --run; then
  echo "synth_top: a synthesis run failed" >&2
  exit 1
fi

# Assemble one netlist of the whole block
results=$build/results/asap7/anf_top/base
reports=$build/reports/asap7/anf_top/base
mkdir -p "$results" "$reports"
python3 "$root/syn/assemble.py" --build "$build" --channels "$channels" \
  --out "$results/anf_top.v" "${units[@]}"

# Time the assembled netlist at the slow corner
echo "synth_top: timing the assembled netlist"
rm -f "$reports/summary.txt"
timing_status=0
ANF_TOP=anf_top \
  ANF_REPORT_DIR=$reports \
  ANF_NETLIST=$results/anf_top.v \
  ANF_SDC=$root/syn/constraint.sdc \
  ANF_LIB_FILES=$("${flow[@]}" -s print-LIB_FILES | sed 's/^LIB_FILES: //') \
  ANF_LEF_FILES="$("${flow[@]}" -s print-TECH_LEF | sed 's/^TECH_LEF: //') \
$("${flow[@]}" -s print-SC_LEF | sed 's/^SC_LEF: //') \
$("${flow[@]}" -s print-ADDITIONAL_LEFS | sed 's/^ADDITIONAL_LEFS: //')" \
  openroad -no_init -exit "$root/syn/timing.tcl" 2>&1 | tee "$reports/timing.log" \
  || timing_status=$?
echo "synth_top: finished in $(($(date +%s) - start)) s"

# Report, and fail when timing did not run or did not close
if [ ! -s "$reports/summary.txt" ] || [ ! -s "$reports/census.txt" ]; then
  echo "synth_top: timing did not run, see $reports/timing.log" >&2
  exit 1
fi
echo "synth_top: netlist $results/anf_top.v"
echo "synth_top: paths in $reports/unit_pairs.txt, $reports/unit_paths.txt and $reports/failing_endpoints.txt"

# List every run with its size, time and memory
report_status=0
python3 "$root/syn/synth_report.py" "$build" > "$reports/runs.txt" || report_status=$?
cat "$reports/runs.txt"
if [ "$report_status" -ne 0 ]; then
  echo "synth_top: a run's log or report is missing" >&2
fi
if [ "$timing_status" -ne 0 ]; then
  echo "synth_top: setup fails at 1667 ps" >&2
fi
if [ ${#stubs[@]} -gt 0 ]; then
  echo "synth_top: INCOMPLETE, not synthesized and not timed: ${stubs[*]}" >&2
  exit 1
fi
if [ "$report_status" -ne 0 ]; then
  exit 1
fi
exit "$timing_status"
