#!/usr/bin/env bash
# Run each planted fault against the proof that must catch it
set -u -o pipefail

cd "$(dirname "$0")/../../.."
root=$(pwd)
build_root=${BUILD_ROOT:-build}/formal_faults
task_timeout=${TASK_TIMEOUT:-1800}
caught=0
missed=0
outside_passed=0

# Fault patch, proof file and its tasks, each named from the repository root without its
# extension. A proof file without tasks is given as "-". A task marked "~" does not check the
# faulty part, so it is run for the record and its pass is not a miss.
faults=(
  "dv/formal/faults/credit_not_decremented dv/formal/cld_router credit ~packet"
  "dv/formal/faults/lost_flit dv/formal/cld_router ~credit packet"
  "dv/formal/faults/wrong_escape_port dv/formal/cld_router ~credit packet"
  "dv/formal/faults/report_ignored dv/formal/cld_router ~credit packet"
  "dv/formal/faults/credit_not_decremented dv/formal_units/cld_vc_alloc -"
  "dv/formal/faults/lost_flit dv/formal_units/cld_sw_alloc_xbar -"
  "dv/formal/faults/wrong_escape_port dv/formal_units/cld_route arrival"
  "dv/formal/faults/report_ignored dv/formal_units/cld_vc_alloc -"
  "dv/formal_units/faults/flit_lost dv/formal_units/cld_input_unit -"
)

# Keep only the faults named in FAULTS, when it is set
if [ -n "${FAULTS:-}" ]; then
  kept=()
  for row in "${faults[@]}"; do
    fault=${row%% *}
    for name in $FAULTS; do
      [ "$(basename "$fault")" = "$name" ] && kept+=("$row")
    done
  done
  faults=("${kept[@]}")
  echo "[note] only $FAULTS"
fi

# Keep only the proofs of one folder, when FAULT_FOLDER is set
if [ -n "${FAULT_FOLDER:-}" ]; then
  kept=()
  for row in "${faults[@]}"; do
    read -r _ proof _ <<<"$row"
    [ "$(dirname "$proof")" = "${FAULT_FOLDER%/}" ] && kept+=("$row")
  done
  faults=("${kept[@]}")
  echo "[note] only the proofs of $FAULT_FOLDER"
fi

for row in "${faults[@]}"; do
  read -r patch_file proof tasks <<<"$row"
  fault=$(basename "$patch_file")
  copy="$build_root/$fault-$(basename "$proof")"
  rm -rf "$copy"
  mkdir -p "$copy"

  # Apply the fault to a copy of the sources
  cp -r "$root/rtl" "$root/dv" "$copy/"
  if ! patch -s -p1 -d "$copy" <"$patch_file.patch"; then
    echo "[FAIL] $fault: patch does not apply"
    missed=$((missed + 1))
    continue
  fi

  # Run each task in the copy; none may pass. A bounded task must find a counterexample,
  # and an induction task must at least fail to close.
  for task in $tasks; do
    outside=0
    if [ "${task#\~}" != "$task" ]; then
      outside=1
      task=${task#\~}
    fi
    echo "[run] $fault against $proof/$task"
    start=$SECONDS
    task_arg=$task
    [ "$task" = - ] && task_arg=""
    # shellcheck disable=SC2086
    (cd "$copy" && timeout "$task_timeout" sby -f -d "work_$task" "$proof.sby" $task_arg \
      >"sby_$task.log" 2>&1)
    status=$(awk '{print $1}' "$copy/work_$task/status" 2>/dev/null)
    where=$(grep -m1 'failed assertion' "$copy/sby_$task.log" | sed 's/.*failed assertion //')
    seconds=$((SECONDS - start))
    if [ "$status" = FAIL ] || { [ "$status" = UNKNOWN ] && [ -n "$where" ]; }; then
      caught=$((caught + 1))
      echo "[caught] $fault $task: $status in $seconds s at $where"
    elif [ "$outside" -eq 1 ] && [ "$status" = PASS ]; then
      outside_passed=$((outside_passed + 1))
      echo "[passes] $fault $task, which does not check the faulty part ($seconds s)"
    else
      missed=$((missed + 1))
      echo "[FAIL] $fault $task not caught (${status:-no status}, $seconds s)"
    fi
  done
done

echo "$caught caught, $missed missed, $outside_passed passed outside their task"
[ "$missed" -eq 0 ]
