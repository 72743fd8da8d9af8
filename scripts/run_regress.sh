#!/usr/bin/env bash
# =============================================================================
# run_regress.sh
# Top-level tests over many seeds in both builds
# =============================================================================

# Usage: scripts/run_regress.sh OUT_DIR [test ...]
# SEEDS (default 1 to 10), BUILDS (default "large small") and JOBS (parallel
# runs, default 2) may be set. Each build is made by scripts/run_top.sh
# first, unless REUSE=1 is set and its binary exists.
set -u -o pipefail

out=${1:?usage: scripts/run_regress.sh OUT_DIR [test ...]}
shift
wanted=("$@")
seeds=${SEEDS:-1 2 3 4 5 6 7 8 9 10}
builds=${BUILDS:-large small}
jobs=${JOBS:-2}
results=$out/regress
mkdir -p "$results"
rm -f "$results"/*.txt

# One run: the verdict line as run_top.sh writes it
run_one() {
  local bin=$1 build=$2 name=$3 seed=$4 logdir=$5
  local log=$logdir/${name}_$seed.log rc
  timeout 900 "$bin" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -Eq '^[0-9]+ passed, 0 failed' "$log" \
     && ! grep -Eq '%Error|%Fatal|Assertion failed' "$log"; then
    echo "PASS top $build $name seed=$seed"
  else
    echo "FAIL top $build $name seed=$seed rc=$rc"
  fi
}
export -f run_one

for build in $builds; do
  bin=$out/top_$build/obj/tb_top
  logdir=$out/regress/logs_$build
  mkdir -p "$logdir"

  # Build only: a test name that no list holds selects no run
  if [[ ${REUSE:-0} != 1 || ! -x $bin ]]; then
    rm -f "$bin"
    nice -n 5 scripts/run_top.sh "$build" "$out" "-" >/dev/null
    if [[ ! -x $bin ]]; then
      echo "FAIL top $build build" | tee "$results/$build.txt"
      continue
    fi
  fi

  # Test names listed for this build
  names=()
  while read -r name list _; do
    [[ -z ${name:-} ]] && continue
    [[ ",$list," == *",$build,"* ]] || continue
    if [[ ${#wanted[@]} -ne 0 ]]; then
      [[ " ${wanted[*]} " == *" $name "* ]] || continue
    fi
    names+=("$name")
  done < <(cat dv/tests/*tests.txt | grep -v '^\s*#')
  if [[ ${#names[@]} -eq 0 ]]; then
    echo "FAIL top $build no test selected" | tee "$results/$build.txt"
    continue
  fi

  for name in "${names[@]}"; do
    for seed in $seeds; do
      echo "$bin $build $name $seed $logdir"
    done
  done | xargs -P "$jobs" -L 1 nice -n 5 bash -c 'run_one "$@"' _ | sort >"$results/$build.txt"
done

cat "$results"/*.txt
scripts/summarize.sh "$results"
