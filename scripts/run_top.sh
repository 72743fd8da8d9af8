#!/usr/bin/env bash
# =============================================================================
# run_top.sh
# Build the top testbench once and run its tests
# =============================================================================
set -u -o pipefail

build=$1
out=$2
only=${3:-}
small=0
[[ $build == small ]] && small=1

dir=$out/top_$build
mkdir -p "$dir" "$out/results"
result=$out/results/top_$build.txt
: >"$result"

# Build
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -CFLAGS -O1 -j "$(nproc)" -GSMALL=$small \
      -f rtl/snz_d2d.f -f dv/tb/files.f --top-module tb_top \
      -LDFLAGS -lz -Mdir "$dir/obj" -o tb_top >"$dir/build.log" 2>&1; then
  echo "FAIL top $build build" | tee "$result"
  tail -20 "$dir/build.log"
  exit 0
fi

# Tests: name, builds, seeds
cat dv/tests/*tests.txt | grep -v '^\s*#' | while read -r name builds seeds; do
  [[ -z ${name:-} ]] && continue
  [[ ",$builds," == *",$build,"* ]] || continue
  [[ -n $only && $name != "$only" ]] && continue
  for seed in ${seeds//,/ }; do
    log=$dir/${name}_$seed.log
    timeout 900 "$dir/obj/tb_top" +TEST="$name" +SEED="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]] && grep -Eq '^[0-9]+ passed, 0 failed' "$log" \
       && ! grep -Eq '%Error|%Fatal|Assertion failed' "$log"; then
      echo "PASS top $build $name seed=$seed" >>"$result"
    else
      echo "FAIL top $build $name seed=$seed rc=$rc" >>"$result"
    fi
    grep -E '^(TARGET|MEASURE)' "$log" | sed "s/^/  $build $name: /" >>"$result"
  done
done
cat "$result"
