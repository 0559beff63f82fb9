#!/usr/bin/env bash
# usage: run_top.sh BINARY KNOWN_FAILURES LOG_DIR TIME_LIMIT NAME:SEED...
set -u
bin=$1
known=$2
logs=$3
limit=$4
shift 4

mkdir -p "$logs"
passed=0
failed=0
unlisted=0

for entry in "$@"; do
  name=${entry%%:*}
  seed=${entry##*:}
  log=$logs/$name.log
  if [ ! -x "$bin" ]; then
    line="FAIL $name: testbench binary $bin missing"
  else
    timeout "$limit" "$bin" +test="$name" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
    code=$?
    line=$(grep -E "^(PASS $name\$|FAIL $name: )" "$log" | tail -n 1)
    if [ -z "$line" ]; then
      if [ $code -eq 124 ]; then
        line="FAIL $name: wall-clock limit of $limit s"
      else
        line="FAIL $name: no result line (exit code $code)"
      fi
    elif [ $code -ne 0 ] && [ "${line%% *}" = PASS ]; then
      line="FAIL $name: PASS printed but exit code $code"
    fi
  fi

  if [ "${line%% *}" = PASS ]; then
    passed=$((passed + 1))
    echo "$line"
  else
    failed=$((failed + 1))
    if [ -f "$known" ] && grep -qE "^$name( |\$)" "$known"; then
      echo "$line (known failure)"
    else
      unlisted=$((unlisted + 1))
      echo "$line"
    fi
  fi
done

echo "$passed passed, $failed failed"
[ $unlisted -eq 0 ]
