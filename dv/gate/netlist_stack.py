#!/usr/bin/env python3
"""Stand-in for a whole-block netlist, made of unit netlists side by side."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from gate_bench import CLOCK, copy_renamed, read_ports  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", help="Verilog file of the copies and their top, gate_stack")
    parser.add_argument("netlists", nargs="+", help="UNIT=NETLIST, a unit may repeat")
    args = parser.parse_args()
    with open(args.output, "w", encoding="utf-8") as output:
        write_stack(args.netlists, output)


def write_stack(netlists, output):
    """Write the copies and a top that brings out their ports."""
    output.write("// Unit netlists side by side, written by dv/gate/netlist_stack.py\n\n")

    # Give every copy a module of its own, so that Verilator inlines each into the top
    ports = []
    instances = []
    for index, entry in enumerate(netlists):
        unit, _, netlist = entry.partition("=")
        if not netlist:
            sys.exit(f"netlist_stack: expected UNIT=NETLIST, got {entry}")
        name = f"{unit}_copy{index}"
        copy_renamed(netlist, unit, name, output, "netlist_stack")
        connections = []
        for direction, port, width in read_ports(netlist, unit):
            if port == CLOCK:
                connections.append(f"    .{port}({CLOCK})")
                continue
            outer = f"c{index}_{port}"
            ports.append(f"  {direction} wire [{width - 1}:0] {outer}")
            connections.append(f"    .{port}({outer})")
        instances.append(f"  {name} u_copy{index} (\n" + ",\n".join(connections) + "\n  );\n")
        print(f"netlist_stack: copy {index} is {unit} from {netlist}", flush=True)

    # Bring every port but the clock out to the top, so that no logic is left without a load
    top = ["", "module gate_stack ("]
    top.append(",\n".join([f"  input wire {CLOCK}"] + ports))
    top.append(");")
    top.append("")
    top.extend(instances)
    top.append("endmodule")
    output.write("\n".join(top) + "\n")
    print(f"netlist_stack: {len(instances)} copies, {len(ports) + 1} ports in {output.name}")


if __name__ == "__main__":
    main()
