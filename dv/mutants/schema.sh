#!/usr/bin/env bash
# usage: dv/mutants/schema.sh [-c] [-j JOBS] run | rows | check [ID...]
set -u

source "$(dirname "$0")/run.sh"
out=${MUTANT_BUILD:-$root/build/mutants_top}
BUILD_JOBS=${MUTANT_BUILD_JOBS:-4}
jobs=4

number() {
  echo $((10#${1//[!0-9]/}))
}

# wait -n can return for a job that ended earlier, so the running jobs are counted
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# Every row is rewritten into one copy behind its own select. The copy is synced into the build
# tree by content, so that files the rewrite leaves alone keep their time stamps and make and
# ccache redo only what changed.
schema_tree() {
  local stage=$1
  mkdir -p "$out"
  copy_tree "$stage"
  (cd "$root" && python3 dv/mutants/schema.py --tree "$stage" --done "$out/rows" $ids) \
    >"$out/schema.log" 2>&1
}

# Both sides are read with the unit's file lists, flattened, and compared by net name with the
# equivalence passes of Yosys in one process, because eqy splits the gap table of the arbiter into
# thousands of partitions with a solver process each, far too slow for one proof per row.
equivalence_script() {
  local gold=$1 gate=$2 defines=$3 unit=$4 top=$5 parameters=${6:-} side tree src
  for side in gold gate; do
    tree=$gold
    [ $side = gate ] && tree=$gate
    printf 'read_verilog -sv %s -I%s/rtl/include' "$([ $side = gate ] && echo "$defines")" "$root"
    for src in $(cat "$root/rtl/common/common.f" "$root/rtl/$unit/$unit.f"); do
      printf ' %s/%s' "$tree" "$src"
    done
    [ -z "$parameters" ] || printf '\nchparam %s %s' "$parameters" "$top"
    printf '\nprep -top %s\nflatten\nasync2sync\ndesign -stash %s\n' "$top" $side
  done
  printf 'design -copy-from gold -as gold %s\ndesign -copy-from gate -as gate %s\n' "$top" "$top"
  printf 'memory_map\nopt_clean\nequiv_make gold gate equiv\nhierarchy -top equiv\n'
  printf 'equiv_simple -seq 3\nequiv_induct -seq 3\nequiv_status -assert\n'
}

# print PASS or the reason the proof failed
equivalent() {
  local dir=$1
  shift
  equivalence_script "$@" >"$dir/check.ys"
  if timeout "$BUILD_LIMIT" yosys -q -l "$dir/check.log" "$dir/check.ys" >/dev/null 2>&1 \
      && grep -q 'Equivalence successfully proven' "$dir/check.log"; then
    echo PASS
  else
    echo "FAIL see $dir/check.log"
  fi
}

# The recovery instance of sfh_ing takes the other branch of its generate blocks, so that module
# is compared at both settings of LINE.
parameter_sets() {
  echo default
  [ "$1" = sfh_ing ] && echo "-set LINE 2"
}

# a copy of rtl/ with exactly one row applied as run.sh applies it
plain_copy() {
  local id=$1 dest=$2
  rm -rf "$dest"
  mkdir -p "$dest"
  cp -r "$root/rtl" "$dest/"
  (cd "$root" && python3 dv/mutants/schema.py --tree "$dest" --plain "$id") >/dev/null
}

# the schema with select K against the copy with row K alone, and with no select against rtl/
check_one() {
  local id=$1 dir=$out/check/$1 row unit file top
  mkdir -p "$dir"
  row=$(rows | awk -F '\t' -v id="$id" '$1 == id')
  unit=$(field "$row" 2)
  file=$(field "$row" 4)
  top=$(basename "$file" .v)
  if ! plain_copy "$id" "$dir/plain"; then
    echo "FAIL $id the row does not apply to a plain copy" >"$dir/result"
    return
  fi
  parameter_sets "$top" | while read -r set; do
    [ "$set" = default ] && set=""
    mkdir -p "$dir/${set:+parameters}"
    echo "$(equivalent "$dir/${set:+parameters}" "$dir/plain" "$out/check_stage" "-DSFH_MUTANT_SELECT=$(number "$id")" "$unit" "$top" "$set") $id $top${set:+ ($set)} with select $(number "$id") against the copy with $id alone"
  done >"$dir/result"
}

check_file() {
  local file=$1 unit top dir
  unit=$(basename "$(dirname "$file")")
  top=$(basename "$file" .v)
  dir=$out/check/$top
  mkdir -p "$dir"
  parameter_sets "$top" | while read -r set; do
    [ "$set" = default ] && set=""
    mkdir -p "$dir/${set:+parameters}"
    echo "$(equivalent "$dir/${set:+parameters}" "$root" "$out/check_stage" "-DSFH_MUTANT_SELECT=0" "$unit" "$top" "$set") $top${set:+ ($set)} with no select against rtl/"
  done >"$dir/result"
}

check_schema() {
  local id file status=0 done_ids files
  schema_tree "$out/check_stage"
  done_ids=$(cat "$out/rows")
  files=$(for id in $done_ids; do field "$(rows | awk -F '\t' -v id="$id" '$1 == id')" 4; done | sort -u)

  if make -C "$out/check_stage" --no-print-directory lint-default >"$out/lint.log" 2>&1; then
    echo "PASS lint-default of the schema copy"
  else
    echo "FAIL lint-default of the schema copy, see $out/lint.log"
    status=1
  fi

  rm -rf "$out/check"
  for id in $done_ids; do
    throttle
    check_one "$id" &
  done
  for file in $files; do
    throttle
    check_file "$file" &
  done
  wait
  for id in $done_ids; do cat "$out/check/$id/result"; done
  for file in $files; do cat "$out/check/$(basename "$file" .v)/result"; done
  grep -qh '^FAIL' "$out"/check/*/result && status=1
  return $status
}

# one row on the schema bench, with the result in the form of run.sh
one_schema() {
  local id=$1 dir=$out/$1 row unit test note name seed base status
  mkdir -p "$dir"
  row=$(rows | awk -F '\t' -v id="$id" '$1 == id')
  unit=$(field "$row" 2)
  test=$(field "$row" 9)
  note=$(field "$row" 10)
  name=${test#*/}
  seed=${name##*:}
  name=${name%%:*}
  base=$out/baseline/${test//\//.}.result
  if ! grep -q '^PASS' "$base" 2>/dev/null; then
    echo "$id NOT-RUN $test does not pass on the schema bench without a select ($(cut -c1-80 "$base" 2>/dev/null))" >"$dir/result"
    return
  fi

  status=$(run_test "$out/tree" "$dir/test.log" top "$name" "$seed" +mutant="$(number "$id")")

  # the proof of an equivalent row needs that row alone applied to a copy
  if [[ $status == PASS* ]] && [[ $note == equivalent:* ]]; then
    plain_copy "$id" "$dir/plain"
  fi
  status=$(verdict "$status" "$note" "$dir/plain" "$dir" "$unit")
  echo "$id $status" >"$dir/result"
}

run_schema() {
  local id entry name seed rest tests
  schema_tree "$out/stage"
  cat "$out/schema.log"
  mkdir -p "$out/tree"
  rsync -rlp --checksum --delete --exclude=/build "$out/stage/" "$out/tree/"
  for id in $ids; do
    rm -f "$out/$id/result"
    if ! grep -qx "$id" "$out/rows"; then
      mkdir -p "$out/$id"
      echo "$id NOT-RUN no schema form, see $out/schema.log, run dv/mutants/run.sh $id" >"$out/$id/result"
    fi
  done
  rest=$(cat "$out/rows")

  # one build serves every row
  if ! build_bench "$out/tree" "$out/build.log" top; then
    for id in $rest; do
      echo "$id NOT-RUN build error, see $out/build.log" >"$out/$id/result"
    done
    summarize $ids
    return
  fi
  run_rows
}

# the rows of $out/rows on the bench already built in $out/tree
run_rows() {
  local id entry name seed rest tests
  rest=$(cat "$out/rows")
  for id in $ids; do
    mkdir -p "$out/$id"
    if grep -qx "$id" "$out/rows"; then
      rm -f "$out/$id/result"
    elif [ ! -f "$out/$id/result" ]; then
      echo "$id NOT-RUN not in the schema bench of $out" >"$out/$id/result"
    fi
  done

  # every test first runs with no select
  mkdir -p "$out/baseline"
  tests=$(tests_of $rest)
  for entry in $tests; do
    name=${entry#*/}
    seed=${name##*:}
    name=${name%%:*}
    throttle
    run_test "$out/tree" "$out/baseline/${entry//\//.}.log" top "$name" "$seed" \
      >"$out/baseline/${entry//\//.}.result" &
  done
  wait
  for entry in $tests; do
    printf 'baseline %s: %s\n' "$entry" "$(cat "$out/baseline/${entry//\//.}.result")"
  done

  for id in $rest; do
    throttle
    one_schema "$id" &
  done
  wait
  summarize $ids
}

# the whole run is one function, so that the script can be edited while it runs
main() {
  local option mode
  while getopts "cj:" option; do
    case $option in
      c) check=1 ;;
      j) jobs=$OPTARG ;;
      *) return 2 ;;
    esac
  done
  shift $((OPTIND - 1))
  mode=${1:-}
  case $mode in run | rows | check) ;; *) echo "usage: $0 [-c] [-j JOBS] run | rows | check [ID...]"; return 2 ;; esac
  shift

  # rows on the top-level bench unless named
  if [ $# -gt 0 ]; then
    ids="$*"
  else
    benches=top
    ids=$(selected)
  fi

  case $mode in
    run) run_schema ;;
    rows) run_rows ;;
    check) check_schema ;;
  esac
}

main "$@"; exit $?
