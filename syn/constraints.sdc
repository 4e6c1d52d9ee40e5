# Samarinda-ECC timing constraints

# Clock at 450 MHz, in picoseconds
set clock_period 2222
set clock_uncertainty 20
create_clock -name core_clock -period $clock_period [get_ports clk]

# Port budgets
# Every register of the design is taken to be clocked at the same time, IO_CLOCK_LATENCY after the
# clock port of a unit in its own layout. Port delays therefore count from a virtual clock with
# that source latency, so that a budget is measured from the registers' clock edge in synthesis
# and in layout alike. Synthesis leaves the latency out and takes the clock as ideal.
create_clock -name io_clock -period $clock_period
set_clock_uncertainty $clock_uncertainty [all_clocks]
if {[info exists ::env(IO_CLOCK_LATENCY)] && $::env(IO_CLOCK_LATENCY) > 0} {
  set_clock_latency -source $::env(IO_CLOCK_LATENCY) [get_clocks io_clock]
}

# A signal between two units is given one arrival time at the receiving port, counted from the
# clock edge. The receiver takes it as its maximum input delay, and the driver must reach its port
# 100 ps sooner, which leaves room for the top-level wire and the mode muxes. So the driver's
# output delay and the receiver's input delay add up to the period less the uncertainty, plus
# those 100 ps, on every interface.
set top_wire 100
set arrival_default 900

# The default splits the period after 900 ps, because the units do more logic behind their inputs
# than in front of their outputs. Synthesis under the old budgets of 440 ps on both sides gave up
# to 1,700 ps from an input to a register (seq, buf, ing) and up to 1,400 ps from a register to an
# output (ing), most outputs leaving within 1,000 ps.
# A unit that passes a signal through its logic to an output (a ready from a request, a
# descriptor field from a slot number) needs the arrival of the output to follow that of the
# input by the logic between them plus the top-level wire. Such outputs arrive later, and the
# inputs that feed them, like the reset and the register fields, earlier. A name stands for the
# same signal on both sides of an interface.
set arrival_by_port {
  rst_n 600
  cfg.* 600
  ctx.prio 600
  slot.alloc_block 500
  slot.release_slot 400
  slot.alloc 1200
  slot.close_* 950
  slot.drop 1150
  slot.stage_open 1000
  key.* 1150
  stat.kes_active 1800
  stat.chf_active 1800
  wrow.* 700
  *.req_ready 1450
  rflag.wr_ready 1250
  rflag.rd_ready 1250
  stage.rd_ready 1250
  job.ready 1100
  rowjob.ready 1100
  desc.desc 1650
  desc.ready 1000
  rd_tready 1100
  pready 1100
}

# Earliest change at a port, after the clock edge
set arrival_min 20

# Find the arrival of each port, the first matching name counting
proc port_arrival {port} {
  set name [get_name $port]
  regsub {\[[0-9]+\]$} $name {} name
  foreach {pattern arrival} $::arrival_by_port {
    if {[string match $pattern $name]} {
      return $arrival
    }
  }
  return $::arrival_default
}

# Set the delays of each port
set budget [expr {$clock_period - $clock_uncertainty + $top_wire}]
foreach port [all_inputs -no_clocks] {
  set arrival [port_arrival $port]
  set_input_delay -max $arrival -clock io_clock $port
  set_input_delay -min $arrival_min -clock io_clock $port
}
foreach port [all_outputs] {
  set arrival [port_arrival $port]
  set_output_delay -max [expr {$budget - $arrival}] -clock io_clock $port
  set_output_delay -min [expr {-$arrival_min}] -clock io_clock $port
}

# Ports are driven by a small buffer and see a few fF beyond the port buffer
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.0 [all_outputs]
