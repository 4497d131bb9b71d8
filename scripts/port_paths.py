#!/usr/bin/env python3
# Input-to-output paths of one unit
import argparse
import json
import os
import subprocess
import sys
import time
from collections import defaultdict

# Ports that start no path at a unit boundary
CLOCKS = {"i_clk"}

# Cells whose outputs are registered or stored
STATE = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$sr", "$ff", "$dlatch", "$adlatch",
         "$dlatchsr", "$memwr", "$memwr_v2", "$meminit", "$meminit_v2"}

# Registered cells whose asynchronous controls still reach the output
ASYNC = {"$adff": ("ARST",), "$adffe": ("ARST",), "$aldff": ("AD", "ALOAD"),
         "$aldffe": ("AD", "ALOAD"), "$dffsr": ("SET", "CLR"), "$dffsre": ("SET", "CLR")}

# Cells whose output bit reads only the same bit of each data input
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$bweqx", "$bwmux",
           "$_AND_", "$_OR_", "$_XOR_", "$_XNOR_", "$_NAND_", "$_NOR_", "$_NOT_", "$_BUF_",
           "$_ANDNOT_", "$_ORNOT_", "$_MUX_"}

# Memory macros, read as black boxes from their simulation models
MACROS = ["fakeram7_256x256", "fakeram7_64x256", "fakeregfile_128x64", "fakeregfile_64x64",
          "fakeregfile_32x46"]
MODELS = "dv/front/models"


