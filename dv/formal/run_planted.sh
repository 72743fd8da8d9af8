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

# One fault: a copy of the window with the line replaced, and the proof with
# the copy in place of the RTL file
run_one() {
  local name=$1 expect=$2 old=$3 new=$4 out=$5
  local dir=$out/$name start rc status
  mkdir -p "$dir"

  if ! python3 - "$rtl" "$dir/snz_link_rx_fec_window.sv" "$old" "$new" <<'PY'; then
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
    echo "FAIL planted $name line not found" >"$dir/result"
    return
  fi

  sed "s#^$rtl\$#$dir/snz_link_rx_fec_window.sv#" "$proof" >"$dir/window.sby"
  if ! grep -qx "$dir/snz_link_rx_fec_window.sv" "$dir/window.sby"; then
    echo "FAIL planted $name proof file list not changed" >"$dir/result"
    return
  fi

  start=$(date +%s)
  TMPDIR=/tmp timeout 900 sby -f -d "$dir/run" "$dir/window.sby" >"$dir/run.log" 2>&1
  rc=$?
  status=$(awk '{print $1}' "$dir/run/status" 2>/dev/null)
  [[ -z $status ]] && status="ERROR(rc=$rc)"
  [[ $rc -eq 124 ]] && status=TIMEOUT

  # A kill is a counterexample from reset, never an undecided proof or an error
  if [[ $status == "$expect" ]]; then
    echo "PASS planted $name $status as listed $(( $(date +%s) - start ))s" >"$dir/result"
  else
    echo "FAIL planted $name $status, listed $expect $(( $(date +%s) - start ))s" >"$dir/result"
  fi
}
export -f run_one
export rtl proof

grep -v '^\s*#' "$table" | awk -F'\t' 'NR > 1' |
  while IFS=$'\t' read -r name expect old new; do
    printf '%s\0%s\0%s\0%s\0%s\0' "$name" "$expect" "$old" "$new" "$out"
  done | xargs -0 -n 5 -P "$jobs" bash -c 'run_one "$@"' _

# Summary, and a fault without a result fails
total=0
failed=0
while IFS=$'\t' read -r name expect old new; do
  total=$((total + 1))
  line=$(cat "$out/$name/result" 2>/dev/null)
  [[ -z $line ]] && line="FAIL planted $name no result"
  echo "$line"
  [[ $line == PASS* ]] || failed=$((failed + 1))
done < <(grep -v '^\s*#' "$table" | awk -F'\t' 'NR > 1')
echo "planted: $((total - failed)) of $total faults ended as listed"
[[ $total -gt 0 && $failed -eq 0 ]]
