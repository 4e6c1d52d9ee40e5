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
    input col_t        key_col,
    input slot_t       key_slot,
    input ctx_t        key_ctx,
    input slot_t       out_slot,
    input ctx_t        out_ctx,
    input row_t        out_row,
    input col_t        out_col,
    input gf_t         out_value,
    input logic        verdict_valid,
    input logic        verdict_ok,
    input col_t        verdict_col,
    input slot_t       verdict_slot,
    input ctx_t        verdict_ctx,
    input logic  [5:0] verdict_num,
    input logic  [5:0] fill_count   [2],
    input logic  [1:0] page_used,
    input logic  [5:0] release_index,
    input logic  [5:0] release_items,
    input logic        release_ready
);

  localparam int TagDepth = 4;
  localparam int MaxOpen = 3;

  typedef struct packed {
    col_t  col;
    slot_t slot;
    ctx_t  ctx;
  } tag_t;

  // tags of the columns taken, in order
  tag_t       tags       [TagDepth];
  logic [1:0] tag_head;
  logic [1:0] tag_tail;
  logic [2:0] tag_count;
  tag_t       corr_expect;
  logic       corr_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_head  <= '0;
      tag_tail  <= '0;
      tag_count <= '0;
    end else begin
      if (key_valid && key_ready) begin
        tag_tail <= tag_tail + 2'd1;
      end
      if (verdict_valid) begin
        tag_head <= tag_head + 2'd1;
      end
      tag_count <= tag_count + 3'(key_valid && key_ready) - 3'(verdict_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (key_valid && key_ready) begin
      tags[tag_tail] <= '{col: key_col, slot: key_slot, ctx: key_ctx};
    end
  end

  // A correction belongs to the oldest open column, or to the next one in the cycle of the
  // oldest column's verdict, because the verdict is registered after the page is released.
  assign corr_expect = verdict_valid ? tags[tag_head+2'd1] : tags[tag_head];
  assign corr_known  = tag_count > 3'(verdict_valid);

  // check that verdicts and corrections keep the tag of their column
  a_verdict_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_valid |-> tag_count != '0 && {verdict_col, verdict_slot, verdict_ctx} == tags[tag_head])
  else $error("verdict for column %0d slot %0d context %0d out of order", verdict_col,
              verdict_slot, verdict_ctx);

  a_corr_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_valid || row_valid |-> corr_known && {out_col, out_slot, out_ctx} == corr_expect)
  else $error("correction for column %0d slot %0d context %0d out of order", out_col, out_slot,
              out_ctx);

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tag_count <= 3'(MaxOpen))
  else $error("more open columns than pages");

  // check the correction fork
  a_buf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_valid && !buf_ready |=> buf_valid && $stable(
      {out_slot, out_ctx, out_row, out_col, out_value}
  ))
  else $error("corr_buf changed before it was taken");

  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && !row_ready |=> row_valid && $stable(
      {out_slot, out_ctx, out_row, out_col, out_value}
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
    .key_col(key.col),
    .key_slot(key.slot),
    .key_ctx(key.ctx),
    .out_slot(corr_buf.slot),
    .out_ctx(corr_buf.ctx),
    .out_row(out_row),
    .out_col(out_col),
    .out_value(out_value),
    .verdict_valid(verdict.valid),
    .verdict_ok(verdict.ok),
    .verdict_col(verdict.col),
    .verdict_slot(verdict.slot),
    .verdict_ctx(verdict.ctx),
    .verdict_num(verdict.num_corr),
    .fill_count(page_fill),
    .page_used({page_state[1] != PAGE_FREE, page_state[0] != PAGE_FREE}),
    .release_index(release_index),
    .release_items(page_items[release_page]),
    .release_ready(current_ready)
);
