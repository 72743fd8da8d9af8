#!/usr/bin/env bash
# =============================================================================
# run_top.sh
# Build the top testbench once and run its tests
# =============================================================================
set -u -o pipefail

build=$1
out=$2
only=${3:-}
jobs=${JOBS:-$(nproc)}
small=0
[[ $build == small ]] && small=1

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
# Verilator writes into a fresh folder. Files equal to those already in obj
# keep their old time stamps, so make compiles only the split files that
# changed. TOP_REFERENCE names another build's obj folder to start from,
# which a mutant uses to compile two files instead of eighty.
# Verilator groups the small C++ files by its -j value, so a build that
# starts from a reference keeps the reference's value.
rm -rf "$dir/gen"
mkdir -p "$dir/obj"
groups=$jobs
if [[ -n ${TOP_REFERENCE:-} && -d $TOP_REFERENCE && ! -e $dir/obj/Vtb_top.mk ]]; then
  cp -a "$TOP_REFERENCE/." "$dir/obj/"
  # Sources outside obj are named relative to the reference, so their
  # objects are compiled again
  for dep in $(grep -l '\.\./' "$dir"/obj/*.d 2>/dev/null); do
    rm -f "$dep" "${dep%.d}.o"
  done
fi
[[ -s $dir/obj/groups.txt ]] && groups=$(cat "$dir/obj/groups.txt")

# Coverage registers every point in one start-up function per module, and
# g++ takes time that grows faster than its length (21 minutes of CPU time in
# the large build). Functions are therefore split at 1,000 statements.
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      "${coverage[@]}" --output-split-cfuncs 1000 -j "$groups" -GSMALL=$small \
      -f rtl/snz_d2d.f -f dv/tb/files.f --top-module tb_top \
      -LDFLAGS -lz -Mdir "$dir/gen" -o tb_top >"$dir/build.log" 2>&1; then
  echo "FAIL top $build build" | tee "$result"
  tail -20 "$dir/build.log"
  exit 0
fi

changed=0
for file in "$dir"/gen/*; do
  name=${file##*/}
  if ! cmp -s "$file" "$dir/obj/$name"; then
    cp "$file" "$dir/obj/$name"
    changed=$((changed + 1))
  fi
done
echo "$changed generated files changed" >>"$dir/build.log"
echo "$groups" >"$dir/obj/groups.txt"

# Code run once at start-up (the Slow files) is compiled without
# optimization, as in Verilator's own makefile, and everything else at -O1
if ! make -C "$dir/obj" -f Vtb_top.mk -j "$jobs" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
      >>"$dir/build.log" 2>&1; then
  echo "FAIL top $build build" | tee "$result"
  tail -20 "$dir/build.log"
  exit 0
fi
rm -rf "$dir/gen"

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
