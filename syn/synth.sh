#!/usr/bin/env bash
# ASAP7 synthesis and post-synthesis timing
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: synth.sh BUILD_DIR [TOP]" >&2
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

flow=(make --no-print-directory -C "$FLOW_HOME"
  DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$build"
  DESIGN_NAME="$top")
results=$build/results/asap7/$top/base
reports=$build/reports/asap7/$top/base
mkdir -p "$build"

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
