#!/usr/bin/env bash
# Run the mutant table: each fault on a copy of the sources against its test
set -u -o pipefail

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
enabled=${MUTANT_ENABLED:-dv/mutants/enabled.txt}
root=${BUILD_ROOT:-build}/mutants
killed=0
survived=0
waived=0
broken=0
skipped=0

mkdir -p "$root"
while IFS=$'\t' read -r id file line op old new test kind waiver; do
  [ "$id" = "id" ] && continue
  if ! grep -qxF "${file%/*}/" "$enabled" 2>/dev/null && ! grep -qxF "$file" "$enabled" 2>/dev/null; then
    echo "[skip] $id $file:$line (unit not yet enabled)"
    skipped=$((skipped + 1))
    continue
  fi

  # Copy the sources and apply the fault
  work="$root/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv "$work/"
  if ! python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(f"line {number} of {path} no longer reads: {old}")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "[FAIL] $id: table row does not match the source"
    broken=$((broken + 1))
    continue
  fi

  # Run the named test on the copy
  tb=${test%%/*}
  name=${test#*/}
  output=$(cd "$work" && BUILD_ROOT=build TEST_ONLY="$name" JOBS=${JOBS:-2} dv/run_suite.sh "$tb" 2>&1)
  if grep -q "build failed" <<<"$output"; then
    echo "[FAIL] $id: mutant does not build"
    broken=$((broken + 1))
  elif grep -q "^\[TIMEOUT\]" <<<"$output"; then
    echo "[FAIL] $id: wall-clock time-out, not a kill"
    broken=$((broken + 1))
  elif grep -q "^0 passed, 0 failed" <<<"$output"; then
    echo "[FAIL] $id: test $test not found"
    broken=$((broken + 1))
  elif grep -q "^0 passed, [1-9]" <<<"$output"; then
    echo "[killed] $id $op $file:$line by $test"
    killed=$((killed + 1))
  elif [ -n "${waiver:-}" ]; then
    echo "[waived] $id $op $file:$line survives: $waiver"
    waived=$((waived + 1))
  else
    echo "[SURVIVED] $id $op $file:$line against $test"
    survived=$((survived + 1))
  fi
  rm -rf "$work"
done <"$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $broken broken, $skipped not enabled"
echo "$killed passed, $((survived + broken)) failed"
[ $((survived + broken)) -eq 0 ] && [ "$waived" -le 2 ]
