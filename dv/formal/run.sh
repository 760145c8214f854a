#!/usr/bin/env bash
# Run every proof in dv/formal and the random run of the harness
set -u -o pipefail

cd "$(dirname "$0")/../.."
build_root=${BUILD_ROOT:-build}/formal
jobs=${JOBS:-2}
task_timeout=${TASK_TIMEOUT:-1200}
mkdir -p "$build_root"
passed=0
failed=0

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
for tool in sby yosys verilator; do
  if ! command -v "$tool" >/dev/null; then
    report "$tool" fail "not found"
  fi
done

# Run one proof task and leave its result in its folder
run_task() {
  local sby_file=$1 task=$2 dir=$3 log=$4
  local start=$SECONDS
  timeout "$task_timeout" sby -f -d "$dir" "$sby_file" "$task" >"$log" 2>&1
  echo $((SECONDS - start)) >"$dir.seconds"
}

# Start every task of every proof file, at most JOBS at a time
names=()
for sby_file in dv/formal/*.sby; do
  base=$(basename "$sby_file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^#/d;/^$/d;p}' "$sby_file" | awk '{print $1}')
  if [ -z "$tasks" ]; then
    report "$base" fail "no [tasks] section"
    continue
  fi
  for task in $tasks; do
    dir="$build_root/${base}_$task"
    rm -rf "$dir" "$dir.seconds"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    echo "[run] $base/$task"
    run_task "$sby_file" "$task" "$dir" "$dir.log" &
    names+=("$base/$task")
  done
done
wait

# Report each task
for name in "${names[@]}"; do
  dir="$build_root/${name/\//_}"
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
  detail="${status:-no status}, $(cat "$dir.seconds" 2>/dev/null || echo ?) s"
  if [ "$status" = PASS ]; then
    report "$name" pass "$detail"
  else
    report "$name" fail "$detail, log $dir.log"
    tail -n 5 "$dir.log"
  fi
done

# Build and run the harness in Verilator with its concurrent assertions
sim_dir="$build_root/sim"
mkdir -p "$sim_dir"
echo "[build] cld_router_formal_tb"
start=$SECONDS
if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs "$jobs" \
    -f dv/formal/sim.f --top-module cld_router_formal_tb -Mdir "$sim_dir" -o Vtb \
    >"$sim_dir/build.log" 2>&1; then
  echo "[run] cld_router_formal_tb"
  rc=0
  "$sim_dir/Vtb" +verilator+seed+1 >"$sim_dir/run.log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ] && tail -n 5 "$sim_dir/run.log" | grep -qw PASS && \
      ! grep -q "%Error" "$sim_dir/run.log"; then
    report sim/cld_router_formal_tb pass "$((SECONDS - start)) s"
  else
    report sim/cld_router_formal_tb fail "log $sim_dir/run.log"
    tail -n 5 "$sim_dir/run.log"
  fi
else
  report sim/cld_router_formal_tb fail "build, log $sim_dir/build.log"
  tail -n 20 "$sim_dir/build.log"
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
