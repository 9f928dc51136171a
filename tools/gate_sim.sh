#!/usr/bin/env bash
# Runs the synthesized netlist in the simulator with the ASAP7 cell models, from unknown state.
# Usage: tools/gate_sim.sh reset|test NETLIST OUT_DIR
#   reset: dv/gate/tb_gate_reset.sv checks every control output through and after reset
#   test:  the top-level tests of dv/gate/tests.list on the netlist, with the reference model
set -uo pipefail
mode=$1
netlist=$(realpath "$2")
out=$3
mkdir -p "$out"
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=$(ls "$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v)
[ -f "$netlist" ] || { echo "no netlist $netlist"; exit 1; }
[ -n "$cells" ] || { echo "no cell models in $cell_dir"; exit 1; }

# The kit's models are timed through specify blocks, which the run leaves out, so the netlist is
# simulated with zero delays. Every register starts at X (no --two-state option).
files=$out/gate.f
{
  echo "--timescale 1ns/1ps"
  echo "$netlist"
  echo "$cells"
  grep -v '^\s*#' dv/macros/macros.f
} >"$files"

case $mode in
  reset)
    log=$out/gate_reset.log
    poppy sim -nospecify -f "$files" dv/gate/tb_gate_reset.sv --top tb_gate_reset --seed 1 >"$log" 2>&1
    status=$?
    grep -E '^(ERROR|before|after|TEST)' "$log" | head -n 40
    if [ $status = 0 ] && grep -q '^TEST PASSED' "$log"; then
      echo "PASS gate_reset (log $log)"
      exit 0
    fi
    echo "FAIL gate_reset (exit $status, log $log)"
    exit 1
    ;;
  test)
    # The testbench takes the netlist in place of the RTL, without the bound checkers and the
    # context probes, which name RTL modules and unit ports.
    cat dv/gate/tb_gate.f "$files" >"$out/tb.f"
    SIM="poppy sim -nospecify +define+EZ_GATE_LEVEL" FILELIST=$out/tb.f TB_OUT=$out RANDOM_INIT=0 \
      BUILD=$out TEST_LIST=dv/gate/tests.list JOBS=${JOBS:-2} dv/scripts/run_tests.sh
    ;;
  *)
    echo "usage: $0 reset|test NETLIST OUT_DIR" >&2
    exit 2
    ;;
esac
