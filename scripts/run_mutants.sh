#!/usr/bin/env bash
# Mutants, each applied to its own copy of the repository
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
units=${MUTANT_UNITS:-front search peak verify controller back}
work=$root/build/mutants
test_timeout=${MUTANT_TIMEOUT:-1800}
[ -f "$table" ] || { echo "mutants: no table at $table" >&2; exit 1; }

# Run one mutant and print one result line
run_one() {
  local id=$1 row unit file line class operator old new test waiver
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit file line class operator old new test waiver <<<"$row"
  test=${MUTANT_TEST:-$test}
  # Prove a row marked for eqy instead of simulating it
  if [ "${waiver%% *}" = eqy ]; then
    if "$root/scripts/mutant_eqy.sh" "$id" "${waiver#eqy }" >"$work/$id.eqy.log" 2>&1; then
      echo "$id proved equivalent by eqy ($unit $operator at $file:$line)"
    else
      echo "$id survived: eqy did not prove it equivalent ($unit $operator at $file:$line)"
    fi
    return
  fi

  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"

  # Copy the tracked sources, then mutate the drawn line
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  local actual matches
  actual=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$actual" != "$old" ]; then
    # Follow a line that moved, as long as its text is unique in the file
    matches=$(awk -v old="$old" '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) } t == old { print NR }' \
      "$copy/$file")
    if [ "$(echo "$matches" | grep -c .)" != 1 ]; then
      echo "$id broken: the drawn line of $file is gone or no longer unique"
      return
    fi
    line=$matches
  fi
  python3 - "$copy/$file" "$line" "$new" <<'EOF'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
EOF

  # Run the catching test; only a failing check or the cycle watchdog is a kill
  local log=$copy/mutant.log rc
  (cd "$copy" && timeout "$test_timeout" make --no-print-directory --output-sync=none "run-$test") >"$log" 2>&1
  rc=$?
  if grep -Eq "%Error: Exiting due to|\.(cpp|h|c):[0-9]+:[0-9]+: (fatal )?error:" "$log"; then
    echo "$id broken: did not build ($unit $operator at $file:$line)"
  elif [ "$rc" = 124 ]; then
    echo "$id survived: wall-clock time-out, not a kill ($unit $operator at $file:$line)"
  elif [ "$rc" != 0 ]; then
    echo "$id killed by $test ($unit $operator at $file:$line)"
  elif [ -n "$waiver" ]; then
    echo "$id waived: $waiver ($unit $operator at $file:$line)"
  else
    echo "$id survived $test ($unit $operator at $file:$line)"
  fi
  rm -rf "$copy/build"
}

# Count the results of the given ids, taking a missing or unknown result as broken
summary() {
  local results=$work/results.txt id line killed waived proved broken survived=0 known_survived=0 rest
  : >"$results"
  [ "$#" -gt 0 ] || echo "mutants: FAIL no mutant of units $units in $table"
  for id in "$@"; do
    line=$(cat "$work/$id.result" 2>/dev/null)
    if ! [[ $line =~ ^$id\ (killed|survived|waived|proved\ equivalent|broken) ]]; then
      line="$id broken: no result, the run did not finish"
    fi
    echo "$line" >>"$results"
  done
  killed=$(grep -c " killed " "$results")
  waived=$(grep -c " waived" "$results")
  proved=$(grep -c " proved equivalent" "$results")
  broken=$(grep -c " broken" "$results")
  grep " broken" "$results"
  while read -r id rest; do
    if grep -q "^mutant $id\b" "$root/dv/known_failures.txt" 2>/dev/null; then
      known_survived=$((known_survived + 1))
      echo "known survivor: $id $rest"
    else
      survived=$((survived + 1))
      echo "SURVIVED: $id $rest"
    fi
  done < <(grep " survived" "$results")
  echo "mutants: $killed killed, $proved proved equivalent, $((survived + known_survived)) survived ($known_survived of them known issues), $waived waived, $broken broken"
  [ "$#" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
}

mode=${1:-}
shift || true
case $mode in
  list)
    awk -F'\t' -v units=" $units " 'NR > 1 && index(units, " " $2 " ") { print $1 }' "$table"
    ;;
  start)
    mkdir -p "$work"
    rm -f "$work"/*.result "$work/results.txt"
    echo "mutants: running $("$0" list | wc -w) mutants of units: $units"
    ;;
  one)
    mkdir -p "$work"
    rm -f "$work/$1.result"
    TIMEFORMAT='%R %U %S'
    { time run_one "$1" >"$work/$1.line"; } 2>"$work/$1.time"
    echo "$(cat "$work/$1.line") $(tail -n 1 "$work/$1.time" | awk '{ printf "(%.0fs, %.0f CPU-s)", $1, $2 + $3 }')" \
      | tee "$work/$1.result"
    ;;
  summary) summary "$@" ;;
  *)
    echo "usage: $0 list | start | one <id> | summary <id>..."
    exit 2
    ;;
esac
