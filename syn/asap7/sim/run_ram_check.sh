#!/usr/bin/env bash
# usage: run_ram_check.sh <repository> <build folder>
set -euo pipefail

root=$1
out=$2
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
mkdir -p "$out"

python3 "$root/syn/asap7/sim/gen_macro_models.py" "$platform" "$out/macro_models.v"

# depth width addr_w, then the expected macro of each wrapper and its count
configs=(
  "16 8 4 - 0 - 0"
  "64 64 6 - 0 - 0"
  "1024 25 10 fakeram7_256x32 4 fakeregfile_128x64 4"
  "512 180 9 fakeram_256x64 6 fakeregfile_128x64 12"
  "4096 128 12 fakeram_256x128 16 fakeregfile_128x64 64"
  "4096 274 12 fakeram7_2048x39 16 fakeregfile_128x64 160"
  "8192 13 13 fakeram_512x8 32 fakeregfile_128x64 16"
  "300 70 9 fakeram7_64x25 15 fakeregfile_128x64 6"
  "512 12 9 fakeram_512x8 2 fakeregfile_128x64 1"
  "4096 26 12 fakeram7_2048x39 2 fakeregfile_128x64 16"
  "64 100 6 fakeram7_64x25 4 fakeregfile_64x64 2"
  "32 150 5 fakeram_32x46 4 fakeregfile_32x46 4"
)

failures=0
for config in "${configs[@]}"; do
  read -r depth width addr_w sp_macro sp_count rf_macro rf_count <<<"$config"
  name="${depth}x${width}"
  params=(-P sfh_ram_tb.DEPTH="$depth" -P sfh_ram_tb.WIDTH="$width" -P sfh_ram_tb.ADDR_W="$addr_w")

  iverilog -g2005 -o "$out/$name.ref.vvp" "${params[@]}" "$root/syn/asap7/sim/sfh_ram_tb.v" \
    "$root/rtl/common/sfh_ram_sp.v" "$root/rtl/common/sfh_ram_1r1w.v"
  iverilog -g2005 -o "$out/$name.asap7.vvp" "${params[@]}" "$root/syn/asap7/sim/sfh_ram_tb.v" \
    "$root/syn/asap7/sfh_ram_sp.v" "$root/syn/asap7/sfh_ram_1r1w.v" "$out/macro_models.v"
  vvp -n "$out/$name.ref.vvp" | grep -v '^VCD\|finish' >"$out/$name.ref.log"
  vvp -n "$out/$name.asap7.vvp" | grep -v '^VCD\|finish' >"$out/$name.asap7.log"

  grep -v '^macro ' "$out/$name.asap7.log" >"$out/$name.asap7.trace" || true
  grep -v '^macro ' "$out/$name.ref.log" >"$out/$name.ref.trace" || true

  verdict=pass
  lines=$(wc -l <"$out/$name.ref.trace")
  if ((lines != depth + 6000)); then
    verdict="fail (reference trace has $lines lines)"
  elif ! cmp -s "$out/$name.ref.trace" "$out/$name.asap7.trace"; then
    first=$({ diff "$out/$name.ref.trace" "$out/$name.asap7.trace" || true; } | sed -n 2p)
    verdict="fail (traces differ, first: $first)"
  fi

  # the comparison means little unless most reads return defined words
  defined=$(awk '$2 !~ /[xX]/ && $3 !~ /[xX]/' "$out/$name.ref.trace" | wc -l)
  if [[ $verdict == pass ]] && ((defined < 4000)); then
    verdict="fail (only $defined cycles with defined read data)"
  fi

  for port in sp rf; do
    if [[ $port == sp ]]; then macro=$sp_macro count=$sp_count; else macro=$rf_macro count=$rf_count; fi
    prefix=$([[ $port == sp ]] && echo u_sp || echo u_rf)
    found=$(grep -c "^macro .* sfh_ram_tb\.$prefix\." "$out/$name.asap7.log" || true)
    kind=$({ grep "^macro .* sfh_ram_tb\.$prefix\." "$out/$name.asap7.log" || true; } | awk '{print $2}' | sort -u | tr '\n' ' ')
    expected_kind=$([[ $macro == - ]] && echo "" || echo "$macro ")
    if [[ $verdict == pass ]] && { ((found != count)) || [[ $kind != "$expected_kind" ]]; }; then
      verdict="fail ($port maps to ${kind:-flops}x$found, expected $macro x$count)"
    fi
  done

  printf '%-10s sp %-18s x%-4s 1r1w %-20s x%-4s %s\n' "$name" "$sp_macro" "$sp_count" "$rf_macro" "$rf_count" "$verdict"
  [[ $verdict == pass ]] || failures=$((failures + 1))
done

if ((failures > 0)); then
  echo "ram check: $failures configuration(s) failed"
  exit 1
fi
echo "ram check: all ${#configs[@]} configurations match the generic wrappers"
