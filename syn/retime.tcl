# Corner timing of a finished layout against the current constraints

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_retime.sdc

# The clock tree is built, so time the clock as routed
set_propagated_clock [get_clocks core_clock]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Count the port delays from the clocks of the registers behind them
source [file join [file dirname [info script]] port_clocks.tcl]
set port_clock [set_port_clocks]

# Report each corner
set summary [open $::env(REPORTS_DIR)/retime.txt w]
puts $summary $port_clock
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $summary [format "corner %s setup_slack_ps %.1f hold_slack_ps %.1f" $corner $setup $hold]
}

# Write the worst paths of each corner in full
set paths $::env(REPORTS_DIR)/retime_paths.txt
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -sort_by_slack \
      -fields {slew cap fanout} -digits 1 >> $paths
  }
}

# Group the ports by bus
set buses [dict create]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_name $port]
  regsub {\[[0-9]+\]$} $name {} bus
  dict lappend buses "[get_property $port direction] $bus" $port
}

# Find the worst path through each bus at each corner. The full reports go to a file of their
# own, and the slack is read back from a scratch copy, because report_checks returns no value.
set port_paths $::env(REPORTS_DIR)/retime_ports.txt
set scratch $::env(REPORTS_DIR)/retime_scratch.txt
close [open $port_paths w]
dict for {key ports} $buses {
  lassign $key direction bus
  set side [expr {$direction eq "input" ? "-from" : "-to"}]
  set line [list port $direction $bus]
  foreach corner $::env(CORNERS) {
    foreach {delay check} {max setup min hold} {
      report_checks $side $ports -path_delay $delay -corner $corner -group_path_count 1 \
        -fields {slew cap fanout} -digits 1 > $scratch
      set handle [open $scratch]
      set text [read $handle]
      close $handle
      set worst none
      foreach {match slack} [regexp -all -inline -line {^\s*(-?[0-9.]+)\s+slack \(} $text] {
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
      lappend line ${check}_$corner $worst
      set handle [open $port_paths a]
      puts $handle "==== $direction $bus $check $corner"
      puts $handle $text
      close $handle
    }
  }
  puts $summary [join $line " "]
}
file delete $scratch
close $summary
