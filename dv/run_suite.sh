#!/usr/bin/env bash
# Build and run testbenches listed by folder name under dv/
set -u -o pipefail
# shellcheck source=dv/common/build.sh
source "$(dirname "$0")/common/build.sh"

build_root=${BUILD_ROOT:-build}
mkdir -p "$build_root"
library_root="$(cd "$build_root" && pwd)/lib"
use_libraries=${USE_LIBRARIES:-1}
run_id="$$.$(date +%s%N)"
jobs=${JOBS:-2}
test_timeout=${TEST_TIMEOUT:-900}
list_name=${TEST_LIST:-tests.txt}
coverage=${COVERAGE:-1}
list_stem=${list_name%.txt}
# Keep the results and coverage data of each list apart, so that make measure
# leaves those of make test in place
tally_suffix=.tally
[ "$list_stem" = tests ] || tally_suffix=".$list_stem.tally"
passed=0
failed=0
xfailed=0
xpassed=0
failures=()

# Compile the generated C++ at -O1 rather than the default -Os, which takes
# about 1.7 times as long on the router and interface code
opt_level=${OPT_FAST:--O1}
make_flags="OPT_FAST=$opt_level"

use_ccache "$(cd "$build_root" && pwd)/ccache"

# Tell whether a bench collects line and branch coverage
covered() {
  [ "$coverage" = 1 ] && grep -qx "$1" <(sed -e 's/#.*//' -e 's/[[:space:]]//g' dv/coverage/benches.txt)
}

# Print a Verilator file list with the lists it names expanded in place
expand_list() {
  local line
  while read -r line; do
    case "$line" in
      ''|'//'*) ;;
      '-f '*) expand_list "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# Build one module as a library for one configuration, once in a suite run.
# Several benches can ask for the same library at once, so the build holds a
# lock on its folder and leaves a stamp naming the run.
build_library() {
  local module=$1 config=$2 rtl_list=$3 with_coverage=$4
  local dir="$library_root/${module}_$config" define=() coverage_flags=()
  [ "$config" = default ] || define=("+define+CLD_LIB_${config^^}")
  [ "$with_coverage" = 0 ] || coverage_flags=(--coverage-line --coverage-user)
  mkdir -p "$dir"
  (
    flock 9
    stamp=$(cat "$dir/stamp" 2>/dev/null)
    [ "$stamp" = "$run_id $with_coverage" ] && exit 0
    # Refuse a second build of one library in a run, because a bench may be linking the first
    if [ "${stamp% *}" = "$run_id" ]; then
      echo "[library] $module ($config) is wanted both with and without coverage"
      exit 1
    fi
    start=$SECONDS
    rm -f "$dir/stamp"
    echo "[library] $module ($config)"

    : >"$dir/build.log"
    if ! verilate_library "$dir" "${module}_lib" "${module}_prot" "$dir/build.log" "$jobs" \
        --x-initial unique --x-assign unique "${define[@]}" "${coverage_flags[@]}" \
        -f "$rtl_list" "dv/lib/${module}_lib.sv"; then
      tail -n 30 "$dir/build.log"
      exit 1
    fi
    echo "$run_id $with_coverage" >"$dir/stamp"
    children_cpu "$dir/times"
    echo "[library] $module ($config) built in $((SECONDS - start)) s, $cpu_seconds s of processor time"
  ) 9>"$dir/lock"
}

# Write the bench's file list. Each module named in the bench's libraries.txt
# is taken from a prebuilt library, behind a shell that checks its parameters.
bench_list() {
  local tb=$1 dir=$2 with_coverage=$3 module config bench_config=""
  if [ "$use_libraries" = 0 ] || [ ! -f "dv/$tb/libraries.txt" ]; then
    echo "-f dv/$tb/tb.f" >"$dir/tb.f"
    return 0
  fi
  expand_list "dv/$tb/tb.f" >"$dir/tb.f"
  grep -E '^(--timescale|rtl/)' "$dir/tb.f" >"$dir/rtl.f"

  while read -r module config _; do
    case "$module" in ''|'#'*) continue ;; esac

    # Refuse mixed configurations, because one define selects them for the bench
    case "$config" in
      small|default) ;;
      *) echo "[build] $tb: libraries.txt names no configuration for $module"; return 1 ;;
    esac
    if [ -n "$bench_config" ] && [ "$config" != "$bench_config" ]; then
      echo "[build] $tb: libraries.txt mixes configurations $bench_config and $config"
      return 1
    fi
    if [ -z "$bench_config" ]; then
      bench_config=$config
      [ "$config" = default ] || echo "+define+CLD_LIB_${config^^}" >>"$dir/tb.f"
    fi

    build_library "$module" "$config" "$dir/rtl.f" "$with_coverage" || return 1
    grep -v -E "^rtl/.*/$module\.sv$" "$dir/tb.f" >"$dir/tb.f.new"
    mv "$dir/tb.f.new" "$dir/tb.f"
    printf '%s\n' "dv/lib/$module.sv" "$library_root/${module}_$config/${module}_prot.sv" \
      "$library_root/${module}_$config/lib${module}_prot.a" >>"$dir/tb.f"
  done <"dv/$tb/libraries.txt"
}

