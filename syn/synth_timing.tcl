# Slow-corner timing of a synthesized netlist
foreach lib $::env(ND_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ND_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(ND_SDC)

# Time data pins only, because the reset net is not buffered before placement
set_false_path -from [get_ports -quiet i_rst_n]

# Report the whole design
set worst [sta::worst_slack -max]
puts "wns [format %.1f [expr {min($worst, 0.0)}]]"
puts "tns [format %.1f [sta::total_negative_slack -max]]"
report_checks -path_delay max -digits 1 -fields {fanout}

# Group register, macro and output pins by the instance they sit in
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set name [get_full_name $pin]
  set dot [string first . $name]
  set unit [expr {$dot > 0 ? [string range $name 0 [expr {$dot - 1}]] : $::env(DESIGN_NAME)}]
  set slack [get_property $pin slack_max]
  if {$slack eq "INF" || $slack eq ""} {
    continue
  }
  lappend pins($unit) $pin
  if {![info exists worst_pin($unit)] || $slack < $worst_slack($unit)} {
    set worst_pin($unit) $pin
    set worst_slack($unit) $slack
  }
  if {![info exists failing($unit)]} {
    set failing($unit) 0
    set total($unit) 0.0
  }
  if {$slack < 0} {
    incr failing($unit)
    set total($unit) [expr {$total($unit) + $slack}]
  }
}

# Report the worst path of every unit
foreach unit [lsort [array names pins]] {
  puts [format "unit %-14s worst %8.1f ps  failing %6d of %6d  tns %10.1f" $unit \
      $worst_slack($unit) $failing($unit) [llength $pins($unit)] $total($unit)]
}
foreach unit [lsort [array names pins]] {
  puts "\n==== $unit"
  report_checks -path_delay max -to $worst_pin($unit) -digits 1 -fields {fanout}
}
