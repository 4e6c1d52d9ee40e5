# Samarinda-ECC timing constraints

# Clock at 450 MHz, in picoseconds
set clock_period 2222
create_clock -name core_clock -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks core_clock]

# Port budgets, a fifth of the period at most
set input_max 440
set input_min 40
set output_max 440
set output_min 20

# Inputs of a unit come from registers of its neighbours on the same clock tree, so the
# earliest input change follows the clock by about the insertion delay. A layout run sets
# IO_CLOCK_LATENCY to the delay that it expects. Against an ideal external clock, hold repair
# would fill the wide inputs of a unit with buffers.
set io_latency 0
if {[info exists ::env(IO_CLOCK_LATENCY)]} {
  set io_latency $::env(IO_CLOCK_LATENCY)
}
set input_min [expr {min($input_min + $io_latency, $input_max)}]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock $data_outputs
set_output_delay -min $output_min -clock core_clock $data_outputs
