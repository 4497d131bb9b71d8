#!/usr/bin/env python3
# Register-to-register paths through two wide operators
import json
import os
import subprocess
import sys
from collections import defaultdict

WIDE = 16
OPERATORS = {"$add", "$sub", "$mul", "$lt", "$le", "$gt", "$ge", "$alu", "$macc"}
FLOPS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$dffsr",
         "$mem_v2", "$memrd_v2", "$memrd"}


def netlist(top, out):
    # Read the design at the coarse level, with widths reduced to what is used
    script = (f"read_slang -D SYNTHESIS --top {top} -f rtl/nd_rach.f; hierarchy -top {top}; "
              f"proc; flatten; opt; wreduce; opt_clean; write_json {out}")
    print(f"wide_paths: yosys on {top}", flush=True)
    subprocess.run(["yosys", "-q", "-p", script], check=True)
    with open(out) as handle:
        return json.load(handle)["modules"][top]


def constant(bits):
    return all(isinstance(b, str) for b in bits)


def weight(cell):
    # A compare with a constant zero is the sign bit of a subtraction, so it is not counted
    if cell["type"] not in OPERATORS:
        return 0
    conn = cell["connections"]
    inputs = [conn[p] for p in ("A", "B") if p in conn]
    if any(constant(bits) and set(bits) <= {"0"} for bits in inputs) and cell["type"] in {
            "$lt", "$le", "$gt", "$ge"}:
        return 0
    width = max(len(bits) for bits in inputs)
    return 1 if width > WIDE else 0


def main():
    top = sys.argv[1] if len(sys.argv) > 1 else "nd_rach_top"
    out = os.path.join(os.environ.get("ND_BUILD", "build"), "wide_paths", f"{top}.json")
    os.makedirs(os.path.dirname(out), exist_ok=True)
    module = netlist(top, out)
    cells = module["cells"]
    print(f"wide_paths: {len(cells)} cells", flush=True)

    # Map each bit to the cells that read it
    readers = defaultdict(list)
    for name, cell in cells.items():
        for port, direction in cell["port_directions"].items():
            if direction == "input":
                for bit in cell["connections"][port]:
                    if not isinstance(bit, str):
                        readers[bit].append(name)

    # Walk forward from every register output, keeping the wide operators met
    found = {}
    for start, cell in cells.items():
        if cell["type"] not in FLOPS:
            continue
        outs = [b for p, d in cell["port_directions"].items() if d == "output"
                for b in cell["connections"][p] if not isinstance(b, str)]
        best = {}
        stack = [(r, ()) for b in outs for r in readers[b]]
        while stack:
            name, chain = stack.pop()
            target = cells[name]
            if target["type"] in FLOPS:
                if len(chain) >= 2:
                    found.setdefault((start, name), chain)
                continue
            if weight(target):
                where = target.get("attributes", {}).get("src", name)
                chain = chain + (f"{target['type']} at {where}",)
            if len(chain) > 3:
                found.setdefault((start, name), chain)
                continue
            if best.get(name, -1) >= len(chain):
                continue
            best[name] = len(chain)
            for p, d in target["port_directions"].items():
                if d == "output":
                    for b in target["connections"][p]:
                        if not isinstance(b, str):
                            stack.extend((r, chain) for r in readers[b])

    # Report the paths found
    for (start, end), chain in sorted(found.items()):
        print(f"path {start} -> {end}")
        for step in chain:
            print(f"    {step}")
    print(f"wide_paths: {len(found)} register pairs with two or more wide operators")


if __name__ == "__main__":
    main()
