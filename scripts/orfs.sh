#!/usr/bin/env bash
# OpenROAD flow on the block or one unit
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
step=${1:-synth}
units="nd_report_dma nd_codegen nd_estimator nd_noise nd_fht_dpdi nd_sample_mem nd_regs nd_ingress
  nd_peak nd_scheduler nd_controller nd_verify nd_search"

# Lay the block out unit by unit when no top is named, because it is too large whole
if [ "$step" = pnr ] && [ $# -lt 2 ]; then
  failed=""
  count=0
  [ -z "${ND_UNITS:-}" ] || echo "orfs: laying out only the units of ND_UNITS: $ND_UNITS"
  for unit in ${ND_UNITS:-$units}; do
    count=$((count + 1))
    "$0" pnr "$unit" || failed="$failed $unit"
  done
  echo "orfs: $(wc -w <<< "$failed") of $count units did not pass${failed:+:$failed}"
  [ -z "$failed" ]
  exit
fi
top=${2:-nd_rach_top}
list=${3:-rtl/nd_rach.f}
src=$(cd "${ND_SRC:-$root}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
case "$step" in
  synth | place | pnr) ;;
  *)
    echo "orfs: unknown step $step (synth, place or pnr)"
    exit 2
    ;;
esac

# Placement shares the layout folder, so that a layout can go on from it
work=$root/build/${step/place/pnr}/$top
mkdir -p "$work"

# Flatten the file list into absolute paths
expand() {
  while read -r entry; do
    [ -z "$entry" ] && continue
    case "$entry" in
      -f\ *) expand < "$src/${entry#-f }" ;;
      *) echo "$src/$entry" ;;
    esac
  done
}
expand < "$src/$list" > "$work/files.txt"
echo "orfs: $step of $top from $(wc -l < "$work/files.txt") files of $src"
echo "orfs: log in $work/flow.log"

export ND_ROOT=$root ND_FILES=$work/files.txt DESIGN_NAME=$top
export TMPDIR=/tmp NUM_CORES=${NUM_CORES:-4}
export WORK_HOME=$work
flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" "$@" >> "$work/flow.log" 2>&1
}
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
: > "$work/flow.log"

# Lay out the largest units at a reduced size unless told otherwise
if [ "$step" != synth ] && [ -z "${VERILOG_TOP_PARAMS+set}" ]; then
  sizes=$root/syn/layout_sizes.txt
  params=$(awk -v unit="$top" '$1 == unit {$1 = ""; sub(/^ +/, ""); print}' "$sizes")
  [ -z "$params" ] || export VERILOG_TOP_PARAMS="$params"
fi
[ -n "${VERILOG_TOP_PARAMS:-}" ] && echo "orfs: $top with parameters $VERILOG_TOP_PARAMS"

# Start again when the parameters differ from those of the last run here
stamp="params ${VERILOG_TOP_PARAMS:-none}"
if [ -f "$work/params.txt" ] && [ "$(cat "$work/params.txt")" != "$stamp" ]; then
  echo "orfs: parameters changed, clearing $work"
  find "$work" -mindepth 1 -maxdepth 1 ! -name files.txt ! -name flow.log -exec rm -rf {} +
fi
echo "$stamp" > "$work/params.txt"

# Synthesize and time the netlist at the slow corner
if [ "$step" = synth ]; then
  # Keep the units of the block as modules, so that the synthesis report gives the area of each.
  # Constants still cross their ports, and a unit alone is synthesized flat.
  if [ "$top" = nd_rach_top ]; then
    flow "$results/1_1_yosys_canonicalize.rtlil" || {
      tail -n 30 "$work/flow.log"
      echo "orfs: elaboration of $top failed"
      exit 1
    }
    SYNTH_KEEP_MODULES=$(sed -nE "s/^module \\\\([a-z0-9_]+[$]${top}[.][a-z0-9_]+)$/\\1/p" \
      "$results/1_1_yosys_canonicalize.rtlil")
    echo "orfs: keeping $(echo "$SYNTH_KEEP_MODULES" | wc -w) units as modules"
    export SYNTH_KEEP_MODULES SYNTH_OPT_HIER=1
  fi
  flow synth || {
    tail -n 30 "$work/flow.log"
    echo "orfs: synthesis of $top failed"
    exit 1
  }
  stat=$reports/synth_stat.txt
  [ -s "$stat" ] || {
    echo "orfs: no synthesis report"
    exit 1
  }
  grep -E "Chip area for (top )?module '.$top'" "$stat"
  grep -E "fakeram|fakeregfile" "$stat" || echo "orfs: no memory macros"
  echo "orfs: slow-corner timing of $results/1_2_yosys.v"
  wc_libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    print-WC_LIB_FILES | sed "s/^WC_LIB_FILES: //")
  ND_LIBS="$wc_libs" ND_NETLIST=$results/1_2_yosys.v ND_SDC=$results/1_synth.sdc \
    ND_ENDPOINTS=$work/endpoints.txt \
    sta -exit -no_splash "$root/syn/synth_timing.tcl" > "$work/timing.txt" 2>&1 || {
    tail -n 20 "$work/timing.txt"
    echo "orfs: timing of $top failed"
    exit 1
  }
  grep -E "^(wns|tns|unit|failing checks)" "$work/timing.txt"
  failing=$(awk '/^failing checks/ {print $3}' "$work/timing.txt")

  # Split the cells and area by the modules kept, from the report of Yosys stat -liberty
  awk '/^=== / {name = $2; if (name ~ /[$]/) sub(/.*[.]/, "", name)}
    name != "design" && / cells$/ {cells[name] = $1}
    name != "design" && /^ +Chip area for module/ {area[name] = $NF}
    name != "design" && /sequential elements/ {flops[name] = $(NF - 1)}
    END {
      for (name in area) {
        printf "%-16s %9d %11.1f %11.1f\n", name, cells[name], area[name], flops[name]
      }
    }' "$stat" | sort -k3,3nr > "$work/units.txt"
  [ -s "$work/units.txt" ] || {
    echo "orfs: no module areas in $stat"
    exit 1
  }
  printf "%-16s %9s %11s %11s\n" module cells area_um2 flops_um2
  cat "$work/units.txt"
  awk '{cells += $2; area += $3; flops += $4}
    END {printf "%-16s %9d %11.1f %11.1f\n", "total", cells, area, flops}' "$work/units.txt"

  # Pass only a netlist without negative slack at the slow corner
  if [ "${failing:-x}" != 0 ]; then
    echo "orfs: slow-corner timing of $top FAILED"
    exit 1
  fi
  echo "orfs: slow-corner timing of $top passed"
  exit 0
