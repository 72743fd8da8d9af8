#!/usr/bin/env bash
# =============================================================================
# run_planted.sh
# FEC link bench against the stand-in, clean and with planted faults
# =============================================================================
set -u -o pipefail

source "$(dirname "$0")/../../../../scripts/verilate.sh"

build=$1
out=$2
small=0
[[ $build == small ]] && small=1

# Each fault and the section of the specification it breaks
plants=(
  "tx_window_wide        13.6.1 window of RETRY_DEPTH"
  "tx_no_skip            13.6.4 acknowledged numbers of a run skipped"
  "tx_go_back_n          13.6.4 only the requested numbers replayed"
  "tx_no_retrain_replay  13.6.6 replay of every unacknowledged flit"
  "tx_idle_plus_one      13.6.1 idle flit carries the next number"
  "rx_ack_h              13.6.2 acknowledge is e - 1"
  "rx_queue_in_retrain   13.6.3 no run queued during a retrain"
  "rx_count_before_sync  13.5 counting from the first good flit"
  "rx_lane               13.4.4 lane of a corrected symbol"
  "rx_found_from_e       13.6.2 found run starts at the old h"
  "rx_deliver_at_held    13.6.2 held copy delivered at a held e"
  "rx_timer_takes_held   13.6.3 timer run stops before a held number"
  "rx_dup_not_counted    13.10.3 DUPLICATES"
)

dir=$out/link_fec_standin_$build
mkdir -p "$dir" "$out/results"
result=$out/results/link_fec_planted_$build.txt

# Build
verilate_start "$dir" "" "Vtb_link_fec.mk"
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --output-split-cfuncs 1000 -j "$groups" -GSMALL=$small \
      -f dv/unit/link_fec/standin/files.f --top-module tb_link_fec \
      -Mdir "$dir/gen" -o tb_link_fec >"$dir/build.log" 2>&1 \
   || ! verilate_compile "$dir" "Vtb_link_fec.mk"; then
  echo "FAIL planted link_fec $build build" | tee "$result"
  tail -20 "$dir/build.log"
  exit 0
fi

# The clean stand-in must pass, and every planted fault must fail
: >"$result"
log=$dir/clean.log
timeout 600 "$dir/obj/tb_link_fec" +SEED=1 >"$log" 2>&1
rc=$?
if [[ $rc -eq 0 ]] && grep -Eq '^[0-9]+ passed, 0 failed' "$log"; then
  echo "PASS planted link_fec $build clean" >>"$result"
else
  echo "FAIL planted link_fec $build clean rc=$rc" >>"$result"
fi
for entry in "${plants[@]}"; do
  plant=${entry%% *}
  log=$dir/$plant.log
  timeout 600 "$dir/obj/tb_link_fec" +SEED=1 +PLANT="$plant" >"$log" 2>&1
  rc=$?
  first=$(grep -m1 -E '^(MONITOR|FAIL) ' "$log" | cut -c1-160)
  if [[ $rc -ne 0 && -n $first ]]; then
    echo "PASS planted link_fec $build $plant caught: $first" >>"$result"
  else
    echo "FAIL planted link_fec $build $plant not caught rc=$rc" >>"$result"
  fi
done
cat "$result"
