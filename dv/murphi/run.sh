#!/usr/bin/env bash
# Model-check the initiator ordering and reorder-buffer models
set -euo pipefail
out=${BUILD_ROOT:-build}/murphi
mkdir -p "$out"

# Build and run one model
check() {
  local name=$1 detection=$2
  echo "[model] $name"
  rumur --threads 2 --deadlock-detection "$detection" --output "$out/$name.c" "$out/$name.m"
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
echo "[model] all models passed"
