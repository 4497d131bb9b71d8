#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the design with eqy: mutant_eqy.sh <id> <module>
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
id=$1
top=$2
table=$root/dv/mutants/mutants.tsv
work=$root/build/eqy/$id
rm -rf "$work"
mkdir -p "$work"

# Build the mutated copy of the drawn file
IFS=$'\t' read -r _ unit file line class operator old new test waiver \
  < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
python3 - "$root/$file" "$line" "$old" "$new" "$work/gate.sv" <<'PY'
import sys
src, number, old, new, dst = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(src).read().split("\n")
if lines[number - 1].strip() != old:
    found = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    assert len(found) == 1, "drawn line is gone or no longer unique"
    number = found[0]
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(dst, "w").write("\n".join(lines))
PY

# Compare the design and the mutant, module by module. Map memories to flops on both sides,
# because the two sides can list the read ports of an array in different orders, which eqy
# cannot match.
files=$(cd "$root" && for list in $(sed -n 's/^-f //p' rtl/nd_rach.f); do cat "$list"; done | grep -v "^$file\$" | sed "s|^|$root/|" | tr '\n' ' ')
cat > "$work/$id.eqy" <<CFG
[gold]
read_slang -D SYNTHESIS $files $root/$file --top $top
prep -top $top
memory_map
opt -fast

[gate]
read_slang -D SYNTHESIS $files $work/gate.sv --top $top
prep -top $top
memory_map
opt -fast

[strategy sat]
use sat
depth 5
CFG
echo "eqy: $id ($operator at $file:$line) against $top"
cd "$work"
eqy -f "$id.eqy" > eqy.log 2>&1 || { tail -20 eqy.log; echo "eqy: $id not proved"; exit 1; }
tail -3 eqy.log
grep -q "Successfully proved designs equivalent" eqy.log && echo "eqy: $id proved equivalent"
