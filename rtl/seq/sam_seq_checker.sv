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
    input logic [NUM_SLOTS-1:0] closing,
    input logic              filling_slot    [NUM_SLOTS],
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
    // jobs at the engine inputs
    input logic              colreq_valid,
    input logic              colreq_ready,
    input col_t              colreq_col,
    input ctx_t              colreq_ctx,
    input logic              rowjob_valid,
    input logic              rowjob_ready,
    input row_t              rowjob_row,
    input row_mode_e         rowjob_mode,
    input ctx_t              rowjob_ctx,
    // drain
    input logic              desc_valid,
    input logic              desc_ready,
    input logic              desc_is_drop,
    input slot_t             desc_slot,
    input desc_t             desc_desc,
    input logic        [4:0] queue_level,
    input logic              queue_push,
    input logic              queue_pop,
    input logic              spill_valid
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
  assert property (colreq_valid && !colreq_ready |=> colreq_valid && $stable(colreq_col) && $stable(
      colreq_ctx
  ));
  a_rowjob_hold :
  assert property (rowjob_valid && !rowjob_ready |=> rowjob_valid && $stable(
      rowjob_row
  ) && $stable(
      rowjob_mode
  ) && $stable(
      rowjob_ctx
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

  // ingest names only slots whose block is still filling as closing
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_closing
    a_closing_filling :
    assert property (closing[s] |-> filling_slot[s]);
  end

  // staged rows are given back before their slot is freed
  a_release_before_free :
  assert property (free_valid |-> !release_wait[free_slot]);

endmodule
