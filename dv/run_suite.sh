#!/usr/bin/env bash
# Build and run testbenches listed by folder name under dv/
set -u -o pipefail

build_root=${BUILD_ROOT:-build}
mkdir -p "$build_root"
jobs=${JOBS:-2}
test_timeout=${TEST_TIMEOUT:-900}
list_name=${TEST_LIST:-tests.txt}
passed=0
failed=0
xfailed=0
xpassed=0
failures=()

# Build one testbench
build_tb() {
  local tb=$1
  local dir="$build_root/$tb"
  mkdir -p "$dir"
  rm -f "$dir/Vtb"
  echo "[build] $tb"
  if ! verilator --binary --timing --assert --x-initial unique --x-assign unique \
      -Wno-fatal -Wno-lint -Wno-style --build-jobs "$jobs" \
      -f "dv/$tb/tb.f" -Mdir "$dir" -o Vtb >"$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    return 1
  fi
}

# Run one line of a test list
run_test() {
  local tb=$1 expect=$2 name=$3
  shift 3
  local log="$build_root/$tb/$name.log"
  local status=fail rc=0
  timeout "$test_timeout" "$build_root/$tb/Vtb" +verilator+rand+reset+2 +verilator+seed+1 \
    "$@" >"$log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ] && tail -n 5 "$log" | grep -qw "PASS" && ! grep -q "%Error" "$log"; then
    status=pass
  elif [ "$rc" -eq 124 ]; then
    echo "[TIMEOUT] $tb/$name after ${test_timeout}s of wall-clock time"
  fi
  case "$expect:$status" in
    pass:pass) passed=$((passed + 1)); echo "[pass] $tb/$name" ;;
    pass:fail) failed=$((failed + 1)); failures+=("$tb/$name"); echo "[FAIL] $tb/$name (log $log)"; tail -n 5 "$log" ;;
    xfail:fail) xfailed=$((xfailed + 1)); echo "[known issue, fails] $tb/$name" ;;
    xfail:pass) xpassed=$((xpassed + 1)); echo "[known issue, now passes] $tb/$name" ;;
  esac
}

# Build every testbench first, several at once
parallel_builds=${PARALLEL_BUILDS:-4}
declare -A build_ok
for tb in "$@"; do
  if [ -f "dv/$tb/$list_name" ]; then
    while [ "$(jobs -rp | wc -l)" -ge "$parallel_builds" ]; do wait -n; done
    (build_tb "$tb" >"$build_root/$tb.build.out" 2>&1; echo $? >"$build_root/$tb.build.rc") &
  fi
done
wait
for tb in "$@"; do
  if [ -f "$build_root/$tb.build.rc" ]; then
    cat "$build_root/$tb.build.out"
    build_ok[$tb]=$(cat "$build_root/$tb.build.rc")
  fi
done

# Run each list
for tb in "$@"; do
  list="dv/$tb/$list_name"
  [ -f "$list" ] || { echo "[FAIL] $tb: no $list"; failed=$((failed + 1)); failures+=("$tb"); continue; }
  if [ "${build_ok[$tb]:-1}" != 0 ]; then
    count=$(grep -cvE '^\s*(#|$)' "$list")
    echo "[FAIL] $tb: build failed, $count tests not run"
    failed=$((failed + count))
    failures+=("$tb (build)")
    continue
  fi
  while read -r first rest; do
    case "$first" in
      ''|'#'*) continue ;;
      xfail) read -r name args <<<"$rest"; expect=xfail ;;
      *) name=$first; args=$rest; expect=pass ;;
    esac
    [ -z "${TEST_ONLY:-}" ] || [ "$name" = "$TEST_ONLY" ] || continue
    # shellcheck disable=SC2086
    run_test "$tb" "$expect" "$name" $args
  done <"$list"
done

echo "known issues: $xfailed failing as listed, $xpassed now passing"
[ ${#failures[@]} -eq 0 ] || printf 'failed: %s\n' "${failures[@]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
