// Row syndrome write-back assertions

module sam_csyn_rowsyn_checker
  import sam_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        req_valid,
    input logic        req_ready,
    input slot_t       req_slot,
    input row_t        req_row,
    input gf_t         req_s1,
    input gf_t         req_s2,
    input logic        part_valid,
    input logic        part_last,
    input row_t        part_row,
    input logic  [8:0] final_count,
    input logic  [8:0] back_row
);

  // write-backs hold until taken
  a_back_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=>
      req_valid && $stable(
      {req_slot, req_row, req_s1, req_s2}
  ));

  // a row is written back only once its last slice is in, and rows finish in order
  a_back_final :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> back_row < final_count);

  a_final_order :
  assert property (@(posedge clk) disable iff (!rst_n) part_valid && part_last |->
      final_count < 9'(NUM_ROWS) && part_row == row_t'(final_count));

  a_back_bound :
  assert property (@(posedge clk) disable iff (!rst_n) back_row <= final_count);

endmodule

bind sam_csyn_rowsyn sam_csyn_rowsyn_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(rst_wr.req_valid),
    .req_ready(rst_wr.req_ready),
    .req_slot(rst_wr.req_slot),
    .req_row(rst_wr.req_row),
    .req_s1(rst_wr.req_s1),
    .req_s2(rst_wr.req_s2),
    .part_valid(part_valid),
    .part_last(part_last),
    .part_row(part_row),
    .final_count(final_count),
    .back_row(back_row)
);
