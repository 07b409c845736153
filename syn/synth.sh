#!/usr/bin/env bash
# ASAP7 synthesis and post-synthesis timing
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: [SYNTH_BLACKBOXES=MODULES] synth.sh BUILD_DIR [TOP]" >&2
  exit 2
fi
build=$(realpath -m "$1")
top=${2:-anf_top}
root=$(cd "$(dirname "$0")/.." && pwd)

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "synth: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi

# Keep abc temporaries on a short path
export TMPDIR=/tmp

blackboxes=${SYNTH_BLACKBOXES:-}
flow=(make --no-print-directory -C "$FLOW_HOME"
  DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$build"
  DESIGN_NAME="$top"
  SYNTH_BLACKBOXES="$blackboxes")
results=$build/results/asap7/$top/base
reports=$build/reports/asap7/$top/base
mkdir -p "$build"

# A run with blackboxes stops at the Yosys netlist, because the flow cannot
# link the open instances. Given the blackboxes' timing models (ANF_MODELS,
# Liberty files written by an earlier run), it is buffered and timed against
# them with an abstract LEF view of each model.
if [ -n "$blackboxes" ]; then
  echo "synth: $top into $build, blackboxes $blackboxes"
  start=$(date +%s)
  "${flow[@]}" "$results/1_2_yosys.v"
  echo "synth: yosys done in $(($(date +%s) - start)) s"
  grep -A3 "Chip area for" "$reports/synth_stat.txt" | head -4 || true
  python3 "$root/syn/assemble.py" strip "$results/1_2_yosys.v" --out "$results/1_2_open.v"
  if [ -z "${ANF_MODELS:-}" ]; then
    echo "synth: netlist $results/1_2_open.v, not timed without ANF_MODELS"
    exit 0
  fi
  model_lefs=()
  for model in $ANF_MODELS; do
    lef=$results/model_${#model_lefs[@]}.lef
    python3 "$root/syn/model_lef.py" "$model" --out "$lef"
    model_lefs+=("$lef")
  done
  rm -f "$reports/summary.txt"
  status=0
  ANF_TOP=$top \
    ANF_REPORT_DIR=$reports \
    ANF_RESULT_DIR=$results \
    ANF_NETLIST=$results/1_2_open.v \
    ANF_SDC=$root/syn/constraint.sdc \
    ANF_LIB_FILES="$("${flow[@]}" -s print-LIB_FILES | sed 's/^LIB_FILES: //') $ANF_MODELS" \
    ANF_LEF_FILES="$("${flow[@]}" -s print-TECH_LEF | sed 's/^TECH_LEF: //') \
$("${flow[@]}" -s print-SC_LEF | sed 's/^SC_LEF: //') \
$("${flow[@]}" -s print-ADDITIONAL_LEFS | sed 's/^ADDITIONAL_LEFS: //') ${model_lefs[*]}" \
    openroad -no_init -exit "$root/syn/timing.tcl" 2>&1 | tee "$reports/timing.log" || status=$?
  echo "synth: finished in $(($(date +%s) - start)) s"
  if [ ! -s "$reports/summary.txt" ]; then
    echo "synth: timing did not run, see $reports/timing.log" >&2
    exit 1
  fi
  cat "$reports/summary.txt"
  exit "$status"
fi

# Run the flow's synthesis
echo "synth: $top into $build"
start=$(date +%s)
"${flow[@]}" synth
echo "synth: yosys and odb done in $(($(date +%s) - start)) s"
grep -A3 "Chip area for" "$reports/synth_stat.txt" | head -4 || true

# Time data pins at the slow corner
echo "synth: post-synthesis timing"
mkdir -p "$reports"
rm -f "$reports/summary.txt"
status=0
ANF_TOP=$top \
  ANF_REPORT_DIR=$reports \
  ANF_DB=$results/1_synth.odb \
  ANF_SDC=$root/syn/constraint.sdc \
  ANF_LIB_FILES=$("${flow[@]}" -s print-LIB_FILES | sed 's/^LIB_FILES: //') \
  openroad -no_init -exit "$root/syn/timing.tcl" 2>&1 | tee "$reports/timing.log" || status=$?
echo "synth: finished in $(($(date +%s) - start)) s"

# Report, and fail when timing did not run or did not close
if [ ! -s "$reports/summary.txt" ]; then
  echo "synth: timing did not run, see $reports/timing.log" >&2
  exit 1
fi
cat "$reports/summary.txt"
echo "synth: paths in $reports/unit_paths.txt and $reports/failing_endpoints.txt"
if [ "$status" -ne 0 ]; then
  echo "synth: setup fails at 1667 ps" >&2
fi
exit "$status"
