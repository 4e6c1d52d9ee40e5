# Samarinda-ECC timing constraints

# Clock at 450 MHz, in picoseconds
set clock_period 2222
set clock_uncertainty 20

# Port budgets
# Every register of the design is taken to be clocked at the same time. Synthesis and placement,
# with an ideal clock, count the port delays from a virtual clock at that time. Once the clock tree
# is built, syn/port_clocks.tcl counts them from the registers and macros at each port's other
# end, at each corner, from the same budgets.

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
# inputs that feed them earlier. A name stands for one signal at all of its ends (see
# port_alias below). The first matching name counts, so exact names go ahead of patterns.
set arrival_by_port {}

# Reset and register fields, which reach outputs through logic in several units
lappend arrival_by_port {*}{
  rst_n 600
  cfg.* 600
  ctx.prio 600
}

# Syndrome store. It answers a column request by looking the column and the context's bank up,
# about 420 ps from the column to the ready. The sequencer sends the column and context from its
# arbiter within about 400 ps, and takes the ready into the arbiter's lock and the worklist's pop
# in about 610 ps. The flag table's busy slots reach the store's flag requests within about 180 ps,
# and the reset within 330 ps. A re-pass start reaches the start ready within 80 ps. The combine
# port's request leaves the pass state at about 900 ps, so its ready follows later than the other
# readies of the buffer, and the row status writes of a pass leave at about 960 ps. Ingest answers
# them with a ready that it forms from the row status read request, about 260 ps behind it across
# its tall core.
lappend arrival_by_port {*}{
  colreq.col 650
  colreq.ctx 650
  colreq.ready 1400
  rflag.wr_busy 700
  rflag.wr_valid 1050
  rflag.rd_valid 1050
  pass.start_redo 700
  pass.start_ready 1000
  cmb_port.req_valid 1000
  cmb_port.req_ready 1550
  rst_wr.req_ready 1350
  rst_wr.* 1000
}

# Write path into the buffer. Ingest and the formatter both send their buffer writes from registers.
# The buffer never refuses ingest, so no client uses ing_port.req_ready in its logic, and it takes
# the arrival of the other readies, the reset crossing the buffer's die. The buffer weighs the
# ingest request against the syndrome, combine and drain ports, whose readies go back to their
# clients within about 470 ps of a request. Every macro's address follows the ingest slot through
# the same weighing, within about 1,400 ps, so the ingest request arrives first. The syndrome
# store's write data leaves its copy queue's registers, and the buffer spreads it over all 66 macros
# in about 1,330 ps, so it arrives at 800 ps. The drain port's ready, which weighs all three other
# ports, gets the most room, because its clients have time behind it. The formatter forms wrow.ready
# from its own registers and from the reset, within about 160 ps.
lappend arrival_by_port {*}{
  ing_port.req_valid 600
  ing_port.req_slot 600
  ing_port.req_slice 600
  ing_port.req_row 600
  syn_port.req_wdata 800
  drain_port.req_ready 1550
  wrow.ready 1000
  wrow.* 700
  *.req_ready 1450
}

# Slot bus. The sequencer turns the allocated block number into the descriptor within about
# 1,000 ps and the allocation itself within 300 ps. The allocation leaves ingest at about 1,150 ps,
# and the closing slots about 150 ps later from the same row classification. They only set the
# staging windows behind them. The staging block numbers and the release leave sequencer
# registers. The close reports leave the walk's queue head at about 1,030 ps.
lappend arrival_by_port {*}{
  slot.alloc_block 500
  slot.release_slot 400
  slot.release_valid 500
  slot.stage_block 500
  slot.alloc 1290
  slot.closing 1450
  slot.close_* 1100
  slot.drop 1150
  slot.stage_open 1000
  desc.desc 1700
  desc.ready 1000
}

# Registered fields that their receivers decode deeply or form a ready from
lappend arrival_by_port {*}{
  ctx.erase_map 800
  coljob.ctx 800
  rowjob.ctx 800
  row_corr_buf.ctx 700
  row_corr_syn.ctx 700
}

# Readies and status that follow a request or a key through the receiving unit
lappend arrival_by_port {*}{
  key.* 1150
  stat.kes_active 1800
  stat.chf_active 1800
  rflag.wr_ready 1250
  rflag.rd_ready 1250
  stage.rd_ready 1250
  coljob.ready 1100
  rowjob.ready 1100
  rd_tready 1100
  hin_tready 1100
  vfy_tready 1100
  pready 1100
}

# Ports that take another name, as unit, port and signal name. Two units that name their ends of
# one interface differently would otherwise give one signal two arrivals, and a port name that
# stands for two interfaces would give two signals one. The buffer's clients take the buffer's
# port names, and the other interfaces the names of their instances at the top level.
set port_alias {
  sam_ing buf_port ing_port
  sam_fmt buf_wr ing_port
  sam_fmt buf_rd drain_port
  sam_out buf_port drain_port
  sam_csyn buf_port syn_port
  sam_ing acc_out acc_in
  sam_csyn req colreq
  sam_csyn job coljob
  sam_kes job coljob
  sam_row job rowjob
  sam_row res rowres
  sam_chf corr_buf col_corr_buf
  sam_buf col_corr col_corr_buf
  sam_chf corr_row col_corr_row
  sam_row col_corr col_corr_row
  sam_seq col_corr col_corr_row
  sam_row corr_buf row_corr_buf
  sam_buf row_corr row_corr_buf
  sam_row corr_syn row_corr_syn
  sam_csyn row_corr row_corr_syn
  sam_seq row_corr row_corr_syn
}

# Earliest change at a port, after the clock edge
set arrival_min 20

# Name of the unit, which synthesis returns as an object and layout as a string
proc design_name {} {
  set design [current_design]
  if {[catch {get_name $design} name]} {
    return $design
  }
  return $name
}
set unit_design [design_name]

# Find the arrival of each port, the first matching name counting
proc port_arrival {port} {
  set name [get_name $port]
  regsub {\[[0-9]+\]$} $name {} name
  foreach {unit unit_port signal} $::port_alias {
    if {$unit eq $::unit_design && [string match "$unit_port.*" $name]} {
      set name $signal[string range $name [string length $unit_port] end]
      break
    }
  }
  foreach {pattern arrival} $::arrival_by_port {
    if {[string match $pattern $name]} {
      return $arrival
    }
  }
  return $::arrival_default
}

# Interface budget, from edge to edge
set budget [expr {$clock_period - $clock_uncertainty + $top_wire}]

# The port clock script reads the budgets alone
if {[info exists ::port_budgets_only]} {
  return
}

# Clocks
create_clock -name core_clock -period $clock_period [get_ports clk]
create_clock -name io_clock -period $clock_period
set_clock_uncertainty $clock_uncertainty [all_clocks]

# Set the delays of each port
# An output holds until its receiver's inputs may change, the earliest change after the edge.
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
