# Setup at the slow corner and hold at the fast corner of a routed layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Report both checks in both corners
set failing 0
foreach corner {WC BC} {
  foreach check {max min} {
    set worst [sta::worst_slack -corner $corner -$check]
    set total [sta::total_negative_slack -corner $corner -$check]
    puts [format "corner %s %s worst %.1f tns %.1f" $corner \
        [expr {$check eq "max" ? "setup" : "hold"}] $worst $total]

    # Count a negative slack before rounding as failing, and the infinite slack of no timed path
    if {$worst < 0 || $worst > 1e30} {
      incr failing
    }
  }
}
puts "failing checks $failing"

# Check the clock that the layout was timed at
set clock [get_clocks -quiet core_clock]
if {$clock eq "" || abs([get_property $clock period] - 2350) > 0.001
    || ![get_property $clock is_propagated]} {
  error "core_clock is missing, not propagated or not of 2350 ps"
}

# Tell whether a written delay holds for an edge or bound, which it does without either flag
proc covers {line flag other} {
  expr {[string match "* -$flag *" $line] || ![string match "* -$other *" $line]}
}

# Collect the port delays on core_clock from the constraints in force
set written $::env(OBJECTS_DIR)/route_timing.sdc
write_sdc -no_timestamp $written
set stream [open $written]
foreach line [split [read $stream] "\n"] {
  if {![regexp {^set_(in|out)put_delay .*\[get_ports \{?([^{}]+)\}?\]$} $line -> direction port]
      || ![string match {* -clock \[get_clocks {core_clock}\] *} $line]} {
    continue
  }
  foreach {edge other_edge} {rise fall fall rise} {
    foreach {bound other_bound} {min max max min} {
      if {[covers $line $edge $other_edge] && [covers $line $bound $other_bound]} {
        set delays($direction,$port,$edge,$bound) 1
      }
    }
  }
}
close $stream

# Count ports without a minimum and a maximum delay, and endpoints without a check
set ports 0
foreach {direction list} [list in [all_inputs -no_clocks] out [all_outputs]] {
  foreach port $list {
    foreach key {rise,min rise,max fall,min fall,max} {
      if {![info exists delays($direction,[get_full_name $port],$key)]} {
        incr ports
        break
      }
    }
  }
}
set endpoints 0
foreach warning [sta::check_timing_cmd 0 0 0 0 1 0 0] {
  incr endpoints [expr {[llength $warning] - 1}]
}
puts "unconstrained ports $ports endpoints $endpoints"

# Count signal nets left without wires
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted $unrouted"

# Count drivers whose extracted parasitics miss a load. A net with wires but an open pin
# passes the count above and the flow's own routed check, and only the extraction shows it.
# A driver without parasitics counts only when its net has a load, because dummy clock
# loads, unused inputs and unused macro outputs have none.
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
set block [ord::get_db_block]
set open 0
set summaries 0
set section ""
foreach line [split $annotation "\n"] {
  if {[regexp {^Found ([0-9]+) (partially )?unannotated drivers?\.$} $line -> count partial]} {
    incr summaries
    set section [expr {$partial eq "" ? "unannotated" : "partial"}]
    if {$partial ne ""} {
      incr open $count
    }
  } elseif {$section eq "unannotated" && [regexp {^ (\S+)$} $line -> driver]} {
    set term [$block findITerm $driver]
    if {$term eq "NULL"} {
      set term [$block findBTerm $driver]
    }
    if {$term eq "NULL"} {
      error "driver $driver of the parasitic annotation report is not in the layout"
    }
    set net [$term getNet]
    if {$net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
      incr open
    }
  } elseif {$line ne "" && $section ne "partial"} {
    error "unparsed line of the parasitic annotation report: $line"
  }
}
if {$summaries != 2} {
  error "parasitic annotation report without its two counts"
}
puts "open drivers $open"

report_checks -path_delay max -corner WC -digits 1
report_checks -path_delay min -corner BC -digits 1
