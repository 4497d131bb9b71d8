#!/usr/bin/env python3
"""Copy of a flattened netlist with its flops gathered into banks, for Icarus."""

import pathlib
import re
import sys

FLOP_RE = re.compile(r"^  always @\(posedge (\S+)\)\n    (.+?) <= (.+?);\n", re.M)
PROCESS_RE = re.compile(r"^\s*(always|initial)\b", re.M)
BANK_WIDTH = 256


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: icarus_flops.py NETLIST OUTPUT")
    netlist, output = sys.argv[1:]
    text = pathlib.Path(netlist).read_text(encoding="utf-8")

    # Take out every rising-edge flop, grouped by clock
    flops = {}
    for clock, state, data in FLOP_RE.findall(text):
        flops.setdefault(clock, []).append((state, data))
    text = FLOP_RE.sub("", text)
    if PROCESS_RE.search(text):
        sys.exit(f"icarus_flops: {netlist} has a process other than a rising-edge flop")

    # Write the banks at the end of the netlist module. An escaped name keeps the space after it.
    banks = []
    for clock, pairs in flops.items():
        for start in range(0, len(pairs), BANK_WIDTH):
            group = pairs[start : start + BANK_WIDTH]
            data = ", ".join(data for _state, data in group)
            state = ", ".join(state for state, _data in group)
            banks.append(
                f"  gate_flops #({len(group)}) bank_{len(banks)} (.i_clk({clock}), "
                f".i_d({{{data}}}), .o_q({{{state}}}));\n"
            )
    end = text.rfind("endmodule")
    if end < 0:
        sys.exit(f"icarus_flops: no endmodule in {netlist}")
    text = text[:end] + "".join(banks) + text[end:]
    pathlib.Path(output).write_text(text, encoding="utf-8")
    count = sum(len(pairs) for pairs in flops.values())
    print(f"icarus_flops: {count} flops in {len(banks)} banks on {len(flops)} clocks")


if __name__ == "__main__":
    main()
