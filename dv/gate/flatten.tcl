# Netlist flattened onto the Liberty cell functions
yosys -import
set top $::env(GATE_TOP)

# Read the cell functions, and the memory macros as black boxes
foreach lib $::env(GATE_LIBERTY) {
  read_liberty -ignore_miss_func $lib
}
foreach lib $::env(GATE_MACROS) {
  read_liberty -lib $lib
}

# Flatten the netlist and drop the wires left by the cell pins. Slang reads a netlist of 125,000
# cells in about half the time of the Verilog frontend.
read_slang $::env(GATE_NETLIST) --top $top
hierarchy -check -top $top
flatten -noscopeinfo
opt_clean -purge
stat

# Rename the top so that an adapter with the RTL ports can take its name
yosys rename $top ${top}_netlist
tee -q -o $::env(GATE_OUT).ports portlist
write_verilog -noattr $::env(GATE_OUT)
