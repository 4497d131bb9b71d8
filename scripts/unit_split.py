#!/usr/bin/env python3
# Cells and area of each unit in a flat netlist
import gzip
import re
import sys
from collections import defaultdict, deque

INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def read_liberty(paths):
    # Take each cell's area and the direction of its pins
    areas, outputs = {}, defaultdict(set)
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = pin = None
        with opener(path, "rt") as handle:
            for line in handle:
                line = line.strip()
                match = re.match(r"cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell, pin = match.group(1), None
                    continue
                match = re.match(r"pin\s*\(\s*\"?([\w$\[\]]+)\"?\s*\)", line)
                if match and cell:
                    pin = match.group(1)
                    continue
                match = re.match(r"bus\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match and cell:
                    pin = match.group(1)
                    continue
                match = re.match(r"area\s*:\s*([0-9.eE+-]+)", line)
                if match and cell and pin is None and cell not in areas:
                    areas[cell] = float(match.group(1))
                    continue
                match = re.match(r"direction\s*:\s*\"?(\w+)\"?", line)
                if match and cell and pin and match.group(1) == "output":
                    outputs[cell].add(pin)
    return areas, outputs


def read_netlist(path):
    # Collect every instance with its pins and the nets on them
    cells = {}
    current = None
    with open(path) as handle:
        for line in handle:
            if current is None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "wire", "input", "output"):
                    current = (match.group(2).lstrip("\\"), match.group(1))
                    pins = {}
                continue
            if line.strip().startswith(");"):
                cells[current[0]] = (current[1], pins)
                current = None
                continue
            match = PIN.match(line)
            if match:
                pins[match.group(1)] = match.group(2).strip()
    return cells


def main():
    if len(sys.argv) < 3:
        print("usage: unit_split.py NETLIST LIBERTY...", file=sys.stderr)
        return 2
    areas, outputs = read_liberty(sys.argv[2:])
    cells = read_netlist(sys.argv[1])
    print(f"unit_split: {len(cells)} cells in {sys.argv[1]}", flush=True)
    missing = sorted({kind for kind, _ in cells.values() if kind not in areas})
    if missing:
        print(f"unit_split: FAIL no Liberty area for {', '.join(missing[:5])}")
        return 1

    # Split each cell's nets into those it drives and those it reads
    drivers, readers = {}, defaultdict(list)
    for name, (kind, pins) in cells.items():
        for pin, net in pins.items():
            base = re.sub(r"\[\d+\]$", "", pin)
            if pin in outputs[kind] or base in outputs[kind]:
                drivers[net] = name
            else:
                readers[net].append(name)

    # Name registers and macros by their instance path, the rest by the nearest of them
    unit = {}
    for name in cells:
        if "." in name:
            unit[name] = name.split(".")[0]
    queue = deque(unit)
    while queue:
        name = queue.popleft()
        for net in cells[name][1].values():
            source = drivers.get(net)
            if source and source not in unit and name in readers[net]:
                unit[source] = unit[name]
                queue.append(source)
    queue = deque(unit)
    while queue:
        name = queue.popleft()
        for net in cells[name][1].values():
            if drivers.get(net) != name:
                continue
            for target in readers[net]:
                if target not in unit:
                    unit[target] = unit[name]
                    queue.append(target)

    # Sum cells, flops and area per unit
    count, flops, area = defaultdict(int), defaultdict(int), defaultdict(float)
    for name, (kind, _) in cells.items():
        owner = unit.get(name, "unassigned")
        count[owner] += 1
        area[owner] += areas[kind]
        if kind.startswith(("DFF", "DHL", "DLL", "SDF", "ASYNC")):
            flops[owner] += 1
    print(f"{'unit':16} {'cells':>9} {'flops':>8} {'area_um2':>11}")
    for owner in sorted(count, key=lambda key: -area[key]):
        print(f"{owner:16} {count[owner]:9d} {flops[owner]:8d} {area[owner]:11.1f}")
    print(f"{'total':16} {sum(count.values()):9d} {sum(flops.values()):8d} "
          f"{sum(area.values()):11.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
