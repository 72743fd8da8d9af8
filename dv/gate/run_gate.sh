#!/usr/bin/env bash
# =============================================================================
# run_gate.sh
# Gate-level checks of the small-build netlist
# =============================================================================
set -u -o pipefail

step=$1
out=$2
syn=${GATE_SYN_DIR:-build/syn/snz_d2d_top_small}
test_name=${GATE_TEST:-bringup}
seed=${GATE_SEED:-1}
jobs=${JOBS:-2}
limit=${GATE_TIMEOUT:-14400}
opt=${GATE_OPT:--O0}
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
odb=$syn/results/asap7/snz_d2d_top/base/1_synth.odb
netlist=$out/netlist.v

mkdir -p "$out"
result=$out/result_$step.txt
: >"$result"

fail() {
  echo "FAIL gate $step: $*" | tee -a "$result"
  exit 1
}

need() {
  for tool in "$@"; do
    command -v "$tool" >/dev/null || fail "$tool not found"
  done
}

need_netlist() {
  [[ -s $netlist ]] || fail "no netlist $netlist, run make gate-netlist"
}

# Cell models where the platform keeps them, and the macro models
models=("$cells"/asap7sc7p5t_*RVT*.v "$cells"/empty.v syn/models/*.sv)
for file in "${models[@]}"; do
  [[ -s $file ]] || fail "model $file not found"
done

start=$(date +%s)

case $step in

  # ---------------------------------------------------------------------------
  # Flat netlist from the synthesized database, top renamed for the wrapper
  # ---------------------------------------------------------------------------
  netlist)
    need openroad
    [[ -s $odb ]] || fail "no synthesized small build $odb, run make synth-small"
    GATE_ODB=$odb GATE_NETLIST=$out/netlist_flow.v \
      openroad -no_init -no_splash -exit dv/gate/write_netlist.tcl >"$out/netlist.log" 2>&1 \
      || fail "netlist not written, see $out/netlist.log"
    sed 's/^module snz_d2d_top (/module snz_d2d_top_netlist (/' "$out/netlist_flow.v" >"$netlist"
    [[ $(grep -c '^module snz_d2d_top_netlist (' "$netlist") -eq 1 ]] \
      || fail "top module snz_d2d_top not found in $out/netlist_flow.v"
    rm -f "$out/netlist_flow.v"
    echo "PASS gate netlist $(grep -c '_ASAP7_75t_R ' "$netlist") cells from $odb" | tee "$result"
    ;;

  # ---------------------------------------------------------------------------
  # One top-level test with both adapters as netlists, in Verilator
  # ---------------------------------------------------------------------------
  # The bind assertions name RTL internals, so they are left out. The netlist
  # is built once as a hierarchical block for both adapters, and compiled
  # with -O0 because -O1 doubles the compile time of the cell code.
  test)
    need verilator timeout
    need_netlist
    dir=$out/test
    rm -rf "$dir"
    mkdir -p "$dir"
    grep -v '^dv/formal/sva/' dv/tb/files.f >"$dir/files.f"
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --timescale 1ps/1ps --hierarchical -CFLAGS "$opt" -j "$jobs" -GSMALL=1 dv/gate/gate.vlt \
      "$netlist" "${models[@]}" dv/gate/snz_d2d_top.sv -f "$dir/files.f" \
      --top-module tb_top -LDFLAGS -lz -Mdir "$dir/obj" -o tb_top >"$dir/build.log" 2>&1 \
      || fail "build failed, see $dir/build.log"
    built=$(date +%s)
    log=$dir/${test_name}_$seed.log
    timeout "$limit" "$dir/obj/tb_top" +TEST="$test_name" +SEED="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]] && grep -Eq '^[0-9]+ passed, 0 failed' "$log" \
       && ! grep -Eq '%Error|%Fatal|Assertion failed' "$log"; then
      verdict=PASS
    else
      verdict=FAIL
    fi
    echo "$verdict gate small $test_name seed=$seed rc=$rc build_s=$((built - start)) run_s=$(($(date +%s) - built))" \
      | tee "$result"
    grep -E '^[0-9]+ passed' "$log" | tee -a "$result"
    [[ $verdict == PASS ]] || exit 1
    ;;

  # ---------------------------------------------------------------------------
  # Reset from X in Icarus
  # ---------------------------------------------------------------------------
  # Icarus 12 leaves the delayed clock of the cell timing checks undriven, so
  # no flop ever loads and every output stays X.
  reset)
    need iverilog vvp
    version=$(iverilog -V 2>&1 | head -1)
    [[ $version =~ version\ (1[3-9]|[2-9][0-9])\. ]] \
      || fail "Icarus Verilog 13 or later needed, found: $version"
    need_netlist
    dir=$out/reset
    rm -rf "$dir"
    mkdir -p "$dir"
    iverilog -g2012 -s tb_gate_reset -o "$dir/tb_gate_reset.vvp" \
      dv/gate/tb_gate_reset.sv "$netlist" "${models[@]}" >"$dir/build.log" 2>&1 \
      || fail "build failed, see $dir/build.log"
    vvp -n "$dir/tb_gate_reset.vvp" >"$dir/run.log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]] && grep -q '^tb_gate_reset: PASS' "$dir/run.log" \
       && ! grep -q 'FAIL' "$dir/run.log"; then
      verdict=PASS
    else
      verdict=FAIL
    fi
    echo "$verdict gate small reset_from_x rc=$rc run_s=$(($(date +%s) - start))" | tee "$result"
    grep -E '^(tb_gate_reset|MEASURE)' "$dir/run.log" | tee -a "$result"
    [[ $verdict == PASS ]] || exit 1
    ;;

  *)
    fail "unknown step"
    ;;
esac
