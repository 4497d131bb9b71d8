#!/usr/bin/env python3
"""Verilator cell library from Liberty functions."""

import gzip
import re
import sys


def read_liberty(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def to_verilog(function):
    text = function.replace("!", "~").replace("*", "&").replace("+", "|")
    text = re.sub(r"\b1\b", "1'b1", text)
    text = re.sub(r"\b0\b", "1'b0", text)
    return " ".join(text.split())


def parse_cells(text):
    cells = {}
    cell = None
    pin = None
    for line in text.splitlines():
        line = line.strip()

        # Track the cell and pin being read
        match = re.match(r"cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)", line)
        if match:
            cell = {"pins": [], "functions": {}, "directions": {}}
            cells[match.group(1)] = cell
            pin = None
            continue
        match = re.match(r"(pg_pin|pin|bus|ff|latch|statetable)\s*\(\s*\"?([^)\"]*)\"?\s*\)", line)
        if match and cell is not None:
            kind, name = match.groups()
            if kind == "pin":
                pin = name
                cell["pins"].append(name)
            else:
                pin = None
                if kind != "pg_pin":
                    cell["sequential"] = True
            continue

        # Keep direction and function of signal pins
        if cell is None or pin is None:
            continue
        match = re.match(r"direction\s*:\s*(\w+)", line)
        if match:
            cell["directions"][pin] = match.group(1)
        match = re.match(r"function\s*:\s*\"([^\"]*)\"", line)
        if match:
            cell["functions"][pin] = match.group(1)
    return cells


def write_module(name, cell, out, suffix=""):
    outputs = [pin for pin in cell["pins"] if cell["directions"].get(pin) == "output"]
    inputs = [pin for pin in cell["pins"] if cell["directions"].get(pin) == "input"]
    out.write(f"module {name}{suffix} ({', '.join(outputs + inputs)});\n")
    for pin in inputs:
        out.write(f"  input {pin};\n")
    for pin in outputs:
        out.write(f"  output {pin};\n")
    for pin in outputs:
        out.write(f"  assign {pin} = {to_verilog(cell['functions'][pin])};\n")
    out.write("endmodule\n\n")


def write_bench(cells, out):
    """Compare every cell with the vendor model of the same name on every input value."""
    out.write("module cell_check;\n  integer errors = 0;\n\n")
    for index, name in enumerate(sorted(cells)):
        cell = cells[name]
        outputs = [pin for pin in cell["pins"] if cell["directions"].get(pin) == "output"]
        inputs = [pin for pin in cell["pins"] if cell["directions"].get(pin) == "input"]
        width = max(len(inputs), 1)
        out.write(f"  reg [{width - 1}:0] in_{index};\n")
        out.write(f"  wire [{len(outputs) - 1}:0] vendor_{index}, model_{index};\n")
        for side in ("vendor", "model"):
            module = name if side == "vendor" else name + "_lib"
            ports = [f".{pin}({side}_{index}[{bit}])" for bit, pin in enumerate(outputs)]
            ports += [f".{pin}(in_{index}[{bit}])" for bit, pin in enumerate(inputs)]
            out.write(f"  {module} {side}_cell_{index} ({', '.join(ports)});\n")
        out.write("  initial begin\n")
        out.write(f"    for (int value = 0; value < {1 << len(inputs)}; value++) begin\n")
        out.write(f"      in_{index} = value;\n      #1;\n")
        out.write(f"      if (vendor_{index} !== model_{index}) begin\n")
        out.write(f'        $display("cells: {name} differs at input %b", in_{index});\n')
        out.write("        errors++;\n      end\n    end\n  end\n\n")
    out.write("  initial begin\n    #100000;\n")
    out.write(f'    $display("cells: %0d mismatches in {len(cells)} cells", errors);\n')
    out.write('    if (errors == 0) $display("cells: PASS");\n    $finish;\n  end\n')
    out.write("endmodule\n")


def main():
    args = sys.argv[1:]
    bench = None
    if len(args) > 1 and args[0] == "--bench":
        bench, args = args[1], args[2:]
    if len(args) < 2:
        sys.exit("usage: liberty_cells.py [--bench BENCH] OUTPUT LIBERTY...")
    output, libraries = args[0], args[1:]

    # Read every combinational cell once
    cells = {}
    for path in libraries:
        for name, cell in parse_cells(read_liberty(path)).items():
            outputs = [pin for pin in cell["pins"] if cell["directions"].get(pin) == "output"]
            if cell.get("sequential") or not outputs:
                continue
            if any(pin not in cell["functions"] for pin in outputs):
                continue
            cells.setdefault(name, cell)

    # Write the library
    with open(output, "w") as out:
        out.write("// ASAP7 combinational cells from Liberty functions, written by "
                  "dv/gate/liberty_cells.py\n\n")
        for name in sorted(cells):
            write_module(name, cells[name], out, "_lib" if bench else "")
    print(f"liberty_cells: {len(cells)} cells written to {output}")

    # Write the comparison bench, with the models renamed beside the vendor ones
    if bench:
        with open(bench, "w") as out:
            write_bench(cells, out)
        print(f"liberty_cells: comparison bench written to {bench}")


if __name__ == "__main__":
    main()
