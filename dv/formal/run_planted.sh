#!/usr/bin/env bash
# =============================================================================
# run_planted.sh
# Planted receive window faults against the window proof
# =============================================================================
set -u -o pipefail

out=${1:-build}/formal/planted
jobs=${FORMAL_JOBS:-2}
table=dv/formal/planted.tsv
rtl=rtl/link_rx/snz_link_rx_fec_window.sv
proof=dv/formal/proofs/link_rx_fec_window.sby
rm -rf "$out"
mkdir -p "$out"

rows() {
  grep -v '^\s*#' "$table" | awk -F'\t' 'NR > 1'
}

# -----------------------------------------------------------------------------
# Copies
# -----------------------------------------------------------------------------
# The line must be found exactly once, and the proof must read the copy
while IFS=$'\t' read -r name expect old new; do
  dir=$out/$name
  mkdir -p "$dir"
  if ! python3 - "$rtl" "$dir/snz_link_rx_fec_window.sv" "$old" "$new" <<'PY'
import sys
source, target, old, new = sys.argv[1:5]
lines = open(source).read().split("\n")
found = [i for i, line in enumerate(lines) if line.strip() == old]
if len(found) != 1:
    sys.exit(f"{len(found)} lines of {source} read: {old}")
line = lines[found[0]]
lines[found[0]] = line[: len(line) - len(line.lstrip())] + new
open(target, "w").write("\n".join(lines))
PY
  then
    echo "FAIL planted $name line not found" >"$dir/result"
    continue
  fi
  sed "s#^$rtl\$#$dir/snz_link_rx_fec_window.sv#" "$proof" >"$dir/window.sby"
  if ! grep -qx "$dir/snz_link_rx_fec_window.sv" "$dir/window.sby"; then
    echo "FAIL planted $name proof file list not changed" >"$dir/result"
    continue
  fi
  echo "$expect" >"$dir/expect"
done < <(rows)

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# A kill is a counterexample from reset, never an undecided proof or an error
run_one() {
  local dir=$1
  local name expect start rc status secs
  name=$(basename "$dir")
  expect=$(cat "$dir/expect")
  start=$(date +%s)
  TMPDIR=/tmp timeout 900 sby -f -d "$dir/run" "$dir/window.sby" >"$dir/run.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  status=$(awk '{print $1}' "$dir/run/status" 2>/dev/null)
  [[ -z $status ]] && status="ERROR(rc=$rc)"
  [[ $rc -eq 124 ]] && status=TIMEOUT
  if [[ $status == "$expect" ]]; then
    echo "PASS planted $name $status as listed ${secs}s" >"$dir/result"
  else
    echo "FAIL planted $name $status, listed $expect ${secs}s" >"$dir/result"
  fi
}
export -f run_one

ls -d "$out"/*/ 2>/dev/null | while read -r dir; do
  [[ -s $dir/expect ]] && echo "${dir%/}"
done | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
# A fault without a result fails
total=0
failed=0
while IFS=$'\t' read -r name expect old new; do
  total=$((total + 1))
  line=$(cat "$out/$name/result" 2>/dev/null)
  [[ -z $line ]] && line="FAIL planted $name no result"
  echo "$line"
  [[ $line == PASS* ]] || failed=$((failed + 1))
done < <(rows)
echo "planted: $((total - failed)) of $total faults ended as listed"
[[ $total -gt 0 && $failed -eq 0 ]]
