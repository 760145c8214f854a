# Shared build helpers of the simulation scripts
# shellcheck shell=bash

# Send compiles through ccache when it is installed, keeping its cache in the
# folder given unless CCACHE_DIR is set. The generated model code differs
# between builds and rarely hits, but the Verilator runtime and the C models
# are compiled once per flag set.
use_ccache() {
  [ "${USE_CCACHE:-1}" = 1 ] && command -v ccache >/dev/null 2>&1 || return 0
  export CCACHE_DIR=${CCACHE_DIR:-$1}
  export CCACHE_SLOPPINESS=pch_defines,time_macros
  # Take the dependencies from the compiler's -MMD output, so that a miss
  # costs no extra preprocessor run
  export CCACHE_DEPEND=1
  make_flags+=" OBJCACHE=ccache"
}

# Set cpu_seconds to the processor time, user plus system, that the finished
# children of this shell have taken, using the scratch file given. The builtin
# reports only on the shell it runs in, so it must not run in a pipe or a
# command substitution.
children_cpu() {
  times >"$1"
  cpu_seconds=$(awk 'NR == 2 { for (i = 1; i <= NF; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] } }
                     END { printf "%.0f", total }' "$1")
}

# Move the generated files of a Verilator output folder into its previous
# folder, for keep_unchanged after the next run
set_aside() {
  local dir=$1
  shift
  rm -rf "$dir/previous"
  mkdir -p "$dir/previous"
  find "$dir" -maxdepth 1 -type f \( "$@" \) -exec mv -t "$dir/previous" {} +
}

# Give regenerated files whose text did not change their old timestamps, so
# that make recompiles only what a source edit touched. Verilator rewrites
# every output file on each run.
keep_unchanged() {
  local dir=$1 file name dep
  for file in "$dir"/previous/*; do
    [ -e "$file" ] || continue
    name=${file##*/}
    if cmp -s "$file" "$dir/$name"; then
      touch -r "$file" "$dir/$name"
    elif [ ! -e "$dir/$name" ]; then
      # Drop the objects that depended on a file Verilator no longer writes
      for dep in $(grep -l -F "$name" "$dir"/*.d 2>/dev/null); do
        rm -f "$dep" "${dep%.d}.o" "${dep%.d}.gch"
      done
    fi
  done
  rm -rf "$dir/previous"
}

# Verilate one module as a protected library and build its archive. The
# arguments are the output folder, the library's top module, the protected
# name, the log, the compile jobs and then the remaining Verilator options.
# Uses make_flags.
verilate_library() {
  local dir=$1 top=$2 prot=$3 log=$4 jobs=$5
  shift 5
  mkdir -p "$dir"
  set_aside "$dir" -name 'V*.cpp' -o -name 'V*.h' -o -name 'V*.mk' -o -name "$prot.*"
  verilator --cc --assert -Wno-fatal -Wno-lint -Wno-style --lib-create "$prot" --top-module "$top" \
    "$@" -Mdir "$dir" >>"$log" 2>&1 || return 1
  keep_unchanged "$dir"
  # shellcheck disable=SC2086
  make -C "$dir" -f "V$top.mk" -j "$jobs" $make_flags "lib$prot.a" >>"$log" 2>&1
}
