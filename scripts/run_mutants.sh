#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the repository and run its test
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
units=${MUTANT_UNITS:-front search peak verify controller back}
work=$root/build/mutants
mkdir -p "$work"
[ -f "$table" ] || { echo "mutants: no table at $table"; exit 1; }

killed=0
survived=0
broken=0
waived=0
while IFS=$'\t' read -r id unit file line class operator old new test waiver; do
  [ "$id" = id ] && continue
  case " $units " in
    *" $unit "*) ;;
    *) continue ;;
  esac
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"

  # Copy the tracked sources, then mutate the drawn line
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  actual=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$actual" != "$old" ]; then
    echo "mutant $id: line $file:$line no longer holds the drawn text, failing"
    broken=$((broken + 1))
    continue
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
EOF

  # Run the catching test, with the cycle watchdog as the only accepted kill
  log=$copy/mutant.log
  (cd "$copy" && timeout 900 make --no-print-directory "run-$test") >"$log" 2>&1
  rc=$?
  if grep -Eq "%Error: Exiting due to|\.(cpp|h|c):[0-9]+:[0-9]+: (fatal )?error:" "$log"; then
    echo "mutant $id ($unit $operator at $file:$line): did not build, failing"
    broken=$((broken + 1))
  elif [ "$rc" = 124 ]; then
    echo "mutant $id ($unit $operator at $file:$line): wall-clock time-out, not a kill"
    survived=$((survived + 1))
  elif [ "$rc" != 0 ]; then
    echo "mutant $id ($unit $operator at $file:$line): killed by $test"
    killed=$((killed + 1))
  elif [ -n "$waiver" ]; then
    echo "mutant $id ($unit $operator at $file:$line): survived, waived ($waiver)"
    waived=$((waived + 1))
  else
    echo "mutant $id ($unit $operator at $file:$line): SURVIVED $test"
    survived=$((survived + 1))
  fi
done <"$table"
echo "mutants: $killed killed, $survived survived, $waived waived, $broken broken"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
