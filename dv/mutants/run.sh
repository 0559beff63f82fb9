#!/usr/bin/env bash
# usage: dv/mutants/run.sh [-c] [-j JOBS] [-u "UNITS"] [-b "BENCHES"] all | baseline | ID... | tally DIR...
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
known_list=$root/dv/mutants/known_survivors.txt
out=${MUTANT_BUILD:-$root/build/mutants}
jobs=3
units=""
benches=""
check=0

TOP_LIMIT=${MUTANT_TOP_LIMIT:-900}
UNIT_LIMIT=${MUTANT_UNIT_LIMIT:-300}
BUILD_LIMIT=${MUTANT_BUILD_LIMIT:-3600}
BUILD_JOBS=${MUTANT_BUILD_JOBS:-2}
MOVE_WINDOW=${MUTANT_MOVE_WINDOW:-40}
TOP_OPT=${MUTANT_TOP_OPT:-}

# the generated C++ of a mutant differs from the unmutated build in a few files only
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
fi

# table rows
rows() {
  grep -v -e '^#' -e '^id	' -e '^[[:space:]]*$' "$table"
}

field() {
  printf '%s\n' "$1" | cut -f "$2"
}

# copy of the tree without build output or git
copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$dest" -xf -
}

# build one bench in a tree, the log goes to $2, with the optimisation of the ordinary build
build_bench() {
  local tree=$1 log=$2 bench=$3
  local flags=(-C "$tree" --no-print-directory NPROC="$BUILD_JOBS")
  # every bench keeps one object per generated file, so that ccache rebuilds only the few files
  # a one-line fault changes rather than a concatenated part of the model
  local separate="--output-groups 0"
  # MUTANT_TOP_OPT sets the C++ optimisation of the top-level testbench, the ordinary one if empty.
  # It replaces TB_OPT_VFLAGS, because Verilator takes the last of two OPT_FAST settings.
  local top_opt=()
  if [ -n "$TOP_OPT" ]; then
    top_opt=("TB_OPT_VFLAGS=-MAKEFLAGS OPT_FAST=$TOP_OPT -MAKEFLAGS OPT_SLOW=$TOP_OPT -MAKEFLAGS OPT_GLOBAL=$TOP_OPT")
  fi
  # every row builds in its own copy, so paths below the copy are hashed as relative paths
  export CCACHE_BASEDIR=$tree CCACHE_NOHASHDIR=true
  case $bench in
    top) timeout "$BUILD_LIMIT" make "${flags[@]}" TB_BUILD_JOBS="$BUILD_JOBS" VERILATOR="verilator $separate" \
      "${top_opt[@]}" tb-build >"$log" 2>&1 ;;
    fv) timeout "$BUILD_LIMIT" make "${flags[@]}" unit-fv UNIT_FV_RUNS= UNIT_FV_VFLAGS="$separate" >"$log" 2>&1 ;;
    spc) timeout "$BUILD_LIMIT" make "${flags[@]}" unit-spc UNIT_SPC_RUNS= UNIT_SPC_VFLAGS="$separate" >"$log" 2>&1 ;;
    *) echo "unknown bench $bench" >"$log"; return 1 ;;
  esac
}

