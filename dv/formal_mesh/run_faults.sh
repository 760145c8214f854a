#!/usr/bin/env bash
# Run proofs against the deliberate test bugs of one formal folder
set -u -o pipefail

cd "$(dirname "$0")/../.."
folder=${1:?usage: run_faults.sh <formal folder>}
build_root=${BUILD_ROOT:-build}/formal_faults
task_timeout=${TASK_TIMEOUT:-3600}
list="$folder/faults/faults.txt"
caught=0
missed=0

if [ ! -f "$list" ]; then
  echo "[FAIL] $list not found"
  exit 1
fi

while read -r patch sby_file task; do
  case "$patch" in '' | '#'*) continue ;; esac
  name=$(basename "$patch" .patch)
  copy="$build_root/$name"

  # Apply the bug to a copy of the sources
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy/"
  if ! patch -s -p1 -d "$copy" <"$folder/faults/$patch"; then
    echo "[FAIL] $name: patch does not apply"
    missed=$((missed + 1))
    continue
  fi

  # Expect the proof to fail
  echo "[run] $name against $sby_file $task"
  start=$SECONDS
  [ "$task" = - ] && task=""
  (cd "$copy" && timeout "$task_timeout" sby -f -d proof "$sby_file" $task >proof.log 2>&1)
  status=$(awk '{print $1}' "$copy/proof/status" 2>/dev/null)
  step=$(grep -o "Assert failed in [^ ]*\|BMC failed\|failed assertion[^ ]*\|at step [0-9]*\|in frame [0-9]*" "$copy/proof.log" | tail -n 1)
  if [ "$status" = FAIL ]; then
    caught=$((caught + 1))
    echo "[caught] $name (${step:-failed}, $((SECONDS - start)) s)"
  else
    missed=$((missed + 1))
    echo "[MISSED] $name (${status:-no status}, $((SECONDS - start)) s, log $copy/proof.log)"
  fi
done <"$list"

echo "$caught caught, $missed missed"
[ "$missed" -eq 0 ]
