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
    input logic done
);

  // a slice never reaches the shadow before the previous one is written
  a_shadow_free :
  assert property (@(posedge clk) disable iff (!rst_n) slice_end |-> !drain_active || drain_last);

  // done pulses once at the end of a pass
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

endmodule

bind sam_csyn_pass sam_csyn_pass_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slice_end(slice_end),
    .drain_active(drain_active),
    .drain_last(drain_last),
    .busy(busy),
    .done(done)
);
