# Liberty cell functions against the vendor models
yosys -import

# Read the vendor models without their timing blocks and flop primitives, which Yosys does not take
set models [file join [file dirname $::env(GATE_LOG)] vendor.v]
exec sed -e {/^primitive/,/^endprimitive/d} -e {/^\s*specify/,/^\s*endspecify/d} \
    {*}$::env(GATE_MODELS) > $models
read_verilog $models
tee -q -o $models.cells select -list-mod *
design -stash vendor
foreach lib $::env(GATE_LIBERTY) {
  read_liberty -ignore_miss_func $lib
}
design -stash liberty

# Prove each cell equal to its Liberty function for every input value
set file [open $models.cells]
set cells [lsort [split [string trim [read $file]]]]
close $file
foreach cell $cells {
  log "cells: proving $cell"
  design -reset
  design -copy-from vendor -as vendor $cell
  design -copy-from liberty -as liberty $cell
  miter -equiv -flatten -make_assert vendor liberty miter
  hierarchy -top miter
  sat -verify -prove-asserts -show-inputs miter
}
puts "cells: [llength $cells] cells equal to their Liberty functions"
