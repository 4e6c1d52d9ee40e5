# Corner timing and routing summary of the finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Count the port delays from the routed clock tree
source [file join [file dirname [info script]] port_clocks.tcl]
set port_clock [set_port_clocks]

# Count signal nets with pins but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Report each corner
set summary [open $::env(REPORTS_DIR)/signoff.txt w]
puts $summary $port_clock
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $summary [format "corner %s setup_slack_ps %.1f hold_slack_ps %.1f" $corner $setup $hold]
}
puts $summary "unrouted_nets $unrouted"
close $summary