# KILLED or SURVIVED from a test result; a survivor noted as equivalent counts only with a passing
# proof, by eqy of the named module in the mutated tree given, or by the row's own proof
# (equivalent: proofs/ID, run by prove.sh)
verdict() {
  local status=$1 note=$2 tree=$3 dir=$4 unit=$5 top proof
  case $status in
    FAIL*) status="KILLED ${status#FAIL }" ;;
    PASS*) status="SURVIVED ${status#PASS }" ;;
  esac
  if [[ $status == SURVIVED* ]] && [[ $note == equivalent:* ]]; then
    top=${note#equivalent:}
    top=${top# }
    top=${top%% *}
    if [[ $top == proofs/* ]]; then
      proof=$(MUTANT_PROOF_BUILD=$dir/proof "$root/dv/mutants/prove.sh" -j 1 "${top#proofs/}" 2>&1 | tail -n 1)
      if [[ $proof == PROVED* ]]; then
        status="EQUIVALENT ${proof#PROVED * equivalent }"
      else
        status="$status, $proof"
      fi
    else
      proof=$(prove_equivalent "$tree" "$dir" "$unit" "$top")
      if [ "$proof" = PASS ]; then
        status="EQUIVALENT eqy proves $top unchanged"
      else
        status="$status, $proof"
      fi
    fi
  fi
  echo "$status"
}

# run one test, print "PASS|FAIL|NOT-RUN detail", further arguments go to the test
run_test() {
  local tree=$1 log=$2 bench=$3 name=$4 seed=$5
  local bin limit code
  local args=(+test="$name" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" "${@:6}")
  case $bench in
    top) bin=$tree/build/tb/default/Vsfh_tb; limit=$TOP_LIMIT ;;
    fv) bin=$tree/build/unit_fv/obj/tb_sfh_fv; limit=$UNIT_LIMIT; args+=(+items=20000) ;;
    spc) bin=$tree/build/unit_spc/obj/tb_sfh_spc; limit=$UNIT_LIMIT ;;
  esac
  if [ ! -x "$bin" ]; then
    echo "NOT-RUN binary missing after the build"
    return
  fi
  (cd "$tree" && timeout "$limit" "$bin" "${args[@]}") >"$log" 2>&1
  code=$?

  local fail pass assertion
  fail=$(grep -E '^FAIL ' "$log" | tail -n 1)
  pass=$(grep -E '^PASS ' "$log" | tail -n 1)
  assertion=$(grep -E '%Error: .*(Assertion failed|\$fatal|\$error)|^%Fatal' "$log" | head -n 1)
  if [ -n "$fail" ]; then
    echo "$fail"
  elif [ -n "$assertion" ]; then
    echo "FAIL checker: $assertion"
  elif [ $code -eq 124 ]; then
    echo "NOT-RUN wall-clock limit of $limit s"
  elif [ -n "$pass" ] && [ $code -eq 0 ]; then
    echo "$pass"
  else
    echo "NOT-RUN no result line (exit code $code)"
  fi
}

# rows of the selected units and benches
selected() {
  rows | cut -f 1,2,9 | while read -r id unit test; do
    if [ -n "$units" ] && [[ " $units " != *" $unit "* ]]; then continue; fi
    if [ -n "$benches" ] && [[ " $benches " != *" ${test%%/*} "* ]]; then continue; fi
    echo "$id"
  done
}

# tests named by the given rows
tests_of() {
  local id
  for id in "$@"; do
    rows | awk -F '\t' -v id="$id" '$1 == id { print $9 }'
  done | grep -v '^-*$' | sort -u
}

# unmutated tree, one build per bench and one run per test of the given rows
baseline() {
  local bench_list bench entry name seed base=$out/baseline tests
  mkdir -p "$base"
  tests=$(tests_of "$@")
  bench_list=$(printf '%s\n' $tests | cut -d/ -f1 | sort -u)
  copy_tree "$base/tree"
  for bench in $bench_list; do
    (
      rm -f "$base/$bench".*.result
      if ! build_bench "$base/tree" "$base/build.$bench.log" "$bench"; then
        for entry in $(printf '%s\n' $tests | grep "^$bench/"); do
          echo "NOT-RUN build error, see $base/build.$bench.log" >"$base/${entry//\//.}.result"
        done
        exit 0
      fi
      for entry in $(printf '%s\n' $tests | grep "^$bench/"); do
        name=${entry#*/}
        seed=${name##*:}
        name=${name%%:*}
        run_test "$base/tree" "$base/${entry//\//.}.log" "$bench" "$name" "$seed" >"$base/${entry//\//.}.result"
      done
    ) &
  done
  wait
  for entry in $tests; do
    printf 'baseline %s: %s\n' "$entry" "$(cat "$base/${entry//\//.}.result" 2>/dev/null || echo 'NOT-RUN no result')"
  done
}

# equivalence of the mutated and unmutated module, print "PASS" or the reason it failed
prove_equivalent() {
  local tree=$1 dir=$2 unit=$3 top=$4 side src
  local list=()
  while read -r src; do
    [ -n "$src" ] && list+=("$src")
  done < <(cat "$root/rtl/common/common.f" "$root/rtl/$unit/$unit.f")
  {
    for side in gold gate; do
      printf '[%s]\nread_verilog -sv -I%s/rtl/include' "$side" "$root"
      for src in "${list[@]}"; do
        if [ $side = gold ]; then printf ' %s/%s' "$root" "$src"; else printf ' %s/%s' "$tree" "$src"; fi
      done
      printf '\nprep -top %s\nflatten\n\n' "$top"
    done
    printf '[collect *]\n\n[strategy sat]\nuse sat\ndepth 3\n'
  } >"$dir/equivalence.eqy"
  rm -rf "$dir/eqy"
  if ! command -v eqy >/dev/null 2>&1; then
    echo "eqy not found"
  elif timeout "$BUILD_LIMIT" eqy -f "$dir/equivalence.eqy" -d "$dir/eqy" >"$dir/eqy.log" 2>&1 \
      && [ -f "$dir/eqy/PASS" ]; then
    echo PASS
  else
    echo "eqy did not prove it, see $dir/eqy.log"
  fi
}

# one mutant: copy, check the line, apply, build, run
one() {
  local row=$1
  local id unit file line old new test note bench name seed dir tree current status
  id=$(field "$row" 1)
  unit=$(field "$row" 2)
  file=$(field "$row" 4)
  line=$(field "$row" 5)
  old=$(field "$row" 7)
  new=$(field "$row" 8)
  test=$(field "$row" 9)
  note=$(field "$row" 10)
  dir=$out/$id
  tree=$dir/tree
  mkdir -p "$dir"
  rm -f "$dir/result"

  if [ "$test" = "-" ] || [ -z "$test" ]; then
    echo "$id NOT-RUN no test named in the table" >"$dir/result"
    return
  fi
  bench=${test%%/*}
  name=${test#*/}
  seed=${name##*:}
  name=${name%%:*}

  base=$out/baseline/${test//\//.}.result
  if [ "$need_base" -eq 1 ] && [ ! -f "$base" ]; then
    echo "$id NOT-RUN no result for $test on the unmutated tree" >"$dir/result"
    return
  fi
  if [ -f "$base" ] && ! grep -q '^PASS' "$base"; then
    echo "$id NOT-RUN $test does not pass on the unmutated tree ($(cut -c1-80 "$base"))" >"$dir/result"
    return
  fi

  copy_tree "$tree"

  # a moved line is taken when the file holds the old text once, or when exactly one copy lies
  # within MOVE_WINDOW lines of the recorded line, because a common statement recurs in nearby
  # branches
  local found count near moved=""
  found=$(OLD_TEXT=$old awk '
    {
      text = $0
      sub(/^[[:space:]]+/, "", text)
      sub(/[[:space:]]+$/, "", text)
      if (text == ENVIRON["OLD_TEXT"]) print NR
    }' "$tree/$file" 2>/dev/null)
  count=$(printf '%s' "$found" | grep -c .)
  if [ "$count" -eq 0 ]; then
    echo "$id LINE-GONE $file no longer holds the old text" >"$dir/result"
    return
  fi
  if ! printf '%s\n' "$found" | grep -qx "$line"; then
    near=$found
    if [ "$count" -ne 1 ]; then
      near=$(printf '%s\n' "$found" | awk -v line="$line" -v window="$MOVE_WINDOW" \
        '$1 >= line - window && $1 <= line + window')
    fi
    if [ "$(printf '%s' "$near" | grep -c .)" -ne 1 ]; then
      echo "$id NOT-RUN line $line of $file no longer holds the old text, and not exactly one of its copies lies within $MOVE_WINDOW lines (lines $(echo $found | tr ' ' ,))" >"$dir/result"
      return
    fi
    moved=" (line $line moved to $near)"
    line=$near
  fi
  OLD_TEXT=$old NEW_TEXT=$new awk -v target="$line" '
    NR == target {
      match($0, /^[[:space:]]*/)
      print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]
      next
    }
    { print }' "$tree/$file" >"$tree/$file.mutant" && mv "$tree/$file.mutant" "$tree/$file"
  if diff -q "$root/$file" "$tree/$file" >/dev/null; then
    echo "$id NOT-RUN the mutant left the file unchanged" >"$dir/result"
    return
  fi
  diff "$root/$file" "$tree/$file" >"$dir/mutant.diff"

  if ! build_bench "$tree" "$dir/build.log" "$bench"; then
    echo "$id NOT-RUN build error, see $dir/build.log" >"$dir/result"
    return
  fi
  status=$(run_test "$tree" "$dir/test.log" "$bench" "$name" "$seed")
  status=$(verdict "$status" "$note" "$tree" "$dir" "$unit")
  echo "$id $status$moved" >"$dir/result"

  # a survivor's bench is kept for trying other tests on it
  if [[ $status != SURVIVED* ]]; then
    rm -rf "$tree/build"
  fi
}

# the whole run is one function, so that the script can be edited while it runs
main() {
  mkdir -p "$out"
  if [ "$1" = baseline ]; then
    baseline $(selected)
    return 0
  fi

  # every row of the table, from the results of the bench runs in the folders given
  if [ "$1" = tally ]; then
    shift
    result_dirs="$*"
    tally
    return $?
  fi

  need_base=0
  if [ "$1" = all ]; then
    ids=$(selected)
    need_base=1
    baseline $ids
  else
    ids="$*"
  fi

  for id in $ids; do
    row=$(rows | awk -F '\t' -v id="$id" '$1 == id')
    if [ -z "$row" ]; then
      echo "$id NOT-RUN no such row"
      continue
    fi
    # wait -n can return for a job that ended earlier, so the running jobs are counted
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    one "$row" &
  done
  wait

  summarize $ids
}

# result of a row, from the first of the result folders that holds one
result_dirs=""
result_of() {
  local dir
  for dir in ${result_dirs:-$out}; do
    if [ -f "$dir/$1/result" ]; then
      cat "$dir/$1/result"
      return
    fi
  done
  echo "$1 NOT-RUN no result written"
}

# one line per row, the totals, and the check of the survivor list
summarize() {
  local id result note known listed reason
  killed=0
  equivalent=0
  survived=0
  waived=0
  notrun=0
  failing=0
  for id in "$@"; do
    result=$(result_of "$id")
    note=$(rows | awk -F '\t' -v id="$id" '$1 == id { print $10 }')
    known=$(awk -v id="$id" '$1 == id' "$known_list" 2>/dev/null)
    case $(echo "$result" | cut -d' ' -f2) in
      KILLED)
        killed=$((killed + 1))
        if [ -n "$known" ]; then
          result="$result, but listed in $(basename "$known_list"): take it off the list"
          failing=$((failing + 1))
        fi
        ;;
      EQUIVALENT) equivalent=$((equivalent + 1)) ;;
      SURVIVED)
        survived=$((survived + 1))
        if [[ $note == waived:* ]]; then
          waived=$((waived + 1))
          result="$result ($note)"
        elif [ -n "$known" ]; then
          result="$result (known survivor)"
        else
          result="$result, not a known survivor"
          failing=$((failing + 1))
        fi
        ;;
      *) notrun=$((notrun + 1)); failing=$((failing + 1)) ;;
    esac
    echo "$result"
  done
  echo "$killed killed, $equivalent proved equivalent, $survived survived ($waived waived), $notrun not run"

  # every line of the list names a table row and gives a reason
  if [ ! -f "$known_list" ]; then
    echo "mutants: $known_list not found"
    failing=$((failing + 1))
  else
    while read -r listed reason; do
      case $listed in ''|'#'*) continue ;; esac
      if [ -z "$(rows | awk -F '\t' -v id="$listed" '$1 == id')" ] || [ -z "$reason" ]; then
        echo "mutants: $(basename "$known_list") line for $listed names no table row or gives no reason"
        failing=$((failing + 1))
      fi
    done <"$known_list"
  fi

  # a survivor must be waived or listed, a listed row that is killed leaves the list, and a row
  # that did not run is never a pass
  if [ $check -eq 1 ] && [ $failing -gt 0 ]; then
    echo "mutants: $failing rows survived unlisted, did not run, or were killed while listed"
    return 1
  fi
}

