#!/usr/bin/env bash
# =============================================================================
# pnr.sh
# Layout runs of units through the OpenROAD flow
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
num_cores=${NUM_CORES:-2}
file_list=${PNR_FILE_LIST:-$root/rtl/snz_d2d.f}
plan=${PNR_PLAN:-$root/syn/pnr_plan.txt}
pnr_dir=$root/build/pnr

# -----------------------------------------------------------------------------
# One layout: module, tag (- for none), parameters (empty for defaults)
# -----------------------------------------------------------------------------
run_one() {
  local unit=$1 tag=$2 params=$3
  local name=$unit
  [ "$tag" != "-" ] && name=${unit}_${tag}
  local dir=$pnr_dir/$name

  rm -rf "$dir"
  mkdir -p "$dir"
  echo "$params" > "$dir/params.txt"

  local start
  start=$(date +%s)
  env TMPDIR=/tmp nice -n 5 make --no-print-directory -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" WORK_HOME="$dir" \
    SNZ_FILE_LIST="$file_list" VERILOG_TOP_PARAMS="$params" \
    SYNTH_HIERARCHICAL=1 NUM_CORES="$num_cores" finish > "$dir/flow.log" 2>&1
  local status=$?
  echo "runtime_s $(( $(date +%s) - start ))" > "$dir/runtime.txt"
  if [ $status -ne 0 ]; then
    echo "FAIL $name: flow stopped, see $dir/flow.log"
    return 1
  fi
  python3 "$root/scripts/check_pnr.py" --name "$name" "$dir"
}

# -----------------------------------------------------------------------------
# One unit from the command line, or every row of the plan
# -----------------------------------------------------------------------------
if [ $# -ge 1 ] && [ -n "$1" ]; then
  unit=$1
  params=${2:-}
  tag=${3:-}
  if [ -z "$tag" ]; then
    if [ -n "$params" ]; then
      tag=$(echo "$params" | tr 'A-Z ' 'a-z_')
    else
      tag=-
    fi
  fi
  run_one "$unit" "$tag" "$params"
  exit $?
fi

[ -f "$plan" ] || { echo "FAIL no layout plan $plan"; exit 1; }
failed=0
while read -r unit tag rest; do
  case $unit in ''|'#'*) continue ;; esac
  params=$rest
  [ "$params" = "-" ] && params=
  run_one "$unit" "$tag" "$params" || failed=1
done < <(grep -v '^\s*#' "$plan")
exit $failed
