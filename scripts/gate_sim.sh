#!/usr/bin/env bash
# Gate-level reset check of one synthesized unit
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-nd_regs}
netlist=${2:-$root/build/gate/flat/${top}_netlist.v}
work=${GATE_WORK:-$root/build/gate/$top}
models=$root/dv/front/models

# Check the inputs
[ -s "$netlist" ] || {
  echo "gate: FAIL, no flattened netlist $netlist (run make $netlist)"
  exit 1
}
command -v iverilog > /dev/null || {
  echo "gate: FAIL, iverilog not found"
  exit 1
}
mkdir -p "$work/models"
echo "gate: $top from $netlist"

# Drop the registry call from the macro models, because Icarus does not parse a package call
for model in "$models"/fake*.sv; do
  grep -v "tb_macro_pkg::add" "$model" > "$work/models/$(basename "$model")"
done

# Gather the flops of the netlist into banks of 256. Icarus looks up the signals of a procedural
# assignment in a linear list of its scope and compares the edge events of one clock pair by pair,
# so one process per flop makes the compile grow with the square of the netlist size.
echo "gate: writing the Icarus copy of the netlist"
flops=$work/flops_netlist.v
python3 "$root/dv/gate/icarus_flops.py" "$netlist" "$flops" || {
  echo "gate: FAIL, no Icarus copy of $netlist"
  exit 1
}

# Compile one bench with the netlist and the macro models
compile() {
  local bench=$1 name=$2 image=$3
  iverilog -g2012 -o "$image" -s "$name" "$bench" "$flops" "$root/dv/gate/gate_flops.sv" \
    "$work"/models/fake*.sv \
    > "$work/compile_$name.log" 2>&1 || {
    tail -n 20 "$work/compile_$name.log"
    echo "gate: FAIL, $name does not compile"
    exit 1
  }
}

# Run one bench and keep its log
run() {
  local image=$1 log=$2
  vvp -n "$image" | tee "$log"
  grep -q "^gate: PASS" "$log" || {
    echo "gate: FAIL, see $log"
    exit 1
  }
}

# Write and run the reset bench from the netlist ports
echo "gate: writing the reset bench"
python3 "$root/dv/gate/gate_bench.py" "$top" "$netlist.ports" "$work/reset_tb.sv"
compile "$work/reset_tb.sv" gate_tb "$work/reset.vvp"
echo "gate: running the reset bench"
run "$work/reset.vvp" "$work/reset.log"

# Run the unit's own gate bench, where there is one
bench=$root/dv/gate/${top}_gate_tb.sv
if [ -s "$bench" ]; then
  compile "$bench" "${top}_gate_tb" "$work/unit.vvp"
  echo "gate: running ${top}_gate_tb"
  run "$work/unit.vvp" "$work/unit.log"
fi
echo "gate: $top passed"
