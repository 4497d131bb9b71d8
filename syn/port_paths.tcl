# Input-to-output paths of one unit
set unit $::env(ND_UNIT)
set out $::env(ND_PATHS_OUT)
set models dv/front/models
set macros {fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}

# Read the unit at its layout size, with the macros as black boxes
set options [list -D SYNTHESIS -D ND_ASAP7_MACROS --top $unit]
foreach {name value} $::env(ND_PARAMS) {
  lappend options -G $name=$value
}
foreach macro $macros {
  lappend options --blackboxed-module $macro
}
lappend options -f rtl/nd_rach.f $models/tb_macro_pkg.sv
foreach macro $macros {
  lappend options $models/$macro.sv
}
yosys read_slang {*}$options
yosys hierarchy -check -top $unit
yosys proc
yosys flatten
yosys opt_clean
yosys cd $unit

# Map memories and simple cells to single bits
yosys memory -nomap
yosys memory_map
yosys async2sync
yosys simplemap

# Cut every path at a flop or a macro. async2sync has already turned an asynchronous
# reset or load into logic after the flop, so that its path to the output is kept.
yosys delete {t:$_*FF*_} {t:$_DLATCH*} {t:$_SR_*} {*}[lmap macro $macros {string cat t:$macro}]
yosys select -assert-none {t:$*ff*} {t:$*latch*} {t:$sr} {t:$_SR_*} {t:$mem*}

# Split every net and port into bits, and buffer direct connections so that select follows them
yosys splitnets -ports -format @
yosys insbuf

# Find the outputs that the inputs reach
proc selected {file args} {
  yosys tee -q -o $file select -list {*}$args
  set handle [open $file]
  set names {}
  foreach line [split [read $handle] "\n"] {
    if {$line ne ""} {
      lappend names [regsub {@[0-9]+$} [lindex [split $line /] end] {}]
    }
  }
  close $handle
  return [lsort -unique $names]
}
set outputs [selected $out.cone {i:*} {w:i_clk} %d {%co*} {o:*} %i]

# List the inputs of each output found
set lines {}
foreach output $outputs {
  set inputs [selected $out.cone w:$output w:$output@* %u {%ci*} {i:*} %i]
  lappend lines "$unit $output [join $inputs ,]"
}
file delete $out.cone
lappend lines "end $unit"
set handle [open $out w]
puts $handle [join $lines "\n"]
close $handle
