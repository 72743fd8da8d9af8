#!/usr/bin/env bash
# =============================================================================
# run_formal.sh
# Run every SymbiYosys proof and summarize
# =============================================================================
set -u -o pipefail

out=${1:-build}/formal
jobs=${FORMAL_JOBS:-2}
mkdir -p "$out"

# Each proof runs in its own folder and writes one result line
run_one() {
  local sby=$1 out=$2
  local name start rc status secs
  name=$(basename "$sby" .sby)
  start=$(date +%s)
  TMPDIR=/tmp timeout 900 sby -f -d "$out/$name" "$sby" >"$out/$name.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  status=$(cat "$out/$name/status" 2>/dev/null | awk '{print $1}')
  [[ -z $status ]] && status="ERROR(rc=$rc)"
  [[ $rc -eq 124 ]] && status="TIMEOUT"
  if [[ $status == PASS && $rc -eq 0 ]]; then
    echo "PASS formal $name ${secs}s" >"$out/$name.result"
  else
    echo "FAIL formal $name $status ${secs}s" >"$out/$name.result"
  fi
}
export -f run_one

rm -f "$out"/*.result
ls dv/formal/proofs/*.sby | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out"

# Summary, failing when any proof did not pass
total=0
failed=0
for sby in dv/formal/proofs/*.sby; do
  name=$(basename "$sby" .sby)
  total=$((total + 1))
  if [[ -f $out/$name.result ]]; then
    cat "$out/$name.result"
    grep -q '^PASS' "$out/$name.result" || failed=$((failed + 1))
  else
    echo "FAIL formal $name no result"
    failed=$((failed + 1))
  fi
done
echo "formal: $((total - failed)) of $total proofs passed"
[[ $failed -eq 0 ]]
