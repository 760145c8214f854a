#!/usr/bin/env bash
# Run every proof and harness simulation of the formal folders
set -u -o pipefail

cd "$(dirname "$0")/../.."
build_root=${BUILD_ROOT:-build}/formal
jobs=${FORMAL_JOBS:-$(nproc)}
task_timeout=${TASK_TIMEOUT:-1200}
sim_timeout=${SIM_TIMEOUT:-600}
# Compile the simulations and their runtime at -O1, which builds much faster than the default -Os
opt_level=${OPT_FAST:--O1}
mkdir -p "$build_root"
passed=0
failed=0
total_start=$SECONDS

# Record one result
report() {
  local name=$1 status=$2 detail=$3
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "[pass] $name ($detail)"
  else
    failed=$((failed + 1))
    echo "[FAIL] $name ($detail)"
  fi
}

# Check the tools
for tool in sby yosys verilator timeout; do
  if ! command -v "$tool" >/dev/null; then
    report "$tool" fail "not found"
  fi
done

# Run one proof task and leave its result in its folder
run_task() {
  local sby_file=$1 task=$2 dir=$3 log=$4
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$task_timeout" sby -f -d "$dir" "$sby_file" $task >"$log" 2>&1
  echo $((SECONDS - start)) >"$dir.seconds"
}

# Build and run one harness simulation and leave its result in its folder
run_sim() {
  local sim_dir=$1 file_list=$2 top=$3
  shift 3
  local start=$SECONDS rc=0
  mkdir -p "$sim_dir"
  rm -f "$sim_dir/result"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --build-jobs 1 -MAKEFLAGS "OPT_FAST=$opt_level OPT_SLOW=$opt_level OPT_GLOBAL=$opt_level" \
      -f "$file_list" --top-module "$top" -Mdir "$sim_dir" -o Vtb \
      >"$sim_dir/build.log" 2>&1; then
    echo "build, log $sim_dir/build.log" >"$sim_dir/result"
    return
  fi
  timeout "$sim_timeout" "$sim_dir/Vtb" +verilator+seed+1 "$@" >"$sim_dir/run.log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ] && tail -n 5 "$sim_dir/run.log" | grep -qw PASS &&
      ! grep -q "%Error" "$sim_dir/run.log"; then
    echo "pass $((SECONDS - start)) s" >"$sim_dir/result"
  else
    echo "exit $rc, log $sim_dir/run.log" >"$sim_dir/result"
  fi
}

# Wait for a free core
wait_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# Collect the proof folders
folders=(dv/formal)
for folder in dv/formal_*/; do
  [ -d "$folder" ] && folders+=("${folder%/}")
done

# Start every task of every proof file, at most FORMAL_JOBS jobs at a time
names=()
dirs=()
for folder in "${folders[@]}"; do
  group=$(basename "$folder")
  shopt -s nullglob
  sby_files=("$folder"/*.sby)
  shopt -u nullglob
  if [ ${#sby_files[@]} -eq 0 ] && [ ! -f "$folder/sim.txt" ]; then
    report "$group" fail "no proof and no sim.txt"
    continue
  fi
  for sby_file in "${sby_files[@]}"; do
    base=$(basename "$sby_file" .sby)
    if grep -q '^\[tasks\]' "$sby_file"; then
      tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^#/d;/^$/d;p}' "$sby_file" | awk '{print $1}')
      if [ -z "$tasks" ]; then
        report "$group/$base" fail "empty [tasks] section"
        continue
      fi
    else
      tasks=-
    fi
    for task in $tasks; do
      if [ "$task" = - ]; then
        name="$group/$base"
        dir="$build_root/$group/$base"
        task=""
      else
        name="$group/$base/$task"
        dir="$build_root/$group/${base}_$task"
      fi
      mkdir -p "$build_root/$group"
      rm -rf "$dir" "$dir.seconds"
      wait_slot
      echo "[run] $name"
      run_task "$sby_file" "$task" "$dir" "$dir.log" &
      names+=("$name")
      dirs+=("$dir")
    done
  done
done

# Start the simulations in the same pool
# Each simulation build takes one core beside the proofs rather than waiting for all of them,
# because the C++ compiler of the mesh harness takes about as long as the longest proof.
sim_names=()
sim_dirs=()
for folder in "${folders[@]}"; do
  [ -f "$folder/sim.txt" ] || continue
  group=$(basename "$folder")
  while read -r top file_list plusargs <&3; do
    case "$top" in
      '' | '#'*) continue ;;
    esac
    if [ -z "${file_list:-}" ]; then
      report "$group/sim.txt" fail "line without a file list: $top"
      continue
    fi
    if [ ! -f "$folder/$file_list" ]; then
      report "$group/sim/$top" fail "file list $folder/$file_list not found"
      continue
    fi
    wait_slot
    echo "[build] $group/$top${plusargs:+ $plusargs}"
    # shellcheck disable=SC2086
    run_sim "$build_root/$group/sim_$top" "$folder/$file_list" "$top" ${plusargs:-} &
    sim_names+=("$group/sim/$top")
    sim_dirs+=("$build_root/$group/sim_$top")
  done 3<"$folder/sim.txt"
done
wait

# Report each task
for i in "${!names[@]}"; do
  name=${names[$i]}
  dir=${dirs[$i]}
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
  seconds=$(cat "$dir.seconds" 2>/dev/null || echo ?)
  detail="${status:-no status}, $seconds s"
  if [ "$status" = PASS ]; then
    report "$name" pass "$detail"
  else
    if [ "$seconds" != ? ] && [ "$seconds" -ge "$task_timeout" ]; then
      detail="$detail, timed out after $task_timeout s"
    fi
    report "$name" fail "$detail, log $dir.log"
    tail -n 5 "$dir.log"
  fi
done

# Report each simulation
for i in "${!sim_names[@]}"; do
  result=$(cat "${sim_dirs[$i]}/result" 2>/dev/null || echo "no result")
  if [ "${result%% *}" = pass ]; then
    report "${sim_names[$i]}" pass "${result#pass }"
  else
    report "${sim_names[$i]}" fail "$result"
    tail -n 5 "${sim_dirs[$i]}/run.log" 2>/dev/null
  fi
done

echo "$passed passed, $failed failed in $((SECONDS - total_start)) s"
[ "$failed" -eq 0 ]
