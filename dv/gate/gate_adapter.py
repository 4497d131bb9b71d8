#!/usr/bin/env python3
"""Adapter from a unit's RTL port list to its flattened netlist."""

import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from gate_bench import read_ports  # noqa: E402


def read_header(rtl, unit):
    """Return the module header of the unit, without comments."""
    text = pathlib.Path(rtl).read_text(encoding="utf-8")
    text = re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.S))
    match = re.search(rf"^\s*module\s+{re.escape(unit)}\b.*?\);", text, re.M | re.S)
    if match is None:
        sys.exit(f"gate_adapter: no module {unit} in {rtl}")
    return "\n".join(line.rstrip() for line in match.group(0).splitlines() if line.strip())


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: gate_adapter.py UNIT RTL PORTS OUTPUT")
    unit, rtl, ports_file, output = sys.argv[1:]
    header = read_header(rtl, unit)
    ports = read_ports(ports_file)

    # Every netlist port must be declared once in the RTL header, and no other
    declared = len(re.findall(r"^\s*(?:input|output|inout)\b", header, re.M))
    if declared != len(ports):
        sys.exit(f"gate_adapter: {unit} has {declared} RTL ports, the netlist {len(ports)}")

    # Stream every port, packed or not, element 0 first as Yosys flattens an array
    lines = [f"// Netlist of {unit} behind its RTL ports", "", header, ""]
    for direction, name, width in ports:
        lines.append(f"  wire [{width - 1}:0] net_{name};")
        lines.append(f"  if ($bits({name}) != {width}) begin : g_width_{name}")
        lines.append(f'    $fatal(1, "{unit}: {name} has %0d bits, the netlist {width}", $bits({name}));')
        lines.append("  end")
        if direction == "input":
            lines.append(f"  assign net_{name} = {{>>{{{name}}}}};")
        else:
            lines.append(f"  assign {{>>{{{name}}}}} = net_{name};")
    connections = ",\n".join(f"      .{name}(net_{name})" for _d, name, _w in ports)
    lines += ["", f"  {unit}_netlist u_netlist (", connections, "  );", "", "endmodule"]
    pathlib.Path(output).write_text("\n".join(lines) + "\n", encoding="utf-8")
    print(f"gate_adapter: {unit} has {len(ports)} ports, adapter in {output}")


if __name__ == "__main__":
    main()
