# Port clocks, then the repair that the clock tree step leaves out

# Count the port delays from the built tree, which the repair must see
set_propagated_clock [get_clocks core_clock]
source [file join [file dirname [info script]] port_clocks.tcl]
set_port_clocks

# Repair setup and hold as the clock tree step does
repair_timing_helper
detailed_placement
check_placement -verbose
