#!/usr/bin/env bash
# Run each planted fault against the proof that must catch it
set -u -o pipefail

cd "$(dirname "$0")/../../.."
root=$(pwd)
build_root=${BUILD_ROOT:-build}/formal_faults
task_timeout=${TASK_TIMEOUT:-1800}
caught=0
missed=0

# Fault patch, proof file and the tasks it must fail
faults=(
  "credit_not_decremented cld_router credit packet"
  "lost_flit cld_router packet"
  "wrong_escape_port cld_router packet"
)

# Keep only the faults named in FAULTS, when it is set
if [ -n "${FAULTS:-}" ]; then
  kept=()
  for row in "${faults[@]}"; do
    for name in $FAULTS; do
      [ "${row%% *}" = "$name" ] && kept+=("$row")
    done
  done
  faults=("${kept[@]}")
  echo "[note] only $FAULTS"
fi

for row in "${faults[@]}"; do
  read -r fault proof tasks <<<"$row"
  copy="$build_root/$fault"
  rm -rf "$copy"
  mkdir -p "$copy"

  # Apply the fault to a copy of the sources
  cp -r "$root/rtl" "$root/dv" "$copy/"
  if ! patch -s -p1 -d "$copy" <"dv/formal/faults/$fault.patch"; then
    echo "[FAIL] $fault: patch does not apply"
    missed=$((missed + 1))
    continue
  fi

  # Run each task in the copy; none may pass. A bounded task must find a counterexample,
  # and an induction task must at least fail to close.
  for task in $tasks; do
    echo "[run] $fault against $proof/$task"
    start=$SECONDS
    (cd "$copy" && timeout "$task_timeout" sby -f -d "work_$task" "dv/formal/$proof.sby" "$task" \
      >"sby_$task.log" 2>&1)
    status=$(awk '{print $1}' "$copy/work_$task/status" 2>/dev/null)
    where=$(grep -m1 'failed assertion' "$copy/sby_$task.log" | sed 's/.*failed assertion //')
    if [ "$status" = FAIL ] || { [ "$status" = UNKNOWN ] && [ -n "$where" ]; }; then
      caught=$((caught + 1))
      echo "[caught] $fault $task: $status in $((SECONDS - start)) s at $where"
    else
      missed=$((missed + 1))
      echo "[FAIL] $fault $task not caught (${status:-no status}, $((SECONDS - start)) s)"
    fi
  done
done

echo "$caught caught, $missed missed"
[ "$missed" -eq 0 ]
