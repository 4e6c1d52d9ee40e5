// Column syndrome shadow assertions

module sam_csyn_columns_checker (
    input logic clk,
    input logic rst_n,
    input logic slice_end,
    input logic load,
    input logic drain_active,
    input logic drain_last
);

  // a slice never reaches the shadow before the previous one is written
  a_shadow_free :
  assert property (@(posedge clk) disable iff (!rst_n) slice_end || load |->
      !drain_active || drain_last);

  // the pass's words and the accumulator never load the shadow together
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(slice_end && load));

endmodule

bind sam_csyn_columns sam_csyn_columns_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slice_end(slice_end),
    .load(load),
    .drain_active(drain_active),
    .drain_last(drain_last)
);
