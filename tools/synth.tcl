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
close $report
report_results
report_cell_usage
report_checks -path_count 5 -digits 1

# List every failing endpoint, one line each, for the grouping in synth.sh
puts "failing endpoints:"
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1
puts "end of failing endpoints"
