#!/usr/bin/env python3
"""Reset-from-X testbench for one synthesized unit."""

import argparse
import pathlib
import re
import sys

HERE = pathlib.Path(__file__).resolve().parent
EXCUSES = HERE / "excused.txt"
CLOCK = "i_clk"
RESET = "i_rst_n"

RANGE_RE = re.compile(r"^(\w+)\[(\d+)(?::(\d+))?\]$")
STRIDE_RE = re.compile(r"^(.*)/(\d+)$")


def read_ports(path):
    """Return the (direction, name, width) list written by Yosys portlist."""
    ports = []
    for line in pathlib.Path(path).read_text(encoding="utf-8").splitlines()[1:]:
        direction, bits, name = line.split()
        msb, lsb = bits.strip("[]").split(":")
        ports.append((direction, name, abs(int(msb) - int(lsb)) + 1))
    if not ports:
        sys.exit(f"gate_bench: no ports in {path}")
    return ports


def bit_range(text, widths):
    """Split port[msb:lsb] into (port, msb, lsb), checked against the port widths."""
    match = RANGE_RE.match(text)
    if match:
        name, msb, lsb = match.group(1), int(match.group(2)), match.group(3)
        lsb = msb if lsb is None else int(lsb)
    else:
        name, msb, lsb = text, widths.get(text, 1) - 1, 0
    if name not in widths or msb >= widths[name] or lsb > msb:
        sys.exit(f"gate_bench: {text} is not a range of an output")
    return name, msb, lsb


def read_excuses(top, widths):
    """Return the outputs whose bits may stay unknown while a qualifier bit is low."""
    excuses = {}
    notes = []
    if not EXCUSES.exists():
        return excuses, notes
    for line in EXCUSES.read_text(encoding="utf-8").splitlines():
        fields = line.split(None, 3)
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 4:
            sys.exit(f"gate_bench: excuse needs unit, bits, qualifier and reason: {line}")
        unit, bits, qualifier, _reason = fields
        if unit != top:
            continue

        # Repeat a range over every element of a flattened array
        stride = 0
        match_bits, match_qualifier = STRIDE_RE.match(bits), STRIDE_RE.match(qualifier)
        if match_bits and match_qualifier and match_bits.group(2) == match_qualifier.group(2):
            bits, qualifier, stride = match_bits.group(1), match_qualifier.group(1), int(
                match_bits.group(2)
            )
        elif match_bits or match_qualifier:
            sys.exit(f"gate_bench: bits and qualifier need the same stride: {line}")
        name, msb, lsb = bit_range(bits, widths)
        qname, qbit, _ = bit_range(qualifier, widths)
        count = len(excuses.get(name, []))
        offset = 0
        while True:
            excuses.setdefault(name, []).append((msb + offset, lsb + offset, qname, qbit + offset))
            offset += stride
            if stride == 0 or msb + offset >= widths[name] or qbit + offset >= widths[qname]:
                break
        count = len(excuses[name]) - count
        notes.append(f"{name}[{msb}:{lsb}] excused while {qname}[{qbit}] is low, {count} times")
    return excuses, notes


