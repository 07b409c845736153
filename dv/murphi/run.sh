#!/bin/sh
# Check the map models with rumur
set -u

here=$(cd "$(dirname "$0")" && pwd)
work=${1:-${MODEL_BUILD_DIR:-$(mktemp -d)}}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}
status=0

if ! command -v rumur >/dev/null 2>&1; then
  echo "model: rumur not found (apt-get install rumur)" >&2
  exit 1
fi
mkdir -p "$work"

for model in anf_map_msg anf_map_pipe; do
  echo "model: building $model"
  if ! rumur --threads "$threads" --deadlock-detection stuck \
      --output "$work/$model.c" "$here/$model.m"; then
    echo "model: $model FAILED to translate" >&2
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$work/$model" "$work/$model.c" -lpthread; then
    echo "model: $model FAILED to compile" >&2
    status=1
    continue
  fi

  echo "model: checking $model (limit ${limit}s, log $work/$model.log)"
  start=$(date +%s)
  timeout "$limit" "$work/$model" >"$work/$model.log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  states=$(grep -E '^[[:space:]]*[0-9]+ states,' "$work/$model.log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ "$rc" -eq 124 ]; then
    echo "model: $model FAILED, no result within ${limit}s" >&2
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$work/$model.log"; then
    echo "model: $model FAILED after ${took}s, see $work/$model.log" >&2
    grep -A3 'error trace' "$work/$model.log" | head -n 6 >&2
    status=1
  else
    echo "model: $model passed in ${took}s ($states)"
  fi
done

exit $status
