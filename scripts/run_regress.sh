#!/usr/bin/env bash
# =============================================================================
# run_regress.sh
# Top-level tests over many seeds in both builds
# =============================================================================

# Usage: scripts/run_regress.sh OUT_DIR [test ...]
# SEEDS (default 1 to 10), BUILDS (default "small large") and JOBS (parallel
# runs and build jobs, default 2) may be set. Each build is made by
# scripts/run_top.sh first, unless REUSE=1 is set and its binary exists.
# STOP_AT (a time that date -d reads) starts no run after that time. Runs
# are ordered seed by seed, so a stopped regression has run every test of the
# build on the lower seeds.
set -u -o pipefail

out=${1:?usage: scripts/run_regress.sh OUT_DIR [test ...]}
shift
wanted=("$@")
seeds=${SEEDS:-1 2 3 4 5 6 7 8 9 10}
builds=${BUILDS:-small large}
jobs=${JOBS:-2}
results=$out/regress
mkdir -p "$results"
rm -f "$results"/*.txt

stop_at=0
if [[ -n ${STOP_AT:-} ]]; then
  stop_at=$(date -d "$STOP_AT" +%s) || exit 1
fi
export stop_at

# One run, its verdict line in its own file
run_one() {
  local bin=$1 build=$2 name=$3 seed=$4 logdir=$5
  local log=$logdir/${name}_$seed.log
  local verdict=$logdir/verdict/${name}_$seed.txt
  local rc start
  if [[ $stop_at -ne 0 && $(date +%s) -ge $stop_at ]]; then
    echo "NOTRUN top $build $name seed=$seed" >"$verdict"
    return
  fi
  start=$(date +%s)
  timeout 900 "$bin" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -Eq '^[0-9]+ passed, 0 failed' "$log" \
     && ! grep -Eq '%Error|%Fatal|Assertion failed' "$log"; then
    echo "PASS top $build $name seed=$seed time=$(($(date +%s) - start))" >"$verdict"
  else
    echo "FAIL top $build $name seed=$seed rc=$rc time=$(($(date +%s) - start))" >"$verdict"
  fi
}
export -f run_one

for build in $builds; do
  bin=$out/top_$build/obj/tb_top
  logdir=$results/logs_$build
  rm -rf "$logdir"
  mkdir -p "$logdir/verdict"

  # Build only: a test name that no list holds selects no run
  if [[ $stop_at -ne 0 && $(date +%s) -ge $stop_at ]]; then
    echo "NOTRUN top $build build" | tee "$results/$build.txt"
    continue
  fi
  if [[ ${REUSE:-0} != 1 || ! -x $bin ]]; then
    rm -f "$bin"
    JOBS=$jobs nice -n 5 scripts/run_top.sh "$build" "$out" "-" >/dev/null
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

  runs=$logdir/runs.txt
  for seed in $seeds; do
    for name in "${names[@]}"; do
      echo "$bin $build $name $seed $logdir"
    done
  done >"$runs"
  xargs -r -P "$jobs" -L 1 nice -n 5 bash -c 'run_one "$@"' _ <"$runs"

  # Verdicts in run order, and a run without one fails
  while read -r _ _ name seed _; do
    if [[ -s $logdir/verdict/${name}_$seed.txt ]]; then
      cat "$logdir/verdict/${name}_$seed.txt"
    else
      echo "FAIL top $build $name seed=$seed no verdict"
    fi
  done <"$runs" >"$results/$build.txt"
done

cat "$results"/*.txt
notrun=$(cat "$results"/*.txt | grep -c '^NOTRUN')
scripts/summarize.sh "$results"
status=$?

# A run that was not started is not a pass
if [[ $notrun -ne 0 ]]; then
  echo "$notrun run(s) not started before STOP_AT"
  status=1
fi
exit $status
