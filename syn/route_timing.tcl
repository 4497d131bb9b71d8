# Setup at the slow corner and hold at the fast corner of a routed layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Report both checks in both corners
foreach corner {WC BC} {
  foreach check {max min} {
    set worst [sta::worst_slack -corner $corner -$check]
    set total [sta::total_negative_slack -corner $corner -$check]
    puts [format "corner %s %s worst %.1f tns %.1f" $corner \
        [expr {$check eq "max" ? "setup" : "hold"}] $worst $total]
  }
}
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

report_checks -path_delay max -corner WC -digits 1
report_checks -path_delay min -corner BC -digits 1
