#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL and append them to the mutant table."""

import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

# Unit folders and the test that must catch a fault in each
UNITS = {
    "front": "rtl/front",
    "search": "rtl/search",
    "peak": "rtl/peak",
    "verify": "rtl/verify",
    "controller": "rtl/controller",
    "back": "rtl/back",
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<\s])\s<\s(?![<=])", " <= "),
    ("gt-to-ge", r"(?<![>\-=])\s>\s(?![>=])", " >= "),
    ("ge-to-gt", r"\s>=\s", " > "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\w|\))\s\+\s(?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=\w|\))\s-\s(?=[\w(])", " + "),
    ("shl-to-shr", r"<<(?!<)", ">>"),
    ("shr-to-shl", r"(?<!>)>>(?!>)", "<<"),
    ("not-dropped", r"!(?=[\w(])", ""),
    ("inv-dropped", r"~(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<![&])\s&\s(?![&])", " | "),
    ("xor-to-or", r"\s\^\s", " | "),
]

CONTROL_HINTS = re.compile(
    r"\b(if|case|valid|ready|state|busy|pending|done|enable|grant|req|full|empty|"
    r"kill|retire|live|tomb|owner|count|ptr|index|slot|restart|pass|first|last|start)\w*",
    re.IGNORECASE,
)


def eligible_lines(unit, folder):
    """Return candidate lines of one unit, outside assertions and comments."""
    lines = []
    for path in sorted((ROOT / folder).glob("*.sv")):
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if in_assert:
                if stripped.startswith("`endif"):
                    in_assert = False
                continue
            if not stripped or stripped.startswith("//") or "assert" in stripped:
                continue
            code = stripped.split("//")[0]
            for name, pattern, _ in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL_HINTS.search(code) else "data"
                    rel = path.relative_to(ROOT)
                    lines.append(f"{unit}\t{rel}\t{number}\t{kind}")
                    break
    return lines


def added_lines(since):
    """Return the (file, line) pairs that the commits after since added to the RTL."""
    diff = subprocess.run(
        ["git", "-C", str(ROOT), "diff", "-U0", since, "--", "rtl"],
        capture_output=True, text=True, check=True,
    ).stdout
    added, path = set(), None
    for text in diff.splitlines():
        if text.startswith("+++ b/"):
            path = text[6:]
        elif text.startswith("@@") and path:
            span = re.search(r"\+(\d+)(?:,(\d+))?", text)
            first, count = int(span.group(1)), int(span.group(2) or 1)
            added |= {(path, str(number)) for number in range(first, first + count)}
    return added


def shuffle(lines, count, seed):
    """Draw count lines with shuf and a fixed random source."""
    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [row for row in result.stdout.splitlines() if row]


def mutate(text):
    """Apply the first operator that matches the code part of a line."""
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1) + sep + comment
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--seed", default="noddy-rach-mutants-1")
    parser.add_argument("--since", help="draw only lines added to rtl/ after this commit")
    parser.add_argument("--tests", required=True,
                        help="unit=test or file-stem=test pairs, comma separated")
    args = parser.parse_args()

    tests = dict(pair.split("=") for pair in args.tests.split(","))
    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}

    # Pool the candidate lines of every unit
    pool = []
    for unit, folder in UNITS.items():
        pool += eligible_lines(unit, folder)
    pool = [row for row in pool if tuple(row.split("\t")[1:3]) not in taken]
    if args.since:
        fresh = added_lines(args.since)
        pool = [row for row in pool if tuple(row.split("\t")[1:3]) in fresh]
    control = [row for row in pool if row.endswith("\tcontrol")]
    data = [row for row in pool if row.endswith("\tdata")]
    print(f"draw: {len(control)} control and {len(data)} data lines in the pool")

    drawn = shuffle(control, args.control, args.seed) + shuffle(data, args.data, args.seed)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for entry in drawn:
        unit, rel, number, kind = entry.split("\t")
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        operator, new = mutate(text)
        rows.append({
            "id": f"m{next_id:02d}",
            "unit": unit,
            "file": rel,
            "line": number,
            "class": kind,
            "operator": operator,
            "old": text.strip(),
            "new": new.strip(),
            "test": tests.get(pathlib.Path(rel).stem, tests[unit]),
            "waiver": "",
        })
        print(f"draw: m{next_id:02d} {rel}:{number} {operator}")
        next_id += 1

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