def elaborate(unit, sources, out, log):
    # Flatten the unit at its full size, with the macros as black boxes
    models = " ".join(f"{MODELS}/{macro}.sv" for macro in MACROS)
    boxes = " ".join(f"--blackboxed-module {macro}" for macro in MACROS)
    script = (f"read_slang -D SYNTHESIS -D ND_ASAP7_MACROS --top {unit} {boxes} "
              f"-f {sources} {MODELS}/tb_macro_pkg.sv {models}; "
              f"hierarchy -check -top {unit}; proc; flatten; opt_clean; opt_expr; opt_clean; "
              f"stat; write_json {out}")
    try:
        result = subprocess.run(["yosys", "-q", "-l", log, "-p", script],
                                stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
    except OSError as error:
        sys.stderr.write(f"port_paths: cannot run yosys: {error}\n")
        return None
    if result.returncode != 0:
        sys.stderr.write(result.stderr[-4000:].rstrip() + "\n")
        return None
    with open(out) as handle:
        design = json.load(handle)["modules"]
    return design, design.get(unit)


def bits_of(bits):
    return [b for b in bits if not isinstance(b, str)]


def dependencies(cell, boxes):
    # Yield (output bits, input bits) for each group of outputs that reads the same inputs
    kind = cell["type"]
    conn = cell["connections"]
    params = cell.get("parameters", {})
    if kind in boxes or kind in STATE:
        return
    if kind in ASYNC:
        yield bits_of(conn["Q"]), [b for p in ASYNC[kind] for b in bits_of(conn.get(p, []))]
        return
    if kind in ("$mem_v2", "$memrd", "$memrd_v2"):
        # An asynchronous read port reads its address and enable through the array
        ports = number(params.get("RD_PORTS", "1"))
        clocked = number(params.get("RD_CLK_ENABLE", params.get("CLK_ENABLE", "0")))
        width = number(params["WIDTH"])
        abits = number(params["ABITS"])
        data = conn.get("RD_DATA", conn.get("DATA"))
        address = conn.get("RD_ADDR", conn.get("ADDR"))
        for port in range(ports):
            if not clocked >> port & 1:
                yield (bits_of(data[port * width:(port + 1) * width]),
                       bits_of(address[port * abits:(port + 1) * abits]))
        return
    directions = cell["port_directions"]
    inputs = {p: conn[p] for p, d in directions.items() if d == "input"}
    outputs = [p for p, d in directions.items() if d == "output"]
    if kind in BITWISE:
        signed = {p: number(params.get(f"{p}_SIGNED", "0")) != 0 for p in inputs}
        for port in outputs:
            for index, bit in enumerate(conn[port]):
                if isinstance(bit, str):
                    continue
                reads = []
                for name, source in inputs.items():
                    if name == "EN":
                        reads.extend(source)
                    elif index < len(source):
                        reads.append(source[index])
                    elif signed[name] and source:
                        reads.append(source[-1])
                yield [bit], bits_of(reads)
        return
    if kind in ("$mux", "$pmux"):
        width = len(conn["Y"])
        data = conn["A"] + conn["B"]
        for index, bit in enumerate(conn["Y"]):
            if not isinstance(bit, str):
                yield [bit], bits_of(data[index::width] + conn["S"])
        return

    # Any other cell is taken to read every input bit into every output bit
    yield ([b for port in outputs for b in bits_of(conn[port])],
           bits_of([b for source in inputs.values() for b in source]))


def number(value):
    return value if isinstance(value, int) else int(value, 2)


def analyse(module, boxes):
    # Label each net bit with the input ports that reach it
    ports = module["ports"]
    names = sorted(p for p, v in ports.items() if v["direction"] == "input" and p not in CLOCKS)
    index = {name: i for i, name in enumerate(names)}
    reach = defaultdict(int)
    for name in names:
        for bit in bits_of(ports[name]["bits"]):
            reach[bit] |= 1 << index[name]

    # Build the edges of the combinational cells
    fanout = defaultdict(list)
    drives = []
    for cell in module["cells"].values():
        for targets, reads in dependencies(cell, boxes):
            if not targets or not reads:
                continue
            node = len(drives)
            drives.append((targets, reads))
            for source in set(reads):
                fanout[source].append(node)

    # Propagate the labels to a fixed point
    pending = list(range(len(drives)))
    while pending:
        targets, reads = drives[pending.pop()]
        label = 0
        for source in reads:
            label |= reach[source]
        if not label:
            continue
        for bit in targets:
            if label | reach[bit] != reach[bit]:
                reach[bit] |= label
                pending.extend(fanout[bit])

    # Collect the inputs of each output port
    found = {}
    for name, port in sorted(ports.items()):
        if port["direction"] != "output":
            continue
        label = 0
        for bit in bits_of(port["bits"]):
            label |= reach[bit]
        if label:
            found[name] = [n for n in names if label >> index[n] & 1]

    # Walk back from each output found to the input bits it reads
    drivers = defaultdict(list)
    for node, (targets, reads) in enumerate(drives):
        for bit in targets:
            drivers[bit].append(node)
    where = {}
    for name in names:
        for offset, bit in enumerate(ports[name]["bits"]):
            if not isinstance(bit, str):
                where.setdefault(bit, []).append((name, offset))
    detail = {}
    for output in found:
        seen = set()
        stack = [b for b in bits_of(ports[output]["bits"]) if reach[b]]
        outputs = sorted({i for i, b in enumerate(ports[output]["bits"]) if not isinstance(b, str)
                          and reach[b]})
        sources = defaultdict(set)
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            for name, offset in where.get(bit, []):
                sources[name].add(offset)
            for node in drivers[bit]:
                stack.extend(s for s in drives[node][1] if reach[s])
        detail[output] = (outputs, {n: sorted(v) for n, v in sources.items()})
    return found, detail, len(module["cells"])


def ranges(name, offsets, width):
    # Name bits as port[msb:lsb] ranges, or the bare port when every bit is read
    if len(offsets) == width:
        return name
    parts = []
    first = last = offsets[0]
    for offset in offsets[1:] + [None]:
        if offset is not None and offset == last + 1:
            last = offset
            continue
        parts.append(f"{name}[{last}]" if first == last else f"{name}[{last}:{first}]")
        if offset is not None:
            first = last = offset
    return " ".join(reversed(parts))


def accepted(path, unit):
    # Read the listed paths of one unit, each with a reason
    listed = {}
    with open(path) as handle:
        for line_number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 3)
            if len(fields) < 4:
                raise ValueError(f"{path}:{line_number}: expected unit, output, inputs, reason")
            if fields[0] == unit:
                listed[fields[1]] = set(fields[2].split(","))
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("--accept", help="file of listed paths, one output a line with a reason")
    parser.add_argument("--list", default="rtl/nd_rach.f", help="file list of the design")
    parser.add_argument("--build", default=os.path.join(os.environ.get("ND_BUILD", "build"),
                                                        "port_paths"))
    args = parser.parse_args()
    unit = args.unit
    os.makedirs(args.build, exist_ok=True)
    out = os.path.join(args.build, f"{unit}.json")
    log = os.path.join(args.build, f"{unit}.log")

    # Elaborate and analyse the unit
    start = time.time()
    print(f"port_paths: {unit}, yosys read_slang at full size", flush=True)
    elaborated = elaborate(unit, args.list, out, log)
    if elaborated is None or elaborated[1] is None:
        print(f"port_paths: {unit} FAILED, no netlist (log in {log})")
        return 2
    design, module = elaborated
    boxes = {name for name, m in design.items() if m.get("attributes", {}).get("blackbox")}
    missing = {c["type"] for c in module["cells"].values()
               if not c["type"].startswith("$") and c["type"] not in boxes}
    if missing:
        print(f"port_paths: {unit} FAILED, cells of no known kind: {' '.join(sorted(missing))}")
        return 2
    found, detail, cells = analyse(module, boxes)
    ports = module["ports"]
    os.remove(out)
    try:
        listed = accepted(args.accept, unit) if args.accept else {}
    except (OSError, ValueError) as error:
        print(f"port_paths: {unit} FAILED, {error}")
        return 2

    # Report each output with its inputs, and whether it is listed
    status = 0
    for output, inputs in found.items():
        state = "listed" if set(inputs) == listed.get(output) else "FAIL"
        if state == "FAIL":
            status = 1
        print(f"port_paths: {unit} {state} {output} <- {', '.join(inputs)}")
        bits, sources = detail[output]
        reads = ", ".join(ranges(n, sources[n], len(ports[n]["bits"])) for n in sorted(sources))
        print(f"    {ranges(output, bits, len(ports[output]['bits']))} <- {reads}")
        if state == "FAIL" and output in listed:
            print(f"    listed with {', '.join(sorted(listed[output]))}")
    for output in sorted(set(listed) - set(found)):
        print(f"port_paths: {unit} FAIL {output} is listed but has no input path")
        status = 1
    print(f"port_paths: {unit} {'passed' if status == 0 else 'FAILED'}, outputs with input "
          f"paths {len(found)}, cells {cells}, {time.time() - start:.0f} s", flush=True)
    return status


if __name__ == "__main__":
    sys.exit(main())
