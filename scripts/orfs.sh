#!/usr/bin/env bash
# Run the OpenROAD flow on the block or on one unit: orfs.sh synth|pnr [top] [filelist]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
step=${1:-synth}
top=${2:-nd_rach_top}
list=${3:-rtl/nd_rach.f}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"

# Flatten the file list into absolute paths
work=$root/build/$step/$top
mkdir -p "$work"
expand() {
  while read -r entry; do
    [ -z "$entry" ] && continue
    case "$entry" in
      -f\ *) expand < "$root/${entry#-f }" ;;
      *) echo "$root/$entry" ;;
    esac
  done
}
expand < "$root/$list" > "$work/files.txt"
echo "orfs: $step of $top from $(wc -l < "$work/files.txt") files in $work"

export ND_ROOT=$root ND_FILES=$work/files.txt DESIGN_NAME=$top
export TMPDIR=/tmp NUM_CORES=${NUM_CORES:-$(nproc)}
cd "$work"
if [ "$step" = synth ]; then
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" synth
  report=$(find . -path '*reports*' -name 'synth_stat.txt' | head -n 1)
  [ -n "$report" ] || { echo "orfs: no synthesis report"; exit 1; }
  grep -i "chip area\|cells" "$report" | head -n 5
else
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
fi
