#!/usr/bin/env python3
"""Netlist with its cells written as assignments and flops."""

import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from liberty_cells import parse_cells, read_liberty, to_verilog  # noqa: E402

INSTANCE_RE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+ |[A-Za-z_$][\w$]*)\s*\(\s*$")
PIN_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
END_RE = re.compile(r"^\s*\);\s*$")
NAME_RE = re.compile(r"\b[A-Za-z_]\w*\b")
FLOP_RE = re.compile(r"^DFFHQN?x\d+_ASAP7_75t_[RLS]L?$")


def read_functions(libraries):
    """Return {cell: [(output, function), ...]} of every combinational cell."""
    functions = {}
    for path in libraries:
        for name, cell in parse_cells(read_liberty(path)).items():
            outputs = [pin for pin in cell["pins"] if cell["directions"].get(pin) == "output"]
            if cell.get("sequential") or not outputs:
                continue
            if any(pin not in cell["functions"] for pin in outputs):
                continue
            functions.setdefault(name, [(pin, cell["functions"][pin]) for pin in outputs])
    return functions


def substitute(match, pins):
    """Put the net of a pin in place of the pin name."""
    name = match.group(0)
    return f"({pins[name]})" if name in pins else name


def cell_lines(cell, pins, functions, flop_count):
    """Return the statements that replace one cell, or None to keep the instance."""
    if cell in functions:
        lines = []
        for output, function in functions[cell]:
            target = pins.get(output, "").strip()
            if not target:
                continue
            expression = NAME_RE.sub(lambda match: substitute(match, pins), to_verilog(function))
            lines.append(f"  assign {target} = {expression};\n")
        return lines
    if FLOP_RE.match(cell):
        inverted = cell.startswith("DFFHQN")
        output = pins.get("QN" if inverted else "Q", "").strip()
        if not output:
            return []
        state = f"gate_flop_{flop_count}"
        data = f"~({pins['D']})" if inverted else f"({pins['D']})"
        return [
            f"  reg {state};\n",
            f"  always @(posedge {pins['CLK']}) {state} <= {data};\n",
            f"  assign {output} = {state};\n",
        ]
    return None


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: netlist_exprs.py NETLIST LIBERTY...")
    netlist, libraries = pathlib.Path(sys.argv[1]), sys.argv[2:]
    functions = read_functions(libraries)
    if not functions:
        sys.exit("netlist_exprs: no combinational cells in the Liberty files")

    # Replace every known cell, keep every other instance as it is
    output = []
    instance = None
    counts = {"cells": 0, "flops": 0, "kept": 0}
    for line in netlist.read_text(encoding="utf-8").splitlines(keepends=True):
        if instance is None:
            match = INSTANCE_RE.match(line)
            if match and (match.group(1) in functions or FLOP_RE.match(match.group(1))):
                instance = {"cell": match.group(1), "pins": {}, "text": [line]}
            else:
                output.append(line)
                if match and match.group(1) != "module":
                    counts["kept"] += 1
            continue
        instance["text"].append(line)
        if END_RE.match(line):
            lines = cell_lines(instance["cell"], instance["pins"], functions, counts["flops"])
            if lines is None:
                output.extend(instance["text"])
            else:
                output.extend(lines)
                counts["flops" if FLOP_RE.match(instance["cell"]) else "cells"] += 1
            instance = None
            continue
        match = PIN_RE.match(line)
        if match is None:
            sys.exit(f"netlist_exprs: connection not understood in {netlist}: {line.strip()}")
        instance["pins"][match.group(1)] = match.group(2)
    if instance is not None:
        sys.exit(f"netlist_exprs: {netlist} ends inside an instance of {instance['cell']}")

    netlist.write_text("".join(output), encoding="utf-8")
    print(
        f"netlist_exprs: {netlist.name}, {counts['cells']} cells as assignments, "
        f"{counts['flops']} flops, {counts['kept']} other instances kept"
    )


if __name__ == "__main__":
    main()
