#!/usr/bin/env bash
# Run every proof and fail unless each one passes
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=$(realpath -m "${1:-build/formal}")
task=${2:-ci}
mkdir -p "$out"
export TMPDIR=/tmp

proofs=(slots gate cas cam commit age)
failed=0
total=0
ran=0

# Read a setting of the task, which may be given for every task or for this one
setting() {
  awk -v name="$1" -v task="$task:" '$1 == name {print $2} $1 == task && $2 == name {print $3}' "$2" | tail -n 1
}

echo "formal: ${#proofs[@]} proofs, $task task, into $out"
for proof in "${proofs[@]}"; do
  sby_file=$here/$proof.sby

  # Skip a proof that has no run of this task
  if ! grep -q "^$task\$" "$sby_file"; then
    echo "formal: $proof has no $task run"
    continue
  fi
  ran=$((ran + 1))
  mode=$(setting mode "$sby_file")
  depth=$(setting depth "$sby_file")
  size=$(awk -v task="$task:" '$1 == task && $2 == "read_slang" {for (i = 3; i <= NF; i++) if ($i == "-G") print $(i + 1)}' "$sby_file" | paste -sd ' ')
  echo "formal: $proof, $mode to depth $depth${size:+ ($size)}"
  rm -rf "$out/$proof"
  (cd "$here" && /usr/bin/time -f "%U %S" -o "$out/$proof.time" timeout 1200 \
    sby -f "$sby_file" "$task" -d "$out/$proof" > "$out/$proof.log" 2>&1)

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
if [ "$ran" -eq 0 ]; then
  echo "formal: no proof has a $task run" >&2
  exit 1
fi
if [ "$failed" -ne 0 ]; then
  echo "formal: $failed of $ran proofs did not pass" >&2
  exit 1
fi
echo "formal: all $ran proofs pass"
