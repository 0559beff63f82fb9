#!/usr/bin/env bash
# usage: dv/mutants/prove.sh [-j JOBS] ID[:PROOF]...
# Row ID is applied to a copy of rtl/ (gate/rtl) beside an unchanged copy (gold/rtl), and the proof
# dv/mutants/proofs/PROOF.sby (SymbiYosys) or PROOF.ys (the equivalence passes of Yosys) is run on
# the two, PROOF being ID unless named. A row named with another row's proof is a control and must
# fail that proof.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${MUTANT_PROOF_BUILD:-$root/build/mutants_proofs}
limit=${MUTANT_PROOF_LIMIT:-1800}
jobs=2

while getopts "j:" option; do
  case $option in
    j) jobs=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -gt 0 ] || { echo "usage: $0 [-j JOBS] ID[:PROOF]..."; exit 2; }

# print PASS, FAIL or the reason the proof did not decide
prove() {
  local id=$1 proof=$2 dir=$3 start code seconds
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r "$root/rtl" "$dir/gold/"
  cp -r "$root/rtl" "$dir/gate/"
  if ! (cd "$root" && python3 dv/mutants/schema.py --tree "$dir/gate" --plain "$id") >"$dir/apply.log" 2>&1; then
    echo "NOT-RUN the row does not apply, see $dir/apply.log"
    return
  fi
  if diff -rq "$dir/gold/rtl" "$dir/gate/rtl" >/dev/null; then
    echo "NOT-RUN the row left rtl/ unchanged"
    return
  fi
  cp "$root"/dv/mutants/proofs/"$proof".* "$dir/" 2>/dev/null
  start=$(date +%s)
  if [ -f "$dir/$proof.sby" ]; then
    (cd "$dir" && timeout "$limit" sby -f "$proof.sby") >"$dir/proof.log" 2>&1
    code=$?
    seconds=$(($(date +%s) - start))
    if [ -f "$dir/$proof/PASS" ]; then
      echo "PASS in $seconds s"
    elif [ -f "$dir/$proof/FAIL" ]; then
      echo "FAIL in $seconds s"
    else
      echo "NOT-RUN undecided after $seconds s, exit code $code"
    fi
  elif [ -f "$dir/$proof.ys" ]; then
    (cd "$dir" && timeout "$limit" yosys -q -l proof.log "$proof.ys") >/dev/null 2>&1
    code=$?
    seconds=$(($(date +%s) - start))
    if [ $code -eq 0 ] && grep -q 'Equivalence successfully proven' "$dir/proof.log"; then
      echo "PASS in $seconds s"
    elif grep -q 'unproven \$equiv cells' "$dir/proof.log"; then
      echo "FAIL in $seconds s"
    else
      echo "NOT-RUN undecided after $seconds s, exit code $code"
    fi
  else
    echo "NOT-RUN dv/mutants/proofs/$proof.sby or $proof.ys not found"
  fi
}

# row, proof and folder of an entry ID or ID:PROOF
parse() {
  id=${1%%:*}
  proof=${1#*:}
  dir=$out/$id
  [ "$proof" != "$1" ] && dir=$out/$id.control.$proof
}

# one line per row, a control passes when its proof fails
one() {
  local id proof dir result
  parse "$1"
  result=$(prove "$id" "$proof" "$dir")
  if [ "$proof" = "$id" ]; then
    case $result in
      PASS*) echo "PROVED $id equivalent by proofs/$proof ${result#PASS }" ;;
      *) echo "UNPROVED $id $result, see $dir/proof.log" ;;
    esac
  else
    case $result in
      FAIL*) echo "CONTROL $id fails proofs/$proof as it must, ${result#FAIL }" ;;
      *) echo "UNPROVED control $id on proofs/$proof: $result, see $dir/proof.log" ;;
    esac
  fi >"$dir.result"
}

mkdir -p "$out"
for entry in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  one "$entry" &
done
wait

status=0
for entry in "$@"; do
  parse "$entry"
  cat "$dir.result" 2>/dev/null || echo "UNPROVED $entry no result written"
  grep -q '^PROVED\|^CONTROL' "$dir.result" 2>/dev/null || status=1
done
exit $status
