#!/usr/bin/env bash
# =============================================================================
# run_unit.sh
# Build and run one unit testbench in one build
# =============================================================================
set -u -o pipefail

source "$(dirname "$0")/verilate.sh"

unit=$1
build=$2
out=$3
small=0
extra=()
[[ $build == small ]] && small=1
# The ingress also runs with its parity checks switched off, and the packer
# with the payload slot limit of FEC mode in the large build
[[ $build == nocheck ]] && extra=(-GCHECK=0)
[[ $build == fec ]] && extra=(-GSLOT_LIMIT=13)

# Line and branch counts when asked
coverage=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  coverage=(--coverage-line)
fi

dir=$out/unit_${unit}_${build}
mkdir -p "$dir" "$out/results"
result=$out/results/unit_${unit}_${build}.txt
seeds=$(grep -v '^\s*#' "dv/unit/$unit/seeds.txt" 2>/dev/null | tr '\n' ' ')
[[ -z $seeds ]] && seeds="1"

# Build
verilate_start "$dir" "${UNIT_REFERENCE:-}" "Vtb_$unit.mk"
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --output-split-cfuncs 1000 -j "$groups" -GSMALL=$small "${extra[@]}" "${coverage[@]}" \
      -f "dv/unit/$unit/files.f" --top-module "tb_$unit" \
      -Mdir "$dir/gen" -o "tb_$unit" >"$dir/build.log" 2>&1 \
   || ! verilate_compile "$dir" "Vtb_$unit.mk"; then
  echo "FAIL unit $unit $build build" | tee "$result"
  tail -20 "$dir/build.log"
  exit 0
fi

# Run every seed
: >"$result"
rm -rf "$dir/coverage"
mkdir -p "$dir/coverage"
for seed in $seeds; do
  log=$dir/seed_$seed.log
  timeout 600 "$dir/obj/tb_$unit" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"$dir/coverage/seed_$seed.dat" >"$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -Eq '^[0-9]+ passed, 0 failed' "$log" \
     && ! grep -Eq '%Error|%Fatal|Assertion failed' "$log"; then
    echo "PASS unit $unit $build seed=$seed" >>"$result"
  else
    echo "FAIL unit $unit $build seed=$seed rc=$rc" >>"$result"
    tail -5 "$log"
  fi
done
cat "$result"
