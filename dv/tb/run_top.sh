#!/usr/bin/env bash
# usage: run_top.sh BINARY KNOWN_FAILURES KEY_PREFIX LOG_DIR TIME_LIMIT JOBS NAME:SEED...
# a known failure is listed as KEY_PREFIX followed by the test name
set -u
bin=$1
known=$2
prefix=$3
logs=$4
limit=$5
jobs=$6
shift 6

mkdir -p "$logs"

# a coverage build writes one data file per test
cov_dir=${SFH_COV_DIR:-}
[ -z "$cov_dir" ] || mkdir -p "$cov_dir"

run_one() {
  local name=$1 seed=$2 log=$logs/$1.log code line
  if [ ! -x "$bin" ]; then
    line="FAIL $name: testbench binary $bin missing"
  else
    cov_arg=()
    if [ -n "$cov_dir" ]; then
      rm -f "$cov_dir/$name.dat"
      cov_arg=(+verilator+coverage+file+"$cov_dir/$name.dat")
    fi
    timeout "$limit" "$bin" +test="$name" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      "${cov_arg[@]}" >"$log" 2>&1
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
  echo "$line" >"$logs/$name.result"
}

# independent tests run side by side
running=0
for entry in "$@"; do
  rm -f "$logs/${entry%%:*}.result"
  run_one "${entry%%:*}" "${entry##*:}" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
unlisted=0
for entry in "$@"; do
  name=${entry%%:*}
  line=$(cat "$logs/$name.result" 2>/dev/null)
  [ -n "$line" ] || line="FAIL $name: no result file"
  if [ "${line%% *}" = PASS ]; then
    passed=$((passed + 1))
    echo "$line"
  else
    failed=$((failed + 1))
    if [ -f "$known" ] && grep -qE "^$prefix$name( |\$)" "$known"; then
      echo "$line (known failure)"
    else
      unlisted=$((unlisted + 1))
      echo "$line"
    fi
  fi
done

echo "$passed passed, $failed failed"
[ $unlisted -eq 0 ]
