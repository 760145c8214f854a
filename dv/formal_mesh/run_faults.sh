#!/usr/bin/env bash
# Run proofs against the deliberate test bugs of one formal folder
set -u -o pipefail

cd "$(dirname "$0")/../.."
folder=${1:?usage: run_faults.sh <formal folder> [patch]}
only=${2:-}
build_root=${BUILD_ROOT:-build}/formal_faults
task_timeout=${TASK_TIMEOUT:-3600}
list="$folder/faults/faults.txt"
caught=0
missed=0

if [ ! -f "$list" ]; then
  echo "[FAIL] $list not found"
  exit 1
fi

# Name the source line of the assertion behind one miter output
failed_line() {
  python3 - "$1" "$2" <<'PY'
import json, re, sys
model, output = sys.argv[1], int(sys.argv[2])
name = json.load(open(model + "/design_aiger.ywa"))["asserts"][output][-1]
text = open(model + "/design_prep.il").read()
match = re.search(r'attribute \\src "([^"]*)"\n(?:  attribute [^\n]*\n)*  cell \$assert [^\n]*' + re.escape(name[1:]) + r'\n', text)
src = match.group(1).split(".")[0] + "." + match.group(1).split(".")[1] if match else "unknown line"
path, line = (src.rsplit(":", 1) + [""])[:2]
print(f"{path}:{line.split('.')[0]}")
PY
}

while read -r patch sby_file task; do
  case "$patch" in '' | '#'*) continue ;; esac
  [ -n "$only" ] && [ "$patch" != "$only" ] && [ "$(basename "$patch")" != "$only" ] && continue
  name=$(basename "$patch" .patch)
  copy="$build_root/$name-$(basename "$sby_file" .sby)"
  patch_file=$folder/faults/$patch
  [ "$patch" != "${patch#*/}" ] && patch_file=$patch

  # Apply the bug to a copy of the sources
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy/"
  if ! patch -s -p1 -d "$copy" <"$patch_file"; then
    echo "[FAIL] $name: patch does not apply"
    missed=$((missed + 1))
    continue
  fi

  # Write no trace of a failure, because replaying the mesh trace in yosys-smtbmc took
  # more than 6 GB and several minutes, and the failed assertion is named without it
  sed -i 's/^\[options\]$/[options]\nvcd off/' "$copy/$sby_file"

  # Expect the proof to fail
  echo "[run] $name against $sby_file $task"
  start=$SECONDS
  [ "$task" = - ] && task=""
  (cd "$copy" && timeout "$task_timeout" sby -f -d proof "$sby_file" $task >proof.log 2>&1)
  status=$(awk '{print $1}' "$copy/proof/status" 2>/dev/null)
  frame=$(grep -o "asserted in frame [0-9]*" "$copy/proof.log" | head -n 1)
  output=$(grep -o "Output [0-9]* of miter" "$copy/proof.log" | head -n 1 | awk '{print $2}')
  if [ -n "$output" ]; then
    frame="$frame, $(failed_line "$copy/proof/model" "$output")"
  fi
  # Take the assertion that smtbmc names, where abc gave none
  if [ -z "$frame" ]; then
    frame=$(grep -m1 -o "Assert failed in [^ ]* [^ ]*" "$copy/proof.log" | sed 's/Assert failed in //')
  fi

  # Count a failed assertion as caught even where the trace could not be written
  if [ "$status" = FAIL ] || { [ "$status" = ERROR ] && [ -n "$frame" ]; }; then
    caught=$((caught + 1))
    echo "[caught] $name (${frame:-failed}, status $status, $((SECONDS - start)) s)"
  else
    missed=$((missed + 1))
    echo "[MISSED] $name (${status:-no status}, $((SECONDS - start)) s, log $copy/proof.log)"
  fi
done <"$list"

echo "$caught caught, $missed missed"
[ "$missed" -eq 0 ]