fi

# Floorplan and place globally, then report the area and the placement overflow
if [ "$step" = place ]; then
  flow synth "$results/3_3_place_gp.odb" || {
    tail -n 30 "$work/flow.log"
    echo "orfs: placement of $top stopped, see $work/flow.log"
    exit 1
  }
  logs=$work/logs/asap7/$top/base
  grep -H "^Design area" "$logs/2_1_floorplan.log" "$logs/2_4_floorplan_pdn.log"
  grep -E "^ +[0-9]+ \| +[0-9.]+ \|" "$logs/3_3_place_gp.log" | tail -n 1
  grep -E "^\[INFO GPL-(1001|1002|1006|1008|1014)\]" "$logs/3_3_place_gp.log" || {
    echo "orfs: no global placement summary in $logs/3_3_place_gp.log"
    exit 1
  }
  echo "orfs: placement of $top finished"
  exit 0
fi

# Refuse a unit whose layout would not fit in memory
flow synth || {
  tail -n 30 "$work/flow.log"
  echo "orfs: synthesis of $top failed"
  exit 1
}
cells=$(awk '$NF == "cells" {print $1; exit}' "$reports/synth_stat.txt")
limit=${ND_MAX_CELLS:-60000}
echo "orfs: $top has ${cells:-unknown} cells after synthesis"
if [ -z "$cells" ] || [ "$cells" -gt "$limit" ]; then
  echo "orfs: $top not laid out, past the limit of $limit cells"
  exit 1
fi

# Lay out through routing and report both corners
flow || {
  tail -n 30 "$work/flow.log"
  echo "orfs: layout of $top stopped, see $work/flow.log"
  exit 1
}

# Count router violations and time the routed layout
logs=$work/logs/asap7/$top/base
drc=$(grep -h "Number of violations" "$logs/5_2_route.log" | tail -n 1 \
  | sed -nE 's/.*= *([0-9]+)\.?$/\1/p' || true)
make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" run \
  RUN_SCRIPT="$root/syn/route_timing.tcl" > "$work/route_timing.txt" 2>&1 || {
  tail -n 20 "$work/route_timing.txt"
  echo "orfs: routed timing of $top failed"
  exit 1
}
unrouted=$(awk '/^unrouted/ {print $2}' "$work/route_timing.txt")
open=$(awk '/^open drivers/ {print $3}' "$work/route_timing.txt")
echo "orfs: $top router violations ${drc:-unknown}, unrouted nets ${unrouted:-unknown}," \
  "drivers with an open load ${open:-unknown}"
ports=$(awk '/^unconstrained ports/ {print $3}' "$work/route_timing.txt")
endpoints=$(awk '/^unconstrained ports/ {print $5}' "$work/route_timing.txt")
echo "orfs: $top ports without min and max delays ${ports:-unknown}," \
  "unconstrained endpoints ${endpoints:-unknown}"
grep -E "^(corner|failing checks)" "$work/route_timing.txt"

# Pass only a clean layout, judged on the unrounded slack that the timing script counts
failing=$(awk '/^failing checks/ {print $3}' "$work/route_timing.txt")
checks=$(grep -c "^corner" "$work/route_timing.txt" || true)
if [ "${drc:-x}" != 0 ] || [ "${unrouted:-x}" != 0 ] || [ "${open:-x}" != 0 ] \
  || [ "${ports:-x}" != 0 ] || [ "${endpoints:-x}" != 0 ] || [ "$checks" -ne 4 ] \
  || [ "${failing:-x}" != 0 ]; then
  echo "orfs: layout of $top FAILED"
  exit 1
fi
echo "orfs: layout of $top passed"
