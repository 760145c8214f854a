#!/usr/bin/env bash
# Run each planted fault against the proof that must catch it
set -u -o pipefail

cd "$(dirname "$0")/../../.."
root=$(pwd)
build_root=${BUILD_ROOT:-build}/formal_faults
task_timeout=${TASK_TIMEOUT:-1800}
bounded_depth=${FAULT_DEPTH:-8}
caught=0
missed=0
outside_passed=0

# Fault patch, proof file and its tasks, each named from the repository root without its
# extension. A proof file without tasks is given as "-". A task marked "~" assumes the lemma
# or invariant that the fault breaks, or checks nothing of the faulty part, so it is run for
# the record and its pass is not a miss.
faults=(
  "dv/formal/faults/lost_flit dv/formal/cld_router ~frame packet ~credit"
  "dv/formal/faults/wrong_escape_port dv/formal/cld_router ~frame ~packet ~credit"
  "dv/formal/faults/report_ignored dv/formal/cld_router ~frame ~packet ~credit"
  "dv/formal/faults/credit_not_decremented dv/formal/cld_router ~frame ~packet credit"
  "dv/formal/faults/switch_port_stale dv/formal/cld_router frame ~packet ~credit"
  "dv/formal/faults/credit_not_decremented dv/formal_units/cld_vc_alloc -"
  "dv/formal/faults/lost_flit dv/formal_units/cld_sw_alloc_xbar -"
  "dv/formal/faults/wrong_escape_port dv/formal_units/cld_route arrival"
  "dv/formal/faults/lookahead_class_swapped dv/formal_units/cld_route lookahead"
  "dv/formal/faults/lookahead_class_swapped dv/formal/cld_router ~frame packet ~credit"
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

# Keep only the tasks named in FAULT_TASKS, when it is set
only_tasks=${FAULT_TASKS:-}
[ -n "$only_tasks" ] && echo "[note] only the tasks $only_tasks"

# Name the source line of the assertion behind one miter output of abc
miter_line() {
  python3 - "$1" "$2" <<'PY'
import json, re, sys
model, output = sys.argv[1], int(sys.argv[2])
name = json.load(open(model + "/design_aiger.ywa"))["asserts"][output][-1]
text = open(model + "/design_prep.il").read()
match = re.search(r'attribute \\src "([^"]*)"\n(?:  attribute [^\n]*\n)*  cell \$(?:assert|check) [^\n]*' + re.escape(name[1:]) + r'\n', text)
print(re.match(r"[^:]*:[0-9]+", match.group(1)).group(0) if match else "assertion not named")
PY
}

# Name the step and assertion of a failed run from its log and work folder
failure_of() {
  local log=$1 work=$2 step line output
  step=$(grep -m1 -o -E "asserted in frame [0-9]+" "$log" | grep -o -E "[0-9]+$")
  output=$(grep -m1 -o -E "Output [0-9]+ of miter" "$log" | awk '{print $2}')
  if [ -n "$output" ]; then
    line=$(miter_line "$work/model" "$output")
  else
    step=$(grep -B3 -m1 "Assert failed in" "$log" | grep -o -E "in step [0-9]+" | grep -o -E "[0-9]+$")
    line=$(grep -m1 -o -E "Assert failed in [^ ]+ [^ ]+" "$log" | sed -E 's/.* //')
  fi
  echo "step ${step:-?}, ${line:-assertion not named}"
}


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

  # Write no trace of a failure, because the replay in yosys-smtbmc can take gigabytes and
  # minutes, and the failed assertion and its step are named without it
  sed -i 's/^\[options\]$/[options]\nvcd off/' "$copy/$proof.sby"

  # Run each task in the copy; none may pass
  # A bounded task must end in FAIL. An induction that does not close proves nothing either
  # way, because its counterexample need not be reachable, so the task is run again as a
  # bounded proof from reset with abc bmc3, and only a FAIL there counts as a catch.
  for task in $tasks; do
    outside=0
    if [ "${task#\~}" != "$task" ]; then
      outside=1
      task=${task#\~}
    fi
    if [ -n "$only_tasks" ] && ! [[ " $only_tasks " == *" $task "* ]]; then
      continue
    fi
    echo "[run] $fault against $proof/$task"
    start=$SECONDS
    task_arg=$task
    [ "$task" = - ] && task_arg=""
    # shellcheck disable=SC2086
    (cd "$copy" && timeout "$task_timeout" sby -f -d "work_$task" "$proof.sby" $task_arg \
      >"sby_$task.log" 2>&1)
    status=$(awk '{print $1}' "$copy/work_$task/status" 2>/dev/null)
    detail="$status in $((SECONDS - start)) s"
    log="$copy/sby_$task.log"
    work="$copy/work_$task"

    if [ "$status" = UNKNOWN ]; then
      echo "[note] $fault $task: induction undecided in $((SECONDS - start)) s, running it bounded to depth $bounded_depth"
      bounded_start=$SECONDS
      sed -E -e 's/^(([^ ]+: )?)mode prove/\1mode bmc/' \
        -e "s/^(([^ ]+: )?)depth [0-9]+/\\1depth $bounded_depth/" \
        -e 's/smtbmc [a-z]+/abc bmc3/' "$copy/$proof.sby" >"$copy/${proof}_bounded.sby"
      # shellcheck disable=SC2086
      (cd "$copy" && timeout "$task_timeout" sby -f -d "bounded_$task" "${proof}_bounded.sby" \
        $task_arg >"bounded_$task.log" 2>&1)
      status=$(awk '{print $1}' "$copy/bounded_$task/status" 2>/dev/null)
      detail="$detail, bounded ${status:-no status} in $((SECONDS - bounded_start)) s"
      log="$copy/bounded_$task.log"
      work="$copy/bounded_$task"
    fi

    if [ "$status" = FAIL ]; then
      caught=$((caught + 1))
      echo "[caught] $fault $task: $detail, $(failure_of "$log" "$work")"
    elif [ "$outside" -eq 1 ] && [ "$status" = PASS ] && [ "$log" != "$copy/bounded_$task.log" ]; then
      outside_passed=$((outside_passed + 1))
      echo "[passes] $fault $task, which does not check the faulty part ($detail)"
    else
      missed=$((missed + 1))
      echo "[FAIL] $fault $task not caught (${detail:-no status})"
    fi
  done
done

echo "$caught caught, $missed missed, $outside_passed passed outside their task"
[ "$missed" -eq 0 ]