# the whole table with its counts, and the limit of two waived rows
tally() {
  local all total status=0 limit_failing=0 listed
  all=$(rows | cut -f 1)
  total=$(printf '%s\n' $all | grep -c .)
  summarize $all || status=1
  if [ "$waived" -gt 2 ]; then
    echo "mutants: $waived rows are waived, at most 2 may be"
    limit_failing=1
  fi
  listed=$(grep -v -e '^#' -e '^[[:space:]]*$' "$known_list" 2>/dev/null | grep -c .)
  echo "whole table: $total rows, $killed killed, $equivalent proved equivalent, $((survived - waived)) survived ($listed listed as known), $waived waived, $notrun not run"
  if [ $check -eq 1 ] && [ $limit_failing -eq 1 ]; then
    status=1
  fi
  return $status
}

# the schema runner takes the functions above without running anything
if [ "${BASH_SOURCE[0]}" = "$0" ]; then
  while getopts "cj:u:b:" option; do
    case $option in
      c) check=1 ;;
      j) jobs=$OPTARG ;;
      u) units=$OPTARG ;;
      b) benches=$OPTARG ;;
      *) exit 2 ;;
    esac
  done
  shift $((OPTIND - 1))
  [ $# -gt 0 ] || { echo "usage: $0 [-c] [-j JOBS] [-u UNITS] [-b BENCHES] all | baseline | ID... | tally DIR..."; exit 2; }
  main "$@"
  exit $?
fi
