# Synthesis of one top at the slow corner

# Arguments
lassign $argv top out_dir threads libraries dont_use sdc
set file_lists [lrange $argv 6 end]

# Collect sources from the file lists
proc read_file_list {path} {
  set sources {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend sources $line
  }
  close $channel
  return $sources
}

set sources {}
foreach list_file $file_lists {
  lappend sources {*}[read_file_list $list_file]
}

# Read libraries, design and constraints
set_thread_count $threads
read_liberty -dont_use $dont_use {*}$libraries
read_rtl -top $top {*}$sources
set_design_rules -same_polarity
link_design $top
read_sdc $sdc

# Build and write
file mkdir $out_dir/stages
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Report slack, cells and area
set report [open $out_dir/report.txt w]
puts $report "top $top"
set worst [worst_slack -max]
if {$worst > 1e29} {
  puts $report "worst_setup_slack_ps none"
} else {
  puts $report "worst_setup_slack_ps [format %.1f $worst]"
}
puts $report "total_negative_slack_ps [format %.1f [total_negative_slack -max]]"
puts $report "cells [llength [get_cells *]]"
set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
}
puts $report "area_um2 [format %.1f $area]"

# Add the worst slack at the ports, for the port budgets
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
proc worst_port_slack {ports} {
  set worst 1e30
  foreach port $ports {
    set worst [expr {min($worst, [get_property $port slack_max])}]
  }
  if {$worst > 1e29} {
    return none
  }
  return [format %.1f $worst]
}
puts $report "output_port_slack_ps [worst_port_slack [all_outputs]]"
puts $report "input_port_slack_ps [worst_port_slack $data_inputs]"
puts $report "reset_port_slack_ps [worst_port_slack [get_ports -quiet rst_n]]"
close $report
report_results
report_cell_usage
report_checks -path_count 5 -digits 1

# Show the latest paths to the outputs, from the inputs and through the unit
puts "port paths:"
report_checks -to [all_outputs] -path_count 10 -format end -digits 1
report_checks -to [all_outputs] -digits 1
if {[llength $data_inputs] > 0} {
  report_checks -from $data_inputs -path_count 10 -format end -digits 1
  report_checks -from $data_inputs -digits 1
  report_checks -from $data_inputs -to [all_outputs] -digits 1
  puts "inputs to outputs:"
  report_checks -from $data_inputs -to [all_outputs] -path_count 100000 -format end -digits 1
}
if {[llength [get_ports -quiet rst_n]] > 0} {
  puts "reset to outputs:"
  report_checks -from [get_ports rst_n] -to [all_outputs] -path_count 100000 -format end -digits 1
}
puts "registers to outputs:"
report_checks -from [all_registers -clock_pins] -to [all_outputs] -path_count 100000 -format end -digits 1
if {[llength $data_inputs] > 0} {
  puts "inputs to registers:"
  report_checks -from $data_inputs -to [all_registers -data_pins] -path_count 5000 -format end -digits 1
}
puts "end of port paths"

# List every failing endpoint, one line each, for the grouping in synth.sh
puts "failing endpoints:"
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1
puts "end of failing endpoints"
