#!/bin/sh
# usage: run_model.sh MODEL.m BUILD_DIR
set -u

if [ $# -ne 2 ]; then
  echo "usage: $0 MODEL.m BUILD_DIR" >&2
  exit 2
fi

model=$1
build=$2
name=$(basename "$model" .m)
limit=${MODEL_TIMEOUT:-300}

for tool in rumur gcc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "$name: FAIL, $tool not found" >&2
    exit 1
  fi
done

mkdir -p "$build" || exit 1

if ! rumur --quiet --threads 2 --pack-state off --deadlock-detection stuck \
    --output "$build/$name.c" "$model"; then
  echo "$name: FAIL, rumur rejected the model" >&2
  exit 1
fi

if ! gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
  echo "$name: FAIL, verifier did not compile" >&2
  exit 1
fi

# the verifier prints progress lines, keep them in the log only
start=$(date +%s)
timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
status=$?
elapsed=$(( $(date +%s) - start ))

grep -v 'states explored in' "$build/$name.log" | grep -v '^$' | tail -n 40

if [ $status -eq 124 ]; then
  echo "$name: FAIL, no result within $limit s" >&2
  exit 1
fi
if [ $status -ne 0 ]; then
  echo "$name: FAIL, verifier exit status $status" >&2
  exit 1
fi
if ! grep -q 'No error found' "$build/$name.log"; then
  echo "$name: FAIL, no 'No error found' in the verifier output" >&2
  exit 1
fi
if ! grep -q 'State Space Explored' "$build/$name.log"; then
  echo "$name: FAIL, state space summary missing" >&2
  exit 1
fi

states=$(grep -A2 'State Space Explored' "$build/$name.log" | grep -o '[0-9]* states' | head -n 1)
echo "$name: PASS, $states in $elapsed s"
