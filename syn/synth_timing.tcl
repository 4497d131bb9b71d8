# Slow-corner timing of a synthesized netlist
foreach lib $::env(ND_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ND_NETLIST)

# Stop on a module or cell without a definition, which would otherwise become a black box
# whose paths go untimed
link_design -no_black_boxes $::env(DESIGN_NAME)
read_sdc $::env(ND_SDC)

# Time data pins only, because the reset net is not buffered before placement
set_false_path -from [get_ports -quiet i_rst_n]

# Report the whole design
set worst [sta::worst_slack -max]
puts "wns [format %.1f [expr {min($worst, 0.0)}]]"
puts "tns [format %.1f [sta::total_negative_slack -max]]"
report_checks -path_delay max -digits 1 -fields {fanout}

# Count a negative slack before rounding as failing, and the infinite slack of no timed path
puts "failing checks [expr {$worst < 0 || $worst > 1e30}]"

# Name a register by its instance, or by its output net where the netlist numbers the instance
proc register_name {pin} {
  set pin_name [string map {\\ ""} [get_full_name $pin]]
  set slash [string last / $pin_name]
  if {$slash < 0} {
    return $pin_name
  }
  set inst_name [string range $pin_name 0 [expr {$slash - 1}]]
  if {![regexp {(^|/)_[0-9]+_$} $inst_name]} {
    return $inst_name
  }
  set inst [get_cells -of_objects $pin]
  foreach out [get_pins -of_objects $inst] {
    if {[get_property $out direction] ne "output"} {
      continue
    }
    set net [get_nets -quiet -of_objects $out]
    if {$net eq ""} {
      continue
    }
    set name [string map {\\ ""} [get_full_name $net]]
    if {![regexp {(^|/)_[0-9]+_$} $name]} {
      return $name
    }
  }
  return ""
}

# Group register, macro and output pins by the unit instance their register names start with,
# in a flat or a hierarchical netlist
set endpoints [open $::env(ND_ENDPOINTS) w]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack eq "INF" || $slack eq ""} {
    continue
  }
  set name [register_name $pin]
  puts $endpoints "[get_full_name $pin] [expr {$name eq "" ? "-" : $name}] $slack"
  if {$name eq ""} {
    set unit unnamed
  } elseif {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> prefix]} {
    set unit $prefix
  } else {
    set unit $::env(DESIGN_NAME)
  }
  lappend pins($unit) $pin
  if {![info exists worst_pin($unit)] || $slack < $worst_slack($unit)} {
    set worst_pin($unit) $pin
    set worst_slack($unit) $slack
    set worst_name($unit) $name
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
close $endpoints

# Report the worst path of every unit
foreach unit [lsort [array names pins]] {
  puts [format "unit %-14s worst %8.1f ps  failing %6d of %6d  tns %10.1f  at %s" $unit \
      $worst_slack($unit) $failing($unit) [llength $pins($unit)] $total($unit) $worst_name($unit)]
}
foreach unit [lsort [array names pins]] {
  puts "\n==== $unit"
  report_checks -path_delay max -to $worst_pin($unit) -digits 1 -fields {fanout net}
}
