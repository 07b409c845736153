#!/usr/bin/env bash
# Setup timing of synthesized netlists in OpenSTA
set -euo pipefail

usage="usage: sta.sh REPORT TOP [--model LIBERTY]... NETLIST..."
if [ $# -lt 3 ]; then
  echo "$usage" >&2
  exit 2
fi
report=$(realpath -m "$1")
top=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "sta: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi

# Split models from netlists
models=()
netlists=()
while [ $# -gt 0 ]; do
  if [ "$1" = --model ]; then
    models+=("$(realpath "$2")")
    shift 2
  else
    netlists+=("$(realpath "$1")")
    shift
  fi
done
if [ ${#netlists[@]} -eq 0 ]; then
  echo "$usage" >&2
  exit 2
fi

# Take the slow-corner cell and RAM libraries from the flow
libs=$(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
  CORNER=WC -s print-LIB_FILES | sed 's/^LIB_FILES: //')

# Time, then check the report
mkdir -p "$(dirname "$report")"
rm -f "$report"
echo "sta: $top from ${netlists[*]}${models[*]:+ with models ${models[*]}}"
ANF_TOP=$top \
  ANF_REPORT=$report \
  ANF_LIB_FILES=$libs \
  ANF_MODEL_FILES="${models[*]}" \
  ANF_NETLISTS="${netlists[*]}" \
  ANF_SDC=$root/syn/constraint.sdc \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" 2>&1 \
  | { grep -v "STA-1212\|^Warning 1212" || true; } | tee "${report%.*}.log"
python3 "$root/syn/sta_check.py" "$report"
