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

# Summary. A proof listed in known_failures.txt must fail with a
# counterexample, and it is reported but not counted. Any other result that is
# not a pass (a counterexample, an undecided proof, a time-out or an error)
# fails the target, and so does a listed proof that passes.
known=$(grep -v '^\s*#' dv/formal/known_failures.txt 2>/dev/null | awk '{print $1}')
total=0
failed=0
expected=0
for sby in dv/formal/proofs/*.sby; do
  name=$(basename "$sby" .sby)
  total=$((total + 1))
  listed=0
  grep -qx "$name" <<<"$known" && listed=1
  line=$(cat "$out/$name.result" 2>/dev/null)
  [[ -z $line ]] && line="FAIL formal $name no result"
  if [[ $listed -eq 1 ]]; then
    if [[ $line == "FAIL formal $name FAIL "* ]]; then
      echo "KNOWN ${line}"
      expected=$((expected + 1))
    else
      echo "${line} (listed as a known failure)"
      failed=$((failed + 1))
    fi
  else
    echo "$line"
    [[ $line == PASS* ]] || failed=$((failed + 1))
  fi
done
echo "formal: $((total - failed - expected)) of $total proofs passed, $expected known failures, $failed failed"
[[ $failed -eq 0 ]]
