#!/usr/bin/env python3
# Per-file RTL coverage report

import os
import re
import sys
from collections import defaultdict

# Arguments
merged, filelist, exclusions, cover_dir, target = sys.argv[1:6]
target = float(target)
root = os.getcwd()
problems = []


def rel(path):
    return os.path.relpath(os.path.realpath(os.path.join(root, path)), root)


# Expand the RTL file list
def expand(listfile):
    files = []
    for raw in open(listfile):
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += expand(line[3:].strip())
        elif line.startswith("-") or line.startswith("+"):
            continue
        else:
            files.append(rel(line))
    return files


rtl_files = expand(filelist)

# Read the exclusions
excluded_files = {}
excluded_lines = defaultdict(list)
for number, raw in enumerate(open(exclusions), 1):
    line = raw.strip()
    if not line or line.startswith("#"):
        continue
    fields = line.split(None, 2)
    if len(fields) < 3 or fields[0] not in ("area", "test", "file", "lines"):
        problems.append(f"{exclusions}:{number}: unparsed exclusion '{line}'")
        continue
    kind, what, reason = fields
    if kind == "file":
        excluded_files[rel(what)] = reason
    elif kind == "lines":
        match = re.fullmatch(r"(.+):(\d+)-(\d+)", what)
        if not match:
            problems.append(f"{exclusions}:{number}: unparsed line range '{what}'")
            continue
        excluded_lines[rel(match.group(1))].append(
            (int(match.group(2)), int(match.group(3)), reason))

# Read the merged points
line_points = defaultdict(lambda: defaultdict(int))
user_points = defaultdict(int)
for raw in open(merged, encoding="latin-1"):
    if not raw.startswith("C '"):
        continue
    match = re.fullmatch(r"C '(.*)' (\d+)\s*", raw)
    if not match:
        problems.append(f"{merged}: unparsed record '{raw.strip()[:80]}'")
        continue
    fields = {}
    for item in match.group(1).split("\001")[1:]:
        key, _, value = item.partition("\002")
        fields[key] = value
    count = int(match.group(2))
    page = fields.get("page", "")
    if page.startswith("v_user"):
        name = fields.get("o", "")
        user_points[name] += count
    elif page.startswith("v_line") or page.startswith("v_branch"):
        path = rel(fields["f"])
        kind = "branch" if page.startswith("v_branch") else "line"
        key = (int(fields["l"]), int(fields.get("n", 0)), kind + ":" + fields.get("o", ""),
               fields.get("S", ""))
        line_points[path][key] += count


def span(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# Score every RTL file
rows = []
total = [0, 0, 0, 0]
for path in rtl_files:
    if path in excluded_files:
        rows.append((path, None, None, "excluded: " + excluded_files[path]))
        continue
    points = line_points.get(path)
    if not points:
        if re.search(r"^\s*module\b", open(path).read(), re.M):
            problems.append(f"{path}: no coverage data")
            rows.append((path, None, None, "NO DATA"))
        else:
            rows.append((path, None, None, "package, no statements"))
        continue

    # Drop points on excluded lines
    kept = {}
    for key, count in points.items():
        if not any(low <= key[0] <= high for low, high, _ in excluded_lines.get(path, [])):
            kept[key] = count

    # Count a line by the narrowest point that spans it
    best = {}
    for (first, _, kind, text), count in kept.items():
        if not text:
            continue
        lines = span(text, first)
        for number in lines:
            if number not in best or len(lines) < best[number][0]:
                best[number] = (len(lines), count)
            elif len(lines) == best[number][0]:
                best[number] = (len(lines), min(count, best[number][1]))
    lines_total = len(best)
    lines_hit = sum(1 for _, count in best.values() if count > 0)

    # Count every decision outcome as a branch
    branches = [count for (_, _, kind, _), count in kept.items() if kind != "line:block"]
    branch_total = len(branches)
    branch_hit = sum(1 for count in branches if count > 0)

    total[0] += lines_hit
    total[1] += lines_total
    total[2] += branch_hit
    total[3] += branch_total
    rows.append((path, (lines_hit, lines_total), (branch_hit, branch_total), ""))


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


# Print the per-file table
print(f"{'file':44} {'lines':>15} {'branches':>15}  status")
for path, lines, branches, note in rows:
    if lines is None:
        print(f"{path:44} {'-':>15} {'-':>15}  {note}")
        continue
    status = "ok"
    if percent(lines) < target or percent(branches) < target:
        status = f"below {target:.0f}%"
    text_lines = f"{lines[0]}/{lines[1]} {percent(lines):5.1f}%"
    text_branches = f"{branches[0]}/{branches[1]} {percent(branches):5.1f}%"
    print(f"{path:44} {text_lines:>15} {text_branches:>15}  {status}")

line_total = percent((total[0], total[1]))
branch_total = percent((total[2], total[3]))
print(f"total lines {total[0]}/{total[1]} {line_total:.1f}%, "
      f"branches {total[2]}/{total[3]} {branch_total:.1f}%, target {target:.0f}%")
if total[1] == 0:
    problems.append("no RTL lines in the coverage data")
if line_total < target:
    problems.append(f"line coverage {line_total:.1f}% is below {target:.0f}%")
if branch_total < target:
    problems.append(f"branch coverage {branch_total:.1f}% is below {target:.0f}%")

# Check the cover points named in the cover-point files
names = []
for name in sorted(os.listdir(cover_dir)):
    if name.endswith(".sv"):
        text = open(os.path.join(cover_dir, name)).read()
        names += re.findall(r"^\s*(\w+)\s*:\s*\n?\s*cover\s+property", text, re.M)
print(f"cover points: {len(names)}")
for name in names:
    if name not in user_points:
        print(f"  {name:32} no data")
        problems.append(f"cover point {name} has no data")
    elif user_points[name] == 0:
        print(f"  {name:32} 0  not hit")
        problems.append(f"cover point {name} not hit")
    else:
        print(f"  {name:32} {user_points[name]}")

for problem in problems:
    print("coverage: FAIL " + problem)
print("coverage: " + ("FAILED" if problems else "passed"))
sys.exit(1 if problems else 0)
