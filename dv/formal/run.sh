#!/usr/bin/env bash
# Run every proof and fail unless each one passes
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=$(realpath -m "${1:-build/formal}")
mkdir -p "$out"
export TMPDIR=/tmp

proofs=(slots gate cas cam)
failed=0
total=0

echo "formal: ${#proofs[@]} proofs into $out"
for proof in "${proofs[@]}"; do
  sby_file=$here/$proof.sby
  mode=$(awk '$1 == "mode" {print $2}' "$sby_file")
  depth=$(awk '$1 == "depth" {print $2}' "$sby_file")
  echo "formal: $proof, $mode to depth $depth"
  (cd "$here" && /usr/bin/time -f "%U %S" -o "$out/$proof.time" timeout 1200 \
    sby -f "$sby_file" -d "$out/$proof" > "$out/$proof.log" 2>&1)

  # Read the verdict, and the processor time of sby and its solvers
  status=$(awk '{print $1}' "$out/$proof/status" 2>/dev/null)
  seconds=$(awk 'END {printf "%d", $1 + $2 + 0.5}' "$out/$proof.time" 2>/dev/null)
  seconds=${seconds:-0}
  total=$((total + seconds))
  if [ "$status" = "PASS" ]; then
    echo "formal: $proof PASS ($mode, depth $depth, $seconds s processor time)"
  else
    echo "formal: $proof ${status:-ERROR} ($mode, depth $depth), see $out/$proof.log" >&2
    failed=$((failed + 1))
  fi
done

echo "formal: $total s processor time in all"
if [ "$failed" -ne 0 ]; then
  echo "formal: $failed of ${#proofs[@]} proofs did not pass" >&2
  exit 1
fi
echo "formal: all ${#proofs[@]} proofs pass"