# Build one testbench
build_tb() {
  local tb=$1
  local dir="$build_root/$tb"
  local start=$SECONDS with_coverage=0 coverage_flags=()
  mkdir -p "$dir"
  rm -f "$dir/Vtb"
  if covered "$tb"; then
    with_coverage=1
    coverage_flags=(--coverage-line --coverage-user)
  fi
  echo "[build] $tb$([ "$with_coverage" = 0 ] || echo ' with coverage')"
  bench_list "$tb" "$dir" "$with_coverage" || return 1
  local verilate_start=$SECONDS

  # Set the previous output aside for keep_unchanged
  set_aside "$dir" -name 'Vtb*.cpp' -o -name 'Vtb*.h' -o -name 'Vtb*.mk'

  # Keep $fatal at elaboration an error, because -Wno-fatal would otherwise
  # let a library shell with the wrong parameters build
  if ! verilator --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
      -Wno-fatal -Wno-lint -Wno-style -Werror-USERFATAL "${coverage_flags[@]}" --prefix Vtb -f "$dir/tb.f" \
      -Mdir "$dir" -o Vtb >"$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    return 1
  fi
  keep_unchanged "$dir"
  children_cpu "$dir/times"
  echo "[build] $tb verilated in $((SECONDS - verilate_start)) s ($cpu_seconds s of processor time" \
    "since the bench started), $(grep -o 'into [0-9.]* MB in [0-9]* C++ files' "$dir/build.log")"
  local file name

  # Compile the files that hold a long initial process at -O0. Such a process
  # is the stimulus with every task call inlined. It compiles about five times
  # as fast at -O0 and runs only between clock edges. The files read the
  # header itself, because the precompiled one is optimized.
  : >"$dir/stimulus.mk"
  local apart=()
  if [ "$opt_level" != -O0 ]; then
    for file in "$dir"/Vtb*.cpp; do
      [ "$(awk '/^VlCoroutine .*___eval_initial__.*\{$/ { start = NR }
                 /^}$/ && start { if (NR - start > longest) longest = NR - start; start = 0 }
                 END { print longest + 0 }' "$file")" -gt 5000 ] || continue
      name=$(basename "$file" .cpp)
      apart+=("$name")
      printf '%s.o: override OPT_FAST = -O0\n%s.o: override VK_PCH_I_FAST = -include Vtb__pch.h\n' \
        "$name" "$name" >>"$dir/stimulus.mk"
    done
  fi

  # Drop the objects of another optimization level, which make would keep
  if ! cmp -s <(echo "$opt_level"; cat "$dir/stimulus.mk") "$dir/level"; then
    rm -f "$dir"/*.o "$dir"/*.gch "$dir"/*.a
    { echo "$opt_level"; cat "$dir/stimulus.mk"; } >"$dir/level"
  fi
  # Compile the generated code from a few gathered files
  gather_sources "$dir" Vtb_classes.mk "${apart[@]}"
  # shellcheck disable=SC2086
  if ! make -C "$dir" -f Vtb.mk -f stimulus.mk -j "$jobs" $make_flags "${gather_flags[@]}" \
      >>"$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    return 1
  fi
  children_cpu "$dir/times"
  echo "[build] $tb built at $opt_level, $(grep -c 'OPT_FAST' "$dir/stimulus.mk") stimulus files at -O0," \
    "in $((SECONDS - start)) s, $cpu_seconds s of processor time"
}

# Run one line of a test list and record its outcome in the bench's tally
run_test() {
  local tb=$1 expect=$2 name=$3
  shift 3
  local log="$build_root/$tb/$name.log"
  local status=fail rc=0 start=$SECONDS coverage_file=()
  if covered "$tb"; then
    coverage_file=("+verilator+coverage+file+$build_root/$tb/coverage/$list_stem/$name.dat")
  fi
  timeout "$test_timeout" "$build_root/$tb/Vtb" +verilator+rand+reset+2 +verilator+seed+1 \
    "${coverage_file[@]}" "$@" >"$log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ] && tail -n 5 "$log" | grep -qw "PASS" && ! grep -q "%Error" "$log"; then
    status=pass
  elif [ "$rc" -eq 124 ]; then
    echo "[TIMEOUT] $tb/$name after ${test_timeout}s of wall-clock time"
  fi
  local took="$((SECONDS - start)) s"
  case "$expect:$status" in
    pass:pass) echo "passed $tb/$name" >>"$tally"; echo "[pass] $tb/$name ($took)" ;;
    pass:fail) echo "failed $tb/$name" >>"$tally"; echo "[FAIL] $tb/$name ($took, log $log)"; tail -n 5 "$log" ;;
    xfail:fail) echo "xfailed $tb/$name" >>"$tally"; echo "[known issue, fails] $tb/$name ($took)" ;;
    xfail:pass) echo "xpassed $tb/$name" >>"$tally"; echo "[known issue, now passes] $tb/$name ($took)" ;;
  esac
}

# Build one testbench and run its list
run_bench() {
  local tb=$1 list="dv/$1/$list_name" first rest name args expect count
  tally="$build_root/$tb$tally_suffix"
  : >"$tally"
  rm -rf "$build_root/$tb/coverage/$list_stem"
  mkdir -p "$build_root/$tb/coverage/$list_stem"
  if ! build_tb "$tb"; then
    give_slot
    count=$(grep -cvE '^\s*(#|$)' "$list")
    echo "[FAIL] $tb: build failed, $count tests not run"
    for ((i = 0; i < count; i++)); do echo "failed $tb (build)" >>"$tally"; done
    return
  fi
  give_slot
  local tests_start=$SECONDS build_cpu
  children_cpu "$build_root/$tb/times"
  build_cpu=$cpu_seconds

  # Start each test in the next free slot, in list order
  while read -r first rest; do
    case "$first" in
      ''|'#'*) continue ;;
      xfail) read -r name args <<<"$rest"; expect=xfail ;;
      *) name=$first; args=$rest; expect=pass ;;
    esac
    [ -z "${TEST_ONLY:-}" ] || [ "$name" = "$TEST_ONLY" ] || continue
    take_slot
    # shellcheck disable=SC2086
    { run_test "$tb" "$expect" "$name" $args; give_slot; } &
  done <"$list"
  wait
  children_cpu "$build_root/$tb/times"
  echo "[done] $tb: $(wc -l <"$tally") tests ran in $((SECONDS - tests_start)) s," \
    "$((cpu_seconds - build_cpu)) s of processor time"
}

# Build the libraries of the listed benches first, several at once, so that
# no bench sits idle waiting on the lock of a library another bench builds.
# Take each library's file list from the first bench in name order, so that
# the library does not depend on the order the benches run in.
prebuild_libraries() {
  local tb dir module config with_coverage wanted=" " start=$SECONDS
  for tb in $(printf '%s\n' "$@" | sort); do
    [ "$use_libraries" = 1 ] && [ -f "dv/$tb/libraries.txt" ] && [ -f "dv/$tb/$list_name" ] || continue
    dir="$build_root/$tb"
    mkdir -p "$dir"
    expand_list "dv/$tb/tb.f" | grep -E '^(--timescale|rtl/)' >"$dir/rtl.f"
    with_coverage=0
    if covered "$tb"; then with_coverage=1; fi
    while read -r module config _; do
      case "$module" in ''|'#'*) continue ;; esac
      # Leave a bad line to the bench, which reports it
      case "$config" in small|default) ;; *) continue ;; esac
      case "$wanted" in *" ${module}_$config "*) continue ;; esac
      wanted+="${module}_$config "
      while [ "$(jobs -rp | wc -l)" -ge "$parallel_benches" ]; do wait -n; done
      build_library "$module" "$config" "$dir/rtl.f" "$with_coverage" &
    done <"dv/$tb/libraries.txt"
  done
  wait
  [ "$wanted" = " " ] || echo "[library] all libraries built in $((SECONDS - start)) s"
}

# Share the slots of a run between the builds and the single tests of every
# bench through a pipe that holds one line per free slot. The tests of a long
# bench then spread over the slots that the other benches leave free, instead
# of running one after another at the end of the run.
take_slot() { read -r -u 7 _; }
give_slot() { echo >&7; }

# Start the benches in the order given, each in a slot of its own for its
# build; each prints its progress as it goes
parallel_benches=${PARALLEL_BUILDS:-4}
prebuild_libraries "$@"
slot_pipe=$(mktemp -u)
mkfifo "$slot_pipe"
exec 7<>"$slot_pipe"
rm -f "$slot_pipe"
for ((i = 0; i < parallel_benches; i++)); do give_slot; done
for tb in "$@"; do
  if [ ! -f "dv/$tb/$list_name" ]; then
    echo "[FAIL] $tb: no dv/$tb/$list_name"
    echo "failed $tb" >"$build_root/$tb$tally_suffix"
    continue
  fi
  take_slot
  run_bench "$tb" &
done
wait

# Sum the tallies
for tb in "$@"; do
  tally="$build_root/$tb$tally_suffix"
  [ -f "$tally" ] || continue
  passed=$((passed + $(grep -c '^passed' "$tally")))
  xfailed=$((xfailed + $(grep -c '^xfailed' "$tally")))
  xpassed=$((xpassed + $(grep -c '^xpassed' "$tally")))
  failed=$((failed + $(grep -c '^failed' "$tally")))
  while read -r _ what; do failures+=("$what"); done < <(grep '^failed' "$tally")
done

echo "known issues: $xfailed failing as listed, $xpassed now passing"
[ ${#failures[@]} -eq 0 ] || printf 'failed: %s\n' "${failures[@]}"
echo "$passed passed, $failed failed"
# Fail a run that matched no test, such as a misspelt TEST_ONLY
if [ $((passed + xfailed + xpassed + failed)) -eq 0 ]; then
  echo "[FAIL] no test ran"
  exit 1
fi
[ "$failed" -eq 0 ]
