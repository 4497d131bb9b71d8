#!/usr/bin/env bash
# Mutants, each run by its test on its own copy of the repository or proved equivalent by eqy
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
# Units in the order their mutants start, the slowest first
units=${MUTANT_UNITS:-front peak controller back verify search}
work=$root/build/mutants
# Allow for the builds of a loaded machine; only a failing check or the cycle watchdog kills
test_timeout=${MUTANT_TIMEOUT:-3600}

# Share the compiled Verilator runtime and bench sources among the copies
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$work/ccache CCACHE_BASEDIR=$work
fi
[ -f "$table" ] || { echo "mutants: no table at $table" >&2; exit 1; }

# Copy a file with its drawn line replaced, following a line that moved while its text is
# unique in the file, and print the line number used
mutate() {
  python3 - "$@" <<'EOF'
import sys
src, dst, number, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(src).read().split("\n")
if lines[number - 1].strip() != old:
    found = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(found) != 1:
        sys.exit(1)
    number = found[0]
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(dst, "w").write("\n".join(lines))
print(number)
EOF
}

# Compare the design and the mutant with eqy. Memories are mapped to flops on both sides,
# because the two sides can list the read ports of an array in different orders, which eqy
# cannot match.
prove() {
  local top=$1 dir=$work/$id.eqy files side
  rm -rf "$dir"
  mkdir -p "$dir"
  mutate "$root/$file" "$dir/gate.sv" "$line" "$old" "$new" >/dev/null || return 1
  files=$(cd "$root" && sed -n 's/^-f //p' rtl/nd_rach.f | xargs cat | grep -vxF "$file" |
    sed "s|^|$root/|" | tr '\n' ' ')
  for side in "gold $root/$file" "gate $dir/gate.sv"; do
    printf '[%s]\nread_slang -D SYNTHESIS %s %s --top %s\nprep -top %s\nmemory_map\nopt -fast\n\n' \
      ${side% *} "$files" ${side#* } "$top" "$top"
  done >"$dir/$id.eqy"
  printf '[strategy sat]\nuse sat\ndepth 5\n' >>"$dir/$id.eqy"
  (cd "$dir" && eqy -f "$id.eqy" >eqy.log 2>&1) && grep -q "Successfully proved designs equivalent" "$dir/eqy.log"
}

# Run one mutant and print one result line
run_one() {
  local unit file line class operator old new test waiver copy log rc where
  IFS=$'\t' read -r _ unit file line class operator old new test waiver \
    < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  test=${MUTANT_TEST:-$test}
  where="$unit $operator at $file:$line"

  # Prove a row marked for eqy instead of simulating it
  if [ "${waiver%% *}" = eqy ]; then
    if prove "${waiver#eqy }"; then
      echo "$id proved equivalent by eqy ($where)"
    else
      echo "$id survived: eqy did not prove it equivalent ($where)"
    fi
    return
  fi

  # Copy the tracked sources, then mutate the drawn line
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  line=$(mutate "$root/$file" "$copy/$file" "$line" "$old" "$new") ||
    { echo "$id broken: the drawn line of $file is gone or no longer unique"; return; }
  where="$unit $operator at $file:$line"

  # Run the catching test without coverage; only a failing check or the cycle watchdog is a kill
  log=$copy/mutant.log
  (cd "$copy" && timeout "$test_timeout" make --no-print-directory --output-sync=none SIM_COVERAGE=0 \
    UNIT_BUILD_JOBS=1 BACK_BUILD_JOBS=1 "run-$test") >"$log" 2>&1
  rc=$?
  if grep -Eq "%Error: Exiting due to|\.(cpp|h|c):[0-9]+:[0-9]+: (fatal )?error:" "$log"; then
    echo "$id broken: did not build ($where)"
  elif [ "$rc" = 124 ]; then
    echo "$id survived: wall-clock time-out, not a kill ($where)"
  elif [ "$rc" != 0 ]; then
    echo "$id killed by $test ($where)"
  elif [ -n "$waiver" ]; then
    echo "$id waived: $waiver ($where)"
  else
    echo "$id survived $test ($where)"
  fi
  rm -rf "$copy/build"
}

# Count the results of the given ids, taking a missing or unknown result as broken
summary() {
  local results=$work/results.txt id line rest survived=0 known_survived=0
  : >"$results"
  [ "$#" -gt 0 ] || echo "mutants: FAIL no mutant of units $units in $table"
  for id in "$@"; do
    line=$(cat "$work/$id.result" 2>/dev/null)
    [[ $line =~ ^$id\ (killed|survived|waived|proved\ equivalent|broken) ]] ||
      line="$id broken: no result, the run did not finish"
    echo "$line" >>"$results"
  done
  grep " broken" "$results"
  while read -r id rest; do
    if grep -q "^mutant $id\b" "$root/dv/known_failures.txt"; then
      known_survived=$((known_survived + 1))
      echo "known survivor: $id $rest"
    else
      survived=$((survived + 1))
      echo "SURVIVED: $id $rest"
    fi
  done < <(grep " survived" "$results")
  echo "mutants: $(grep -c " killed " "$results") killed," \
    "$(grep -c " proved equivalent" "$results") proved equivalent," \
    "$((survived + known_survived)) survived ($known_survived of them known issues)," \
    "$(grep -c " waived" "$results") waived, $(grep -c " broken" "$results") broken"
  [ "$#" -gt 0 ] && [ "$survived" -eq 0 ] && ! grep -q " broken" "$results"
}

mode=${1:-}
shift || true
case $mode in
  list)
    # Start the eqy proofs first, then the units' simulations
    for unit in $units; do
      awk -F'\t' -v unit="$unit" 'NR > 1 && $2 == unit && $10 ~ /^eqy / { print $1 }' "$table"
    done
    for unit in $units; do
      awk -F'\t' -v unit="$unit" 'NR > 1 && $2 == unit && $10 !~ /^eqy / { print $1 }' "$table"
    done
    ;;
  start)
    mkdir -p "$work"
    rm -f "$work"/*.result "$work/results.txt"
    echo "mutants: running $("$0" list | wc -w) mutants of units: $units"
    ;;
  one)
    id=$1
    mkdir -p "$work"
    rm -f "$work/$id.result"
    TIMEFORMAT='%R %U %S'
    { time run_one >"$work/$id.line"; } 2>"$work/$id.time"
    echo "$(cat "$work/$id.line") $(tail -n 1 "$work/$id.time" |
      awk '{ printf "(%.0fs, %.0f CPU-s)", $1, $2 + $3 }')" | tee "$work/$id.result"
    ;;
  summary) summary "$@" ;;
  *)
    echo "usage: $0 list | start | one <id> | summary <id>..."
    exit 2
    ;;
esac
