#!/usr/bin/env bash
# Run the mutant table: each fault on a copy of the sources against its test
set -u -o pipefail

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
enabled=${MUTANT_ENABLED:-dv/mutants/enabled.txt}
main_build=$(realpath -m "${BUILD_ROOT:-build}")
root="$main_build/mutants"
parallel=${MUTANT_PARALLEL:-4}

# shellcheck source=dv/common/build.sh
source "$(dirname "$0")/../common/build.sh"

# Compare one module of the copy in $1 with the same module of the source, at
# its default parameters
prove_equivalent() {
  local work=$1 top=$2 side
  (cat rtl/router.f
    grep -v '^-f' rtl/cld_noc_mem.f
    grep -v '^-f' rtl/cld_noc_stream.f | grep -v -F -x -f rtl/cld_noc_mem.f) >"$work/sources.f"
  sed "s|^|$PWD/|" "$work/sources.f" >"$work/gold.f"
  sed "s|^|$work/|" "$work/sources.f" >"$work/gate.f"
  {
    for side in gold gate; do
      printf '[%s]\nread_slang -f %s --top %s\nprep -top %s\n\n' "$side" "$work/$side.f" "$top" "$top"
    done
    printf '[strategy sat]\nuse sat\ndepth 2\n'
  } >"$work/equivalence.eqy"
  (cd "$work" && eqy -f equivalence.eqy)
}

# Run one row; print one result line
run_row() {
  local id=$1 file=$2 line=$3 op=$4 old=$5 new=$6 test=$7 waiver=${9:-}
  local work="$root/$id" tb=${test%%/*} name=${test#*/} output start=$SECONDS took seen
  if [ -n "${MUTANT_ONLY:-}" ] && ! grep -qw "$id" <<<"$MUTANT_ONLY"; then
    return
  fi
  if ! grep -qxF "$file" "$enabled" && ! grep -qxF "${file%/*}/" "$enabled"; then
    echo "[skip] $id $file:$line (unit not yet enabled)"
    return
  fi

  # Copy the sources and apply the fault
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv sw "$work/"
  if ! dv/mutants/apply.py "$work/$file" "$line" "$old" "$new"
  then
    echo "[BROKEN] $id: table row does not match the source"
    return
  fi

  # Prove an equivalent mutant against the source with eqy
  if [ "$tb" = eqy ]; then
    if prove_equivalent "$work" "$name" >"$work.eqy.log" 2>&1; then
      echo "[equivalent] $id $op $file:$line proved equal to the source by eqy on $name" \
        "($((SECONDS - start)) s)"
    else
      echo "[SURVIVED] $id $op $file:$line: eqy did not prove $name equal to the source" \
        "($((SECONDS - start)) s, log $work.eqy.log)"
    fi
    rm -rf "$work"
    return
  fi

  # Start from the testbench that make test built, so only the files that the
  # fault changes are compiled again
  if [ -d "$main_build/$tb" ]; then
    mkdir -p "$work/build"
    cp -a "$main_build/$tb" "$work/build/"
  fi

  # Run the named test on the copy
  # The files that the fault changes are compiled at -O0, which halves the rebuild
  # of a router row and costs little in the short tests the table names.
  output=$(cd "$work" && BUILD_ROOT=build TEST_ONLY="$name" JOBS="${JOBS:-2}" OPT_FAST=-O0 \
    dv/run_suite.sh "$tb" 2>&1)
  children_cpu "$work.times"
  took="$((SECONDS - start)) s, $cpu_seconds s of processor time"
  if grep -q "build failed" <<<"$output"; then
    echo "[BROKEN] $id: mutant does not build ($took)"
  elif grep -q "^\[TIMEOUT\]" <<<"$output"; then
    echo "[BROKEN] $id: wall-clock time-out, not a kill ($took)"
  elif grep -q "^0 passed, 0 failed" <<<"$output"; then
    echo "[BROKEN] $id: test $test not found"
  elif grep -q "^0 passed, [1-9]" <<<"$output"; then
    # Name the first failure that the test printed
    seen=$(grep -m 1 -E "ERROR|%Error|FAIL" "$work/build/$tb/$name.log" 2>/dev/null | cut -c 1-160)
    echo "[killed] $id $op $file:$line by $test ($took): ${seen:-no failure line in the test log}"
  elif [ -n "$waiver" ]; then
    echo "[waived] $id $op $file:$line survives: $waiver ($took)"
  else
    echo "[SURVIVED] $id $op $file:$line against $test ($took)"
  fi
  rm -rf "$work"
}
export -f run_row prove_equivalent children_cpu
export root main_build enabled MUTANT_ONLY

# Print the table rows, those whose testbench has the most generated code
# first, so that the longest rebuilds do not run alone at the end
order_rows() {
  local row test tb
  local -A code_size
  while IFS= read -r row; do
    test=$(cut -f7 <<<"$row")
    tb=${test%%/*}
    [ -n "${code_size[$tb]:-}" ] ||
      code_size[$tb]=$(cat "$main_build/$tb"/*.cpp 2>/dev/null | wc -c)
    printf '%s\t%s\n' "${code_size[$tb]}" "$row"
  done < <(tail -n +2 "$table") | sort -s -t $'\t' -k1,1nr | cut -f2-
}

mkdir -p "$root"
# Print each result as its row ends, then all of them by outcome
order_rows | tr '\n' '\0' |
  xargs -0 -P "$parallel" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r -a row <<<"$1"; run_row "${row[@]}"' _ {} |
  tee "$root/results.txt"
results=$(cat "$root/results.txt")
echo "[mutants] results"
echo "$results" | sort
killed=$(grep -c '^\[killed\]' <<<"$results")
equivalent=$(grep -c '^\[equivalent\]' <<<"$results")
waived=$(grep -c '^\[waived\]' <<<"$results")
bad=$(grep -c '^\[\(SURVIVED\|BROKEN\)\]' <<<"$results")
skipped=$(grep -c '^\[skip\]' <<<"$results")
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $bad survived or broken, $skipped not enabled"
echo "$((killed + equivalent)) passed, $bad failed"
[ "$bad" -eq 0 ] && [ "$waived" -le 2 ]
