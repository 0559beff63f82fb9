#!/bin/sh
# usage: run_model.sh MODEL.m BUILD_DIR [CONST=VALUE...]
# without settings, every "-- run: CONST=VALUE..." line of the model is one configuration
set -u

if [ $# -lt 2 ]; then
  echo "usage: $0 MODEL.m BUILD_DIR [CONST=VALUE...]" >&2
  exit 2
fi

model=$1
build=$2
shift 2
name=$(basename "$model" .m)
limit=${MODEL_TIMEOUT:-300}

if [ $# -eq 0 ] && grep -q '^-- run: ' "$model"; then
  status=0
  index=0
  grep '^-- run: ' "$model" | sed 's/^-- run: //' >"${TMPDIR:-/tmp}/$name.runs.$$"
  while read -r settings; do
    index=$((index + 1))
    echo "$name, configuration $index: $settings"
    # shellcheck disable=SC2086
    "$0" "$model" "$build/config$index" $settings </dev/null || status=1
  done <"${TMPDIR:-/tmp}/$name.runs.$$"
  rm -f "${TMPDIR:-/tmp}/$name.runs.$$"
  exit $status
fi

for tool in rumur gcc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "$name: FAIL, $tool not found" >&2
    exit 1
  fi
done

mkdir -p "$build" || exit 1

# a configuration sets constants of the model in a copy
source_model=$model
if [ $# -gt 0 ]; then
  model=$build/$name.m
  cp "$source_model" "$model" || exit 1
  for setting in "$@"; do
    const=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $const : .*;" "$model"; then
      echo "$name: FAIL, no constant $const in $source_model" >&2
      exit 1
    fi
    sed -i "s/^  $const : .*;/  $const : $value;/" "$model"
  done
fi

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
