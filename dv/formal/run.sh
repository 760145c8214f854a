#!/usr/bin/env bash
# Run every proof and harness simulation of the formal folders
set -u -o pipefail

cd "$(dirname "$0")/../.."
# shellcheck source=dv/common/build.sh
source dv/common/build.sh
build_root=${BUILD_ROOT:-build}/formal
jobs=${FORMAL_JOBS:-$(nproc)}
task_timeout=${TASK_TIMEOUT:-1200}
sim_timeout=${SIM_TIMEOUT:-600}
# Compile the simulations and their runtime at -O1, which builds much faster than the default -Os
opt_level=${OPT_FAST:--O1}

# Name the build folder absolutely, because library archives are linked from the simulation folders
mkdir -p "$build_root"
build_root=$(cd "$build_root" && pwd)

# Compile the Verilator runtime once for all simulations through ccache, when it is installed
make_flags="OPT_FAST=$opt_level OPT_SLOW=$opt_level OPT_GLOBAL=$opt_level"
use_ccache "$build_root/ccache"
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

# Write the processor time of the finished children of this shell to a file
cpu_to_file() {
  children_cpu "$1.times"
  echo "$cpu_seconds" >"$1"
}

# Run one proof task and leave its result in its folder
run_task() {
  local sby_file=$1 task=$2 dir=$3 log=$4
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$task_timeout" sby -f -d "$dir" "$sby_file" $task >"$log" 2>&1
  echo $((SECONDS - start)) >"$dir.seconds"
  cpu_to_file "$dir.cpu"
}

# Build one library of a folder and add its wrapper and archive to the sources of a simulation
# The mesh harness takes its routers from a library, because Verilator writes the code of every
# router instance out separately and the build would take more than seven minutes.
build_library() {
  local folder=$1 library=$2 file_list=$3 library_dir=$4 log=$5
  local prot=${library%_lib}_prot
  echo "[library] $library" >>"$log"
  verilate_library "$library_dir" "$library" "$prot" "$log" 1 -f "$folder/$file_list" &&
    library_sources+=("$library_dir/$prot.sv" "$library_dir/lib$prot.a")
}

# Build and run one harness simulation and leave its result in its folder
run_sim() {
  local folder=$1 sim_dir=$2 file_list=$3 top=$4
  shift 4
  local start=$SECONDS rc=0 build_seconds library library_list
  local library_sources=()
  mkdir -p "$sim_dir"
  rm -f "$sim_dir/result" "$sim_dir/cpu" "$sim_dir/build.log"

  # Build the libraries that the folder lists
  if [ -f "$folder/libraries.txt" ]; then
    while read -r library library_list <&4; do
      case "$library" in
        '' | '#'*) continue ;;
      esac
      if ! build_library "$folder" "$library" "$library_list" "$sim_dir/$library" "$sim_dir/build.log"; then
        echo "library $library, log $sim_dir/build.log" >"$sim_dir/result"
        return
      fi
    done 4<"$folder/libraries.txt"
  fi

  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --build-jobs 1 -MAKEFLAGS "$make_flags" \
      -f "$folder/$file_list" "${library_sources[@]}" --top-module "$top" -Mdir "$sim_dir" -o Vtb \
      >>"$sim_dir/build.log" 2>&1; then
    echo "build, log $sim_dir/build.log" >"$sim_dir/result"
    return
  fi
  build_seconds=$((SECONDS - start))
  timeout "$sim_timeout" "$sim_dir/Vtb" +verilator+seed+1 "$@" >"$sim_dir/run.log" 2>&1 || rc=$?
  cpu_to_file "$sim_dir/cpu"
  if [ "$rc" -eq 0 ] && tail -n 5 "$sim_dir/run.log" | grep -qw PASS &&
      ! grep -q "%Error" "$sim_dir/run.log"; then
    echo "pass $((SECONDS - start)) s, $(cat "$sim_dir/cpu") s of processor time, build $build_seconds s" \
      >"$sim_dir/result"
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

# Collect the proof folders, or take those named in FORMAL_FOLDERS
# The mesh folder goes first, because its proof is the longest job and would
# otherwise run alone at the end.
folders=(dv/formal_mesh dv/formal)
for folder in dv/formal_*/; do
  [ -d "$folder" ] && [ "${folder%/}" != dv/formal_mesh ] && folders+=("${folder%/}")
done
if [ -n "${FORMAL_FOLDERS:-}" ]; then
  read -r -a folders <<<"$FORMAL_FOLDERS"
  echo "[note] only $FORMAL_FOLDERS"
fi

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
      rm -rf "$dir" "$dir.seconds" "$dir.cpu"
      wait_slot
      echo "[run] $name"
      run_task "$sby_file" "$task" "$dir" "$dir.log" &
      names+=("$name")
      dirs+=("$dir")
    done
  done
done

# Start the simulations in the same pool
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
    run_sim "$folder" "$build_root/$group/sim_$top" "$file_list" "$top" ${plusargs:-} &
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
  detail="${status:-no status}, $seconds s, $(cat "$dir.cpu" 2>/dev/null || echo ?) s of processor time"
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
