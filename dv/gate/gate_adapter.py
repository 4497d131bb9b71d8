#!/usr/bin/env python3
"""Adapter from a unit's RTL port list to its synthesized netlist."""

import argparse
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from gate_bench import copy_renamed, read_ports  # noqa: E402

SUFFIX = "_netlist"
PORT_RE = re.compile(
    r"^\s*(input|output|inout)\s+(.*?)\s*\b([A-Za-z_]\w*)\s*((?:\[[^\]]*\]\s*)*),?\s*$"
)


def strip_comments(text):
    """Drop block and line comments."""
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def read_header(rtl, unit):
    """Return the module header of the unit and its (direction, name, unpacked) ports."""
    text = strip_comments(pathlib.Path(rtl).read_text(encoding="utf-8"))
    start = re.search(rf"^\s*module\s+{re.escape(unit)}\b", text, re.M)
    if start is None:
        sys.exit(f"gate_adapter: no module {unit} in {rtl}")
    end = text.find(");", start.start())
    if end < 0:
        sys.exit(f"gate_adapter: no end of the port list of {unit} in {rtl}")
    header = text[start.start() : end + 2].strip()

    # Take the ports from the last parenthesis group, after any parameters
    ports = []
    for line in header.splitlines():
        if not re.match(r"^\s*(input|output|inout)\b", line):
            continue
        match = PORT_RE.match(line)
        if match is None:
            sys.exit(f"gate_adapter: port line not understood in {rtl}: {line.strip()}")
        direction, _type, name, unpacked = match.groups()
        if direction == "inout":
            sys.exit(f"gate_adapter: inout port {name} of {unit} is not handled")
        ports.append((direction, name, bool(unpacked.strip())))
    if not ports:
        sys.exit(f"gate_adapter: no ports in the header of {unit}")
    header = "\n".join(line.rstrip() for line in header.splitlines() if line.strip())
    return header, ports


def rename_netlist(netlist, unit, output):
    """Copy the netlist with its module renamed, and fail on any other module."""
    with open(output, "w", encoding="utf-8") as copy:
        copy_renamed(netlist, unit, f"{unit}{SUFFIX}", copy, "gate_adapter")


def write_adapter(unit, header, rtl_ports, net_ports):
    """Return the text of the adapter module."""
    net = {name: (direction, width) for direction, name, width in net_ports}
    rtl = {name for _direction, name, _unpacked in rtl_ports}
    missing = sorted(rtl - set(net))
    extra = sorted(set(net) - rtl)
    if missing or extra:
        sys.exit(f"gate_adapter: {unit} ports differ, RTL only {missing}, netlist only {extra}")
    for direction, name, _unpacked in rtl_ports:
        if net[name][0] != direction:
            sys.exit(f"gate_adapter: {unit} port {name} is {direction} in RTL, {net[name][0]} in netlist")

    lines = [f"// Netlist of {unit} behind its RTL ports", "", header, ""]

    # Declare the flattened ports
    lines += ["  // Flattened ports"]
    for _direction, name, _unpacked in rtl_ports:
        lines.append(f"  wire [{net[name][1] - 1}:0] net_{name};")
    lines.append("")

    # Stop the build on a width that does not match the netlist
    lines += ["  // Check widths"]
    for _direction, name, _unpacked in rtl_ports:
        width = net[name][1]
        lines += [f"  if ($bits({name}) != {width}) begin : g_width_{name}"]
        lines += [f'    $fatal(1, "{unit}: {name} has %0d bits, the netlist {width}", $bits({name}));']
        lines += ["  end"]
    lines.append("")

    # Pack unpacked arrays first element first, as the synthesis front end does
    lines += ["  // Connect the ports"]
    for direction, name, unpacked in rtl_ports:
        source = f"{{>>{{{name}}}}}" if unpacked else name
        if direction == "input":
            lines.append(f"  assign net_{name} = {source};")
        else:
            lines.append(f"  assign {source} = net_{name};")
    lines.append("")

    lines += ["  // Netlist", f"  {unit}{SUFFIX} u_netlist ("]
    connections = [f"      .{name}(net_{name})" for _direction, name, _unpacked in rtl_ports]
    lines += [f"{c}," for c in connections[:-1]] + [connections[-1], "  );", "", "endmodule"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("rtl", help="RTL file of the unit")
    parser.add_argument("netlist")
    parser.add_argument("outdir")
    args = parser.parse_args()

    # Read both port lists
    header, rtl_ports = read_header(args.rtl, args.unit)
    net_ports = read_ports(args.netlist, args.unit)
    unpacked = sum(1 for _d, _n, flat in rtl_ports if flat)
    print(f"gate_adapter: {args.unit} has {len(rtl_ports)} ports, {unpacked} of them unpacked arrays")

    # Write the renamed netlist and the adapter
    outdir = pathlib.Path(args.outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    rename_netlist(args.netlist, args.unit, outdir / f"{args.unit}{SUFFIX}.v")
    text = write_adapter(args.unit, header, rtl_ports, net_ports)
    (outdir / f"{args.unit}_adapter.sv").write_text(text, encoding="utf-8")


if __name__ == "__main__":
    main()
