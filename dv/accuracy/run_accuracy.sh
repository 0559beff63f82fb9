#!/usr/bin/env bash
# usage: run_accuracy.sh PROGRAM LOG_DIR KNOWN_FAILURES NAME[:OPTION]...
set -u
program=$1
logs=$2
known=$3
shift 3

mkdir -p "$logs"
status=0

for entry in "$@"; do
  name=${entry%%:*}
  option=
  [ "$name" = "$entry" ] || option=${entry#*:}
  log=$logs/$name.log

  echo "$name"
  timeout 600 "$program" $option >"$log" 2>&1
  code=$?
  grep -v -E '^(venue_|PASS |FAIL )' "$log" | sed 's/^/  /'
  line=$(tail -n 1 "$log" | grep -E "^(PASS $name|FAIL $name): ")
  if [ -z "$line" ]; then
    line="FAIL $name: no result line (exit status $code)"
  elif [ $code -ne 0 ] && [ "${line%% *}" = PASS ]; then
    line="FAIL $name: exit status $code"
  fi

  # a listed run reports its failure without failing the target, and fails it once it passes
  listed=0
  [ -f "$known" ] && grep -qE "^$name( |\$)" "$known" && listed=1
  if [ "${line%% *}" = PASS ]; then
    echo "$line"
    if [ $listed -eq 1 ]; then
      echo "FAIL $name: passes while listed in $known, so its line must go"
      status=1
    fi
  elif [ $listed -eq 1 ]; then
    echo "$line (known failure)"
  else
    echo "$line"
    status=1
  fi
done

exit $status
