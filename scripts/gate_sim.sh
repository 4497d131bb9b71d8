#!/usr/bin/env bash
# Gate-level reset check of one synthesized unit
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-nd_regs}
netlist=${2:-$root/build/synth/$top/results/asap7/$top/base/1_2_yosys.v}
bench=$root/dv/gate/${top}_gate_tb.sv
work=$root/build/gate/$top
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Check the inputs
[ -s "$netlist" ] || {
  echo "gate: no netlist $netlist (run scripts/orfs.sh synth $top)"
  exit 1
}
[ -s "$bench" ] || {
  echo "gate: no testbench $bench"
  exit 1
}
mkdir -p "$work"

# Compile the netlist with the RVT cell models
echo "gate: compiling $netlist"
iverilog -g2012 -o "$work/sim.vvp" -s "${top}_gate_tb" "$bench" "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" > "$work/compile.log" 2>&1 || {
  tail -n 20 "$work/compile.log"
  echo "gate: FAIL, compile error"
  exit 1
}

# Run from unknown state
echo "gate: running ${top}_gate_tb"
vvp -n "$work/sim.vvp" | tee "$work/sim.log"
grep -q "^gate: PASS" "$work/sim.log" || {
  echo "gate: FAIL"
  exit 1
}
