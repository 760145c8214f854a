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
  rm -f "$1"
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
# Uses make_flags. The archive leaves out the Verilator runtime, which the
# program that links the library compiles itself.
verilate_library() {
  local dir=$1 top=$2 prot=$3 log=$4 jobs=$5
  shift 5
  mkdir -p "$dir"
  set_aside "$dir" -name 'V*.cpp' -o -name 'V*.h' -o -name 'V*.mk' -o -name "$prot.*"
  verilator --cc --assert -Wno-fatal -Wno-lint -Wno-style --lib-create "$prot" --top-module "$top" \
    "$@" -Mdir "$dir" >>"$log" 2>&1 || return 1
  keep_unchanged "$dir"
  gather_sources "$dir" "V${top}_classes.mk"
  # shellcheck disable=SC2086
  make -C "$dir" -f "V$top.mk" -j "$jobs" $make_flags "${gather_flags[@]}" VM_GLOBAL_FAST= VM_GLOBAL_SLOW= \
    "lib$prot.a" >>"$log" 2>&1
}

# Print the names that a Verilator class makefile lists under one variable
class_list() {
  awk -v name="$2" '$1 == name && $2 == "+=" { on = 1; next }
                    on && NF == 0 { on = 0 }
                    on && $1 != "\\" { print $1 }' "$1"
}

# Write a file that includes the listed generated files, keeping the old
# timestamp when the text is the same
write_includes() {
  local file=$1 name
  shift
  for name in "$@"; do echo "#include \"$name.cpp\""; done >"$file.new"
  if cmp -s "$file.new" "$file"; then rm -f "$file.new"; else mv "$file.new" "$file"; fi
}

# Gather the generated C++ of a Verilator output folder into fewer files and
# set gather_flags to the make variables that compile those instead. Every
# generated file reads the whole model header, which takes one to two
# seconds of compile time, so a build of many small files spends about half
# of its compile time there. The files of one module stay together and apart
# from other large modules, so that a change to one module recompiles about
# as much code as before. The arguments are the folder, the class makefile
# and the fast classes to keep apart.
gather_sources() {
  local dir=$1 classes=$2 keep=" ${*:3} " name fast=() slow=() apart=()
  for name in $(class_list "$dir/$classes" VM_CLASSES_FAST) $(class_list "$dir/$classes" VM_SUPPORT_FAST); do
    case "$keep" in
      *" $name "*) apart+=("$name") ;;
      *) fast+=("$name") ;;
    esac
  done
  for name in $(class_list "$dir/$classes" VM_CLASSES_SLOW) $(class_list "$dir/$classes" VM_SUPPORT_SLOW); do
    slow+=("$name")
  done
  gather_kind "$dir" fast "${fast[@]}"
  gather_flags=("VM_CLASSES_FAST=${gathered[*]} ${apart[*]}")
  gather_kind "$dir" slow "${slow[@]}"
  gather_flags+=("VM_CLASSES_SLOW=${gathered[*]}" "VM_SUPPORT_FAST=" "VM_SUPPORT_SLOW=")
}

# Write the gathered files of one kind and list their names in gathered.
# A module of at least a megabyte of code gets files of its own, of up to
# one and a half megabytes each, and the smaller modules share files of up to
# four megabytes. Where Verilator has inlined the design into the testbench
# module, the smaller files keep the recompile of a one-line change close to
# that of the single generated files.
gather_kind() {
  local dir=$1 kind=$2 name module size run_size=0 small_size=0 index=0
  local order=() run=() small=()
  local -A module_of module_size size_of
  shift 2
  gathered=()
  for name in "$@"; do
    module=$(sed -E 's/(__[0-9]+)?(__Slow)?$//' <<<"$name")
    module_of[$name]=$module
    size=$(stat -c %s "$dir/$name.cpp")
    size_of[$name]=$size
    [ -n "${module_size[$module]:-}" ] || order+=("$module")
    module_size[$module]=$((${module_size[$module]:-0} + size))
  done
  for module in "${order[@]}"; do
    if [ "${module_size[$module]}" -lt 1000000 ]; then
      for name in "$@"; do
        [ "${module_of[$name]}" = "$module" ] && small+=("$name")
      done
      small_size=$((small_size + module_size[$module]))
      [ "$small_size" -lt 4000000 ] && continue
      gather_run "${small[@]}"
      small=()
      small_size=0
      continue
    fi
    run=()
    run_size=0
    for name in "$@"; do
      [ "${module_of[$name]}" = "$module" ] || continue
      size=${size_of[$name]}
      if [ ${#run[@]} -gt 0 ] && [ $((run_size + size)) -gt 1500000 ]; then
        gather_run "${run[@]}"
        run=()
        run_size=0
      fi
      run+=("$name")
      run_size=$((run_size + size))
    done
    gather_run "${run[@]}"
  done
  [ ${#small[@]} -eq 0 ] || gather_run "${small[@]}"
}

# Write the next gathered file of gather_kind
gather_run() {
  write_includes "$dir/gathered_${kind}_$index.cpp" "$@"
  gathered+=("gathered_${kind}_$index")
  index=$((index + 1))
}
