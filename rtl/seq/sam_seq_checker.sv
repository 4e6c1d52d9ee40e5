// Sequencer assertions, bound into sam_seq

module sam_seq_checker
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    // ingest
    input logic              free_ok,
    input logic              alloc,
    input logic              drop,
    // syndrome pass
    input logic              start_valid,
    input logic              start_ready,
    input slot_t             start_slot,
    input bank_t             start_bank,
    input row_map_t          start_missing,
    input logic              start_redo,
    input row_map_t          start_exact,
    input logic              done,
    input logic              done_redo,
    input row_map_t          done_replaced,
    // staging windows
    input logic              stage_open      [NUM_SLOTS],
    input logic              release_valid,
    input slot_t             release_slot,
    input logic [DEADLINE_W-1:0] hold_cycles,
    input logic              held_slot       [NUM_SLOTS],
    input logic              redo_slot       [NUM_SLOTS],
    input logic              redecoded_slot  [NUM_SLOTS],
    input logic              head_ended,
    input logic              free_valid,
    input slot_t             free_slot,
    input logic              release_wait    [NUM_SLOTS],
    // context
    input logic              ctx_active,
    input slot_t             ctx_slot,
    input bank_t             ctx_bank,
    input eps_t              ctx_eps,
    input erase_list_t       ctx_erase_row,
    input row_map_t          ctx_erase_map,
    input row_map_t          ctx_missing_map,
    input logic              ctx_four_track,
    // jobs
    input logic              colreq_valid,
    input logic              colreq_ready,
    input col_t              colreq_col,
    input logic              verdict_valid,
    input logic              rowjob_valid,
    input logic              rowjob_ready,
    input row_t              rowjob_row,
    input row_mode_e         rowjob_mode,
    input col_map_t          rowjob_anchor,
    input col_map_t          rowjob_judged,
    input logic        [1:0] rowjob_stall_num,
    input col_t              rowjob_stall_col0,
    input col_t              rowjob_stall_col1,
    input logic              rowjob_load_start,
    input logic              rowres_valid,
    input logic        [7:0] cols_out,
    input logic        [8:0] rows_out,
    // drain
    input logic              desc_valid,
    input logic              desc_ready,
    input logic              desc_is_drop,
    input slot_t             desc_slot,
    input desc_t             desc_desc,
    input logic        [4:0] queue_level,
    input logic              queue_push,
    input logic              queue_pop,
    input logic              spill_valid,
    input hcount_t           h,
    input hcount_t           cap,
    // decoder progress
    input logic              dec_take,
    input logic              dec_end,
    input dec_state_e        dec_state,
    input action_e           dec_action,
    input logic              ctx_start,
    input logic              ctx_done,
    input logic [DEADLINE_W-1:0] deadline
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ingest never opens and drops in one cycle, and allocates only a free slot
  a_open_one :
  assert property (!(alloc && drop));
  a_alloc_free :
  assert property (alloc |-> free_ok);

  // sources hold valid and payload until ready
  a_start_hold :
  assert property (start_valid && !start_ready |=> start_valid && $stable(
      start_slot
  ) && $stable(
      start_bank
  ) && $stable(
      start_missing
  ) && $stable(
      start_redo
  ) && $stable(
      start_exact
  ));

  // done_redo and done_replaced count only with a pass end; a normal pass replaces nothing
  a_done_replaced :
  assert property (done && !done_redo |-> (done_replaced == '0));
  a_redo_once :
  assert property (start_valid && start_redo |-> !redecoded_slot[start_slot]);
  a_colreq_hold :
  assert property (colreq_valid && !colreq_ready |=> colreq_valid && $stable(colreq_col));
  a_rowjob_hold :
  assert property (rowjob_valid && !rowjob_ready |=> rowjob_valid && $stable(
      rowjob_row
  ) && $stable(
      rowjob_mode
  ));
  // RETAINED is judged in the cycle of the hand-off, so it alone may change while waiting.
  a_desc_hold :
  assert property (desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_is_drop
  ) && $stable(
      desc_slot
  ) && ($past(
      desc_desc
  ) & ~(desc_t'(1) << DB_RETAINED)) == (desc_desc & ~(desc_t'(1) << DB_RETAINED)));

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
  assert property (rowjob_load_start |-> ctx_active);
  a_jobs_ctx :
  assert property (colreq_valid || rowjob_valid |-> ctx_active);

  // strict pass boundary
  a_col_boundary :
  assert property (colreq_valid |-> (rows_out == '0) && !rowjob_valid);
  a_row_boundary :
  assert property (rowjob_valid |-> (cols_out == '0) && !colreq_valid);

  // side inputs of the row unit static while row jobs are in flight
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

  // every result answers a job
  a_verdict_job :
  assert property (verdict_valid |-> (cols_out != '0));
  a_rowres_job :
  assert property (rowres_valid |-> (rows_out != '0));

  // Order queue: never past its 16 entries, no push when full, and no block offered a slot
  // while the queue or the spill record leaves it no room.
  a_queue_bound :
  assert property (queue_level <= 5'd16);
  a_queue_no_push_full :
  assert property ((queue_level == 5'd16) && !queue_pop |-> !queue_push);
  a_queue_free_room :
  assert property (free_ok |-> (queue_level < 5'd16) && !spill_valid);

  // staging windows stay shut with HOLD = 0, and a held block is never handed
  a_stage_off :
  assert property ((hold_cycles == '0) |-> !(stage_open[0] || stage_open[1] || stage_open[2] ||
                                              stage_open[3] || stage_open[4] || stage_open[5]));
  a_desc_ended :
  assert property (desc_valid && !desc_is_drop |-> head_ended);
  a_held_not_handed :
  assert property (desc_valid && !desc_is_drop |-> !held_slot[desc_slot] && !redo_slot[desc_slot]);
  a_release_slot :
  assert property (release_valid |-> (release_slot < slot_t'(NUM_SLOTS)));

  // staged rows are given back before their slot is freed
  a_release_before_free :
  assert property (free_valid |-> !release_wait[free_slot]);

  // the half-iteration count never passes a fixed cap
  a_cap :
  assert property ($stable(cap) && ($past(h) <= cap) |-> (h <= cap));

  // Progress. A block in the decoder moves through steps (context, row-table load, each pass,
  // the judge), each within STEP_CYCLES. It ends within 4 * CAP + 3 steps, or within DEADLINE
  // plus 9 steps, because past the deadline at most the current pass, the judge, a forced pass
  // and one column pass follow. The block bound is checked only while CAP and DEADLINE keep
  // the values they had at the take, since a write in between moves the end legally.
  localparam int STEP_CYCLES = 16384;

  logic        block_open_q;
  logic        regs_kept_q;
  logic [31:0] block_cycles_q;
  logic [15:0] step_cycles_q;
  hcount_t     cap_q;
  logic [DEADLINE_W-1:0] deadline_q;
  logic        dec_step;
  logic [39:0] cap_limit;
  logic [39:0] deadline_limit;
  logic [39:0] block_limit;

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
