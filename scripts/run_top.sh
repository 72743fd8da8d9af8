#!/usr/bin/env bash
# =============================================================================
# run_top.sh
# Build the top testbench once and run its tests
# =============================================================================
set -u -o pipefail

source "$(dirname "$0")/verilate.sh"

build=$1
out=$2
only=${3:-}
jobs=${JOBS:-$(nproc)}

# Build names: large and small are the released adapter, _fec sets FEC on
# both dies and _mix on die A only
fec=()
case $build in
  large | small) ;;
  large_fec | small_fec) fec=(+define+SNZ_TB_FEC -GFEC=1 -GFEC_FAR=1) ;;
  large_mix | small_mix) fec=(+define+SNZ_TB_FEC -GFEC=1 -GFEC_FAR=0) ;;
  *)
    echo "FAIL top $build unknown build"
    exit 1
    ;;
esac
small=0
[[ $build == small* ]] && small=1

dir=$out/top_$build
mkdir -p "$dir" "$out/results"
result=$out/results/top_$build.txt
: >"$result"

# Line, branch and covergroup counts in the same build when asked
coverage=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  coverage=(--coverage-line --coverage-user)
fi

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# TOP_REFERENCE names another build's obj folder to start from (a mutant).
# Coverage registers every point in one start-up function per module, and
# g++ takes time that grows faster than its length (21 minutes of CPU time in
# the large build). Functions are therefore split at 1,000 statements.
verilate_start "$dir" "${TOP_REFERENCE:-}" Vtb_top.mk
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      "${coverage[@]}" --output-split-cfuncs 1000 -j "$groups" -GSMALL=$small "${fec[@]}" \
      -f rtl/snz_d2d.f -f dv/tb/files.f --top-module tb_top \
      -LDFLAGS -lz -Mdir "$dir/gen" -o tb_top >"$dir/build.log" 2>&1 \
   || ! verilate_compile "$dir" Vtb_top.mk; then
  echo "FAIL top $build build" | tee "$result"
  tail -20 "$dir/build.log"
  exit 0
fi

# -----------------------------------------------------------------------------
# Tests: name, builds, seeds, run JOBS at a time
# -----------------------------------------------------------------------------
run_test() {
  local name=$1 seed=$2
  local log=$dir/${name}_$seed.log
  local verdict=$dir/verdict/${name}_$seed.txt
  local plusargs=()
  [[ ${COVERAGE:-0} == 1 ]] && plusargs=(+COVER +verilator+coverage+file+"$dir/coverage/${name}_$seed.dat")

  timeout 900 "$dir/obj/tb_top" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "${plusargs[@]}" >"$log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -Eq '^[0-9]+ passed, 0 failed' "$log" \
     && ! grep -Eq '%Error|%Fatal|Assertion failed' "$log"; then
    echo "PASS top $build $name seed=$seed" >"$verdict"
  else
    echo "FAIL top $build $name seed=$seed rc=$rc" >"$verdict"
  fi
  grep -E '^(TARGET|MEASURE)' "$log" | sed "s/^/  $build $name: /" >>"$verdict"
}
export -f run_test
export dir build

rm -rf "$dir/verdict" "$dir/coverage"
mkdir -p "$dir/verdict" "$dir/coverage"
runs=$dir/runs.txt
cat dv/tests/*tests.txt | grep -v '^\s*#' | while read -r name builds seeds; do
  [[ -z ${name:-} ]] && continue
  [[ ",$builds," == *",$build,"* ]] || continue
  [[ -n $only && $name != "$only" ]] && continue
  for seed in ${seeds//,/ }; do
    echo "$name $seed"
  done
done >"$runs"

# A build with no test listed has checked nothing
if [[ ! -s $runs ]]; then
  echo "FAIL top $build ${only:-every test} not listed for this build" | tee "$result"
  exit 0
fi

xargs -P "$jobs" -L 1 bash -c 'run_test "$@"' _ <"$runs"

# Verdicts in list order, and a missing one fails
while read -r name seed; do
  if [[ -s $dir/verdict/${name}_$seed.txt ]]; then
    cat "$dir/verdict/${name}_$seed.txt" >>"$result"
  else
    echo "FAIL top $build $name seed=$seed no verdict" >>"$result"
  fi
done <"$runs"
cat "$result"
