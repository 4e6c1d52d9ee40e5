// Decode context assertions, bound into each sam_seq_dec

module sam_seq_dec_checker
  import sam_pkg::*;
  import sam_seq_pkg::*;
#(
    parameter ctx_t CTX = '0
) (
    input logic                  clk,
    input logic                  rst_n,
    // context
    input logic                  ctx_active,
    input slot_t                 ctx_slot,
    input bank_t                 ctx_bank,
    input eps_t                  ctx_eps,
    input erase_list_t           ctx_erase_row,
    input row_map_t              ctx_erase_map,
    input row_map_t              ctx_missing_map,
    input logic                  ctx_four_track,
    // this context's jobs, before the arbiter
    input logic                  colreq_valid,
    input logic                  colreq_ready,
    input col_t                  colreq_col,
    input logic                  rowjob_valid,
    input logic                  rowjob_ready,
    input row_t                  rowjob_row,
    input row_mode_e             rowjob_mode,
    input col_map_t              rowjob_anchor,
    input col_map_t              rowjob_judged,
    input logic            [1:0] rowjob_stall_num,
    input col_t                  rowjob_stall_col0,
    input col_t                  rowjob_stall_col1,
    input logic                  load_request,
    input logic                  load_done,
    input logic                  bank_ready,
    // results, all contexts
    input logic                  verdict_valid,
    input ctx_t                  verdict_ctx,
    input logic                  rowres_valid,
    input ctx_t                  rowres_ctx,
    input logic            [7:0] cols_out,
    input logic            [8:0] rows_out,
    // progress
    input hcount_t               h,
    input hcount_t               cap,
    input logic                  dec_take,
    input logic                  dec_end,
    input dec_state_e            dec_state,
    input action_e               dec_action,
    input logic                  ctx_start,
    input logic                  ctx_done,
    input logic [DEADLINE_W-1:0] deadline
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic own_verdict;
  logic own_rowres;

  assign own_verdict = verdict_valid && (verdict_ctx == CTX);
  assign own_rowres = rowres_valid && (rowres_ctx == CTX);

  // jobs hold until taken
  a_colreq_hold :
  assert property (colreq_valid && !colreq_ready |=> colreq_valid && $stable(colreq_col));
  a_rowjob_hold :
  assert property (rowjob_valid && !rowjob_ready |=> rowjob_valid && $stable(
      rowjob_row
  ) && $stable(
      rowjob_mode
  ));

  // context static while the block decodes
  a_ctx_static :
  assert property (ctx_active && $past(
      ctx_active
  ) |-> $stable(
      ctx_slot
  ) && $stable(
      ctx_bank
  ) && $stable(
      ctx_eps
  ) && $stable(
      ctx_erase_row
  ) && $stable(
      ctx_erase_map
  ) && $stable(
      ctx_missing_map
  ) && $stable(
      ctx_four_track
  ));
  a_load_ctx :
  assert property (load_request |-> ctx_active);

  // A hand-over ends its pass long before a row table load would, so every column job waits for
  // both the load of its own block and the pass done of its bank.
  logic loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (dec_take) begin
      loaded_q <= 1'b0;
    end else if (load_done) begin
      loaded_q <= 1'b1;
    end
  end

  a_col_after_load :
  assert property (colreq_valid |-> loaded_q && bank_ready);
  a_jobs_ctx :
  assert property (colreq_valid || rowjob_valid |-> ctx_active);

  // strict pass boundary within the context
  a_col_boundary :
  assert property (colreq_valid |-> (rows_out == '0) && !rowjob_valid);
  a_row_boundary :
  assert property (rowjob_valid |-> (cols_out == '0) && !colreq_valid);

  // side inputs of the row unit static while this context's row jobs are in flight
  a_row_static :
  assert property ((rows_out != '0) || rowjob_valid |=> $stable(
      rowjob_anchor
  ) && $stable(
      rowjob_judged
  ) && $stable(
      rowjob_stall_num
  ) && $stable(
      rowjob_stall_col0
  ) && $stable(
      rowjob_stall_col1
  ));

  // every result of this context answers one of its jobs
  a_verdict_job :
  assert property (own_verdict |-> (cols_out != '0));
  a_rowres_job :
  assert property (own_rowres |-> (rows_out != '0));

  // the half-iteration count never passes a fixed cap
  a_cap :
  assert property ($stable(cap) && ($past(h) <= cap) |-> (h <= cap));

  // Progress. A block in the context moves through steps (context, row-table load, each pass,
  // the judge), each within STEP_CYCLES. It ends within 4 * CAP + 3 steps, or within DEADLINE
  // plus 9 steps, because past the deadline at most the current pass, the judge, a forced pass
  // and one column pass follow. The block bound is checked only while CAP and DEADLINE keep
  // the values they had at the take, since a write in between moves the end legally.
  // A step may wait behind one whole pass of the other context in the shared engines, so the
  // bound is twice that of a single context.
  localparam int STEP_CYCLES = 32768;

  logic                  block_open_q;
  logic                  regs_kept_q;
  logic [          31:0] block_cycles_q;
  logic [          15:0] step_cycles_q;
  hcount_t               cap_q;
  logic [DEADLINE_W-1:0] deadline_q;
  logic                  dec_step;
  logic [          39:0] cap_limit;
  logic [          39:0] deadline_limit;
  logic [          39:0] block_limit;

  assign dec_step = (dec_action != ACT_NONE) || ((dec_state == DEC_CTX) && ctx_done && !ctx_start);
  assign cap_limit = (40'(cap_q) * 40'd4 + 40'd3) * 40'(STEP_CYCLES);
  assign deadline_limit = 40'(deadline_q) + 40'd9 * 40'(STEP_CYCLES);
  assign block_limit = ((deadline_q != '0) && (deadline_limit < cap_limit)) ? deadline_limit :
      cap_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_open_q <= 1'b0;
      regs_kept_q <= 1'b0;
      block_cycles_q <= '0;
      step_cycles_q <= '0;
      cap_q <= '0;
      deadline_q <= '0;
    end else if (dec_take) begin
      block_open_q <= 1'b1;
      regs_kept_q <= 1'b1;
      block_cycles_q <= 32'd1;
      step_cycles_q <= 16'd1;
      cap_q <= cap;
      deadline_q <= deadline;
    end else if (dec_end) begin
      block_open_q <= 1'b0;
    end else if (block_open_q) begin
      if ((cap != cap_q) || (deadline != deadline_q)) begin
        regs_kept_q <= 1'b0;
      end
      if (block_cycles_q != '1) begin
        block_cycles_q <= block_cycles_q + 32'd1;
      end
      if (dec_step) begin
        step_cycles_q <= 16'd1;
      end else if (step_cycles_q != '1) begin
        step_cycles_q <= step_cycles_q + 16'd1;
      end
    end
  end

  a_take_idle :
  assert property (dec_take |-> !block_open_q);
  a_step_bound :
  assert property (block_open_q |-> (step_cycles_q <= 16'(STEP_CYCLES)));
  a_block_bound :
  assert property (block_open_q && regs_kept_q |-> (40'(block_cycles_q) <= block_limit));

endmodule
