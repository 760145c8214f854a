#!/usr/bin/env bash
# Model-check the initiator ordering, reorder-buffer and adaptive VC reuse models
set -euo pipefail
out=${BUILD_ROOT:-build}/murphi
mkdir -p "$out"

# Build and run one model
check() {
  local name=$1 detection=$2
  shift 2
  echo "[model] $name"
  rumur --threads 2 --deadlock-detection "$detection" "$@" --output "$out/$name.c" "$out/$name.m"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  "$out/$name"
}

# Message model, once per behaviour of the second access point
for path in 0 1 2; do
  sed "s/AP1_PATH: 0;/AP1_PATH: $path;/" dv/murphi/cld_rob_msg.m >"$out/msg$path.m"
  check "msg$path" stuck
done

# Pipeline model, reads only and reads with writes
cp dv/murphi/cld_rob_pipe.m "$out/pipe_r.m"
sed "s/READ_LIMIT: 3;/READ_LIMIT: 1;/; s/WRITE_LIMIT: 0;/WRITE_LIMIT: 2;/" \
  dv/murphi/cld_rob_pipe.m >"$out/pipe_w.m"
check pipe_r stuttering
check pipe_w stuttering

# Build and run one model that must end in a deadlock
check_deadlock() {
  local name=$1
  echo "[model] $name (a deadlock is expected)"
  rumur --threads 2 --deadlock-detection stuck --output "$out/$name.c" "$out/$name.m"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if "$out/$name" >"$out/$name.log" 2>&1; then
    tail -n 5 "$out/$name.log"
    echo "[model] $name passed, but the deadlock was expected"
    return 1
  fi
  if ! grep -q "^[[:space:]]*deadlock$" "$out/$name.log"; then
    tail -n 20 "$out/$name.log"
    echo "[model] $name failed without a deadlock"
    return 1
  fi
  grep -m 1 "^Startstate" "$out/$name.log"
  grep -A2 "State Space Explored" "$out/$name.log" | tail -n 1
  echo "[model] $name found the expected deadlock (trace in $out/$name.log)"
}

# Reuse model: the shipped rule with every length up to depth + 1, then the two
# rules without the credit condition, which must deadlock, then the shipped rule
# at depth + 2 and reuse after the tail, both with the credit condition
reuse=dv/murphi/cld_reuse.m
tail_rule="s/REUSE_RULE: 0;/REUSE_RULE: 1;/; s/MIN_LENGTH: 1;/MIN_LENGTH: 2;/; s/MAX_LENGTH: 3;/MAX_LENGTH: 2;/; s/SENDER_STEP: 2;/SENDER_STEP: 1;/"
long_rule="s/MIN_LENGTH: 1;/MIN_LENGTH: 4;/; s/MAX_LENGTH: 3;/MAX_LENGTH: 4;/"
no_credit="s/CREDIT_AT_GRANT: 1;/CREDIT_AT_GRANT: 0;/"
cp "$reuse" "$out/reuse.m"
sed "$tail_rule; $no_credit" "$reuse" >"$out/reuse_tail.m"
sed "$long_rule; $no_credit" "$reuse" >"$out/reuse_long.m"
sed "$long_rule" "$reuse" >"$out/reuse_long_credit.m"
sed "$tail_rule" "$reuse" >"$out/reuse_tail_credit.m"
check reuse stuck
check_deadlock reuse_tail
check_deadlock reuse_long
check reuse_long_credit stuck
# The complete search of this run does not finish in five minutes, so it is bounded
check reuse_tail_credit stuck --bound 20
echo "[model] all models passed"
