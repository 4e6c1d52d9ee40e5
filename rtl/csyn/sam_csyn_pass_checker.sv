// Syndrome pass assertions

module sam_csyn_pass_checker
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slice_end,
    input logic drain_active,
    input logic drain_last,
    input logic busy,
    input logic done,
    input logic copy_phase,
    input logic buf_valid,
    input logic buf_write,
    input logic done_redo,
    input logic replaced_any,
    input logic rows_done
);

  // a slice never reaches the shadow before the previous one is written
  a_shadow_free :
  assert property (@(posedge clk) disable iff (!rst_n) slice_end |-> !drain_active || drain_last);

  // done pulses once at the end of a pass
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  // the copy only writes
  a_copy_writes :
  assert property (@(posedge clk) disable iff (!rst_n) copy_phase && buf_valid |-> buf_write);

  // a re-pass that replaced rows ends after every row syndrome is written back
  a_done_rows :
  assert property (@(posedge clk) disable iff (!rst_n) done && done_redo && replaced_any |->
      rows_done);

endmodule

bind sam_csyn_pass sam_csyn_pass_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slice_end(slice_end),
    .drain_active(drain_active),
    .drain_last(drain_last),
    .busy(busy),
    .done(done),
    .copy_phase(phase == PHASE_COPY),
    .buf_valid(buf_port.req_valid),
    .buf_write(buf_port.req_write),
    .done_redo(done_redo),
    .replaced_any(done_replaced != '0),
    .rows_done(rows_done)
);