def write_bench(top, ports, excuses, notes, reset_cycles, idle_cycles):
    """Return the text of the testbench."""
    names = [name for _direction, name, _width in ports]
    if CLOCK not in names or RESET not in names:
        sys.exit(f"gate_bench: {top} has no {CLOCK} or {RESET}")
    inputs = [(n, w) for d, n, w in ports if d == "input" and n not in (CLOCK, RESET)]
    outputs = [(n, w) for d, n, w in ports if d == "output"]
    lines = ["// Reset-from-X bench", "", "`timescale 1ns / 10ps", "", "module gate_tb;"]
    lines += [f"  localparam int RESET_CYCLES = {reset_cycles};"]
    lines += [f"  localparam int IDLE_CYCLES = {idle_cycles};", ""]
    lines += ["  logic clk;", "  logic rst_n;", "  int errors;", "  int unknown;"]
    lines += [f"  logic [{w - 1}:0] {n};" for n, w in inputs]
    lines += [f"  wire [{w - 1}:0] {n};" for n, w in outputs]
    lines += [f"  wire [{w - 1}:0] {n}_excused;" for n, w in outputs if n in excuses]

    # Connect every port by name
    connections = [f".{CLOCK}(clk)", f".{RESET}(rst_n)"]
    connections += [f".{n}({n})" for n, _w in inputs + outputs]
    lines += ["", f"  {top}_netlist dut ("]
    lines += [f"      {c}," for c in connections[:-1]] + [f"      {connections[-1]}", "  );"]

    # Mask the bits whose qualifier is low
    for name, width in outputs:
        if name not in excuses:
            continue
        terms = []
        for msb, lsb, qname, qbit in excuses[name]:
            mask = sum(1 << bit for bit in range(lsb, msb + 1))
            terms.append(f"({{{width}{{{qname}[{qbit}] === 1'b0}}}} & {width}'h{mask:x})")
        lines.append(f"  assign {name}_excused = {' | '.join(terms)};")

    excused_bits = sum(msb - lsb + 1 for spans in excuses.values() for msb, lsb, _name, _bit in spans)
    lines += ["", "  initial clk = 1'b0;", "  always #5 clk = !clk;", ""]

    # Check every output bit
    lines += ["  task automatic check_outputs(input string phase);", "    int bad;"]
    for name, width in outputs:
        excused = f" && !{name}_excused[i]" if name in excuses else ""
        lines += ["    bad = 0;"]
        lines += [f"    for (int i = 0; i < {width}; i++)"]
        lines += [f"      if ({name}[i] !== 1'b0 && {name}[i] !== 1'b1{excused}) bad++;"]
        value = f": %b\", phase, bad, {name});" if width <= 64 else '", phase, bad);'
        lines += ["    if (bad != 0) begin"]
        lines += [f'      $display("gate: ERROR %s {name} has %0d unknown bits of {width}{value}']
        lines += ["      errors++;", "    end"]
    lines += ["  endtask", ""]

    # Count the unknown output bits before the first edge
    lines += ["  task automatic count_unknown();", "    unknown = 0;"]
    for name, width in outputs:
        lines += [f"    for (int i = 0; i < {width}; i++)"]
        lines += [f"      if ({name}[i] !== 1'b0 && {name}[i] !== 1'b1) unknown++;"]
    lines += ["  endtask", ""]

    lines += ["  initial begin", "    errors = 0;", "    rst_n = 1'b0;"]
    lines += [f'    $display("gate: {note}");' for note in notes]
    lines += [f"    {n} = '0;" for n, _w in inputs]
    lines += [
        "    #1;",
        "    count_unknown();",
        f'    $display("gate: {top} has %0d unknown output bits before the first edge", unknown);',
        "    if (unknown == 0) begin",
        '      $display("gate: ERROR every output is known before the first edge");',
        "      errors++;",
        "    end",
        "",
        "    repeat (RESET_CYCLES) @(posedge clk);",
        "    #1;",
        '    check_outputs("in reset");',
        '    $display("gate: outputs checked after %0d cycles of reset", RESET_CYCLES);',
        "",
        "    @(negedge clk);",
        "    rst_n = 1'b1;",
        "    for (int cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin",
        "      @(posedge clk);",
        "      #1;",
        '      check_outputs($sformatf("cycle %0d after reset", cycle));',
        "    end",
        '    $display("gate: outputs checked for %0d idle cycles after reset", IDLE_CYCLES);',
        "",
        "    if (errors == 0) begin",
        f'      $display("gate: PASS {top}, {sum(w for _n, w in outputs)} output bits in '
        f'{len(outputs)} ports, {excused_bits} of them excused");',
        "    end else begin",
        f'      $display("gate: FAIL {top} with %0d errors", errors);',
        "    end",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top")
    parser.add_argument("ports", help="port list of the flattened netlist")
    parser.add_argument("bench")
    parser.add_argument("--reset-cycles", type=int, default=4)
    parser.add_argument("--idle-cycles", type=int, default=16)
    args = parser.parse_args()

    # Read the ports and the excused bits
    ports = read_ports(args.ports)
    widths = {name: width for direction, name, width in ports if direction == "output"}
    excuses, notes = read_excuses(args.top, widths)
    print(f"gate_bench: {args.top} has {len(ports)} ports, {len(excuses)} with excused bits")

    # Write the bench
    text = write_bench(args.top, ports, excuses, notes, args.reset_cycles, args.idle_cycles)
    pathlib.Path(args.bench).write_text(text, encoding="utf-8")


if __name__ == "__main__":
    main()
