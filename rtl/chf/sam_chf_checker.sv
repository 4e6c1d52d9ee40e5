// Chien-Forney checks

module sam_chf_checker
  import sam_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        key_valid,
    input logic        key_ready,
    input gf_t         key_lambda0,
    input logic        buf_valid,
    input logic        buf_ready,
    input logic        row_valid,
    input logic        row_ready,
    input slot_t       out_slot,
    input row_t        out_row,
    input col_t        out_col,
    input gf_t         out_value,
    input logic        verdict_valid,
    input logic        verdict_ok,
    input logic  [5:0] verdict_num,
    input logic  [5:0] fill_count   [2],
    input logic  [1:0] page_used,
    input logic  [5:0] release_index,
    input logic  [5:0] release_items,
    input logic        release_ready
);

  // check the correction fork
  a_buf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_valid && !buf_ready |=> buf_valid && $stable(
      {out_slot, out_row, out_col, out_value}
  ))
  else $error("corr_buf changed before it was taken");

  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && !row_ready |=> row_valid && $stable(
      {out_slot, out_row, out_col, out_value}
  ))
  else $error("corr_row changed before it was taken");

  a_value_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) buf_valid || row_valid |-> out_value != 8'h00)
  else $error("zero correction sent");

  // check key intake
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !key_ready)
  else $error("key ready in reset");

  a_key_scale :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> key_lambda0 != 8'h00)
  else $error("key with a zero constant term");

  // check page bounds
  for (genvar p = 0; p < 2; p++) begin : g_page
    a_fill_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      page_used[p] |-> fill_count[p] <= 6'(NUM_CSYN))
    else $error("page %0d list overflow", p);
  end

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_ready |-> release_index <= release_items)
  else $error("release past the end of the page");

  a_verdict_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_valid && !verdict_ok |-> verdict_num == '0)
  else $error("failed column with corrections");

endmodule

bind sam_chf sam_chf_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .key_valid(key.valid),
    .key_ready(key.ready),
    .key_lambda0(key.lambda[0]),
    .buf_valid(corr_buf.valid),
    .buf_ready(corr_buf.ready),
    .row_valid(corr_row.valid),
    .row_ready(corr_row.ready),
    .out_slot(corr_buf.slot),
    .out_row(out_row),
    .out_col(out_col),
    .out_value(out_value),
    .verdict_valid(verdict.valid),
    .verdict_ok(verdict.ok),
    .verdict_num(verdict.num_corr),
    .fill_count(page_fill),
    .page_used({page_state[1] != PAGE_FREE, page_state[0] != PAGE_FREE}),
    .release_index(release_index),
    .release_items(page_items[release_page]),
    .release_ready(current_ready)
);
