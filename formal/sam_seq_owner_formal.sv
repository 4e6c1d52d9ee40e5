// Bank and slot ownership with two decode contexts, proof harness

module sam_seq_owner_formal
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       alloc_try,
    input logic       drop_try,
    input blk_t       drop_block,
    input logic       flush,
    input logic       close_try,
    input slot_t      close_slot,
    input blk_t       close_block,
    input row_map_t   close_arrived,
    input row_map_t   close_exact,
    input track_map_t close_mask,
    input logic       close_erase_off,
    input logic       start_try,
    input logic       done_try,
    input logic       take_try,
    input logic       end_try,
    input logic       end_try1,
    input logic       finish_try,
    input logic       finish_pick,
    input logic       take_second,
    input logic       hand_try,
    input logic       free_try,
    input slot_t      free_slot_ret,
    input logic [5:0] window_in,
    input logic [5:0] eligible_in,
    input logic [5:0] slot_idle_in,
    input logic       fin_failed,
    input logic       fin_early,
    input logic       replaced_in
);

  localparam int QUEUE_DEPTH = 16;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  logic             free_ok;
  slot_t            free_slot;
  logic             alloc;
  logic             drop;
  logic             close_valid;
  logic             window         [NUM_SLOTS];
  logic             eligible       [NUM_SLOTS];
  logic             held           [NUM_SLOTS];
  logic             filling        [NUM_SLOTS];
  logic             redo_done;
  slot_t            redo_slot;
  logic             start_valid;
  slot_t            start_slot;
  bank_t            start_bank;
  row_map_t         start_missing;
  logic             start_redo;
  row_map_t         start_exact;
  logic             start_ready;
  logic             pass_done;
  bank_t            pass_done_bank;
  logic             pass_done_redo;
  row_map_t         pass_done_replaced;
  logic             bank_done      [NUM_BANKS];
  logic             dec_avail;
  slot_t            dec_slot;
  bank_t            dec_bank;
  logic             dec_redo;
  logic             dec_take;
  logic             ctx_end        [NUM_CTX];
  logic             ctx_busy       [NUM_CTX];
  slot_t            ctx_slots      [NUM_CTX];
  logic             take_older     [NUM_CTX];
  logic             dec_finish;
  slot_t            ctx_slot;
  bank_t            ctx_bank;
  row_map_t         ctx_missing [NUM_CTX];
  track_map_t       ctx_mask [NUM_CTX];
  logic             ctx_erase_off [NUM_CTX];
  blk_t             ctx_block [NUM_CTX];
  row_map_t         ctx_exact [NUM_CTX];
  logic             ctx_redecoded [NUM_CTX];
  logic             preempt_req [NUM_CTX];
  logic             head_valid;
  logic             head_drop;
  slot_t            head_slot;
  blk_t             head_block;
  blk_t             head_count;
  logic             head_ended;
  logic             hand;
  logic             free_valid;
  logic       [2:0] free_slots;
  logic             idle;
  logic             start_combine;
  logic             plain_free;
  logic             combine_done;
  row_map_t         sel_missing;
  logic             sel_redo;
  logic             ctx_combined [NUM_CTX];

  sam_seq_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .free_ok(free_ok),
      .free_slot(free_slot),
      .alloc(alloc),
      .drop(drop),
      .drop_block(drop_block),
      .flush(flush),
      .close_valid(close_valid),
      .close_slot(close_slot),
      .close_block(close_block),
      .close_arrived(close_arrived),
      .close_exact(close_exact),
      .close_mask(close_mask),
      .close_erase_off(close_erase_off),
      .window(window),
      .eligible(eligible),
      .held(held),
      .filling(filling),
      .redo_done(redo_done),
      .redo_slot(redo_slot),
      .start_valid(start_valid),
      .start_slot(start_slot),
      .start_bank(start_bank),
      .start_missing(start_missing),
      .start_redo(start_redo),
      .start_exact(start_exact),
      .start_ready(start_ready),
      .pass_done(pass_done),
      .pass_done_bank(pass_done_bank),
      .pass_done_redo(pass_done_redo),
      .pass_done_replaced(pass_done_replaced),
      .pass_done_taken('0),
      .bank_done(bank_done),
      .start_combine(start_combine),
      .keep_valid(1'b0),
      .keep_slot('0),
      .keep_owned(1'b0),
      .keep_start(1'b0),
      .keep_exact('0),
      .await_decision('0),
      .slot_idle(slot_idle_in),
      .map_done(1'b0),
      .map_slot('0),
      .map_missing('0),
      .map_mask('0),
      .map_erase_off(1'b0),
      .plain_free(plain_free),
      .combine_done(combine_done),
      .sel_slot('0),
      .sel_missing(sel_missing),
      .sel_redo(sel_redo),
      .dec_avail(dec_avail),
      .dec_slot(dec_slot),
      .dec_bank(dec_bank),
      .dec_redo(dec_redo),
      .dec_take(dec_take),
      .take_older(take_older),
      .dec_end(ctx_end),
      .dec_finish(dec_finish),
      .fin_slot(ctx_slot),
      .fin_bank(ctx_bank),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_busy(ctx_busy),
      .ctx_slot(ctx_slots),
      .ctx_missing(ctx_missing),
      .ctx_mask(ctx_mask),
      .ctx_erase_off(ctx_erase_off),
      .ctx_block(ctx_block),
      .ctx_exact(ctx_exact),
      .ctx_redecoded(ctx_redecoded),
      .ctx_combined(ctx_combined),
      .preempt_req(preempt_req),
      .head_valid(head_valid),
      .head_drop(head_drop),
      .head_slot(head_slot),
      .head_block(head_block),
      .head_count(head_count),
      .head_ended(head_ended),
      .hand(hand),
      .free_valid(free_valid),
      .free_slot_ret(free_slot_ret),
      .free_slots(free_slots),
      .idle(idle)
  );

  logic [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
  end

  // Ingest opens a block in a free slot or drops it, and closes only filling slots
  assign alloc = rst_n && alloc_try && free_ok;
  assign drop = rst_n && drop_try && !alloc_try && !free_ok;
  assign close_valid = rst_n && close_try && u_slots.state_q[close_slot] == SLOT_FILL;

  // staging windows as the hold unit would give them
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      window[s]   = window_in[s];
      eligible[s] = eligible_in[s];
    end
  end

  // One syndrome pass at a time, a re-pass answering with its replaced rows
  logic  pass_running;
  logic  pass_redo;
  bank_t pass_bank;

  assign start_ready = rst_n && start_try && !pass_running;
  assign pass_done = rst_n && done_try && pass_running;
  assign pass_done_bank = pass_bank;
  assign pass_done_redo = pass_done && pass_redo;
  assign pass_done_replaced = row_map_t'(pass_done_redo && replaced_in);

  // Two decode contexts, each taking an offered block while free, ending once its bank is
  // done and finishing in its own cycle. Both may end in one cycle, and either may take.
  logic  [1:0] decoder    [NUM_CTX];
  slot_t       taken_slot [NUM_CTX];
  bank_t       taken_bank [NUM_CTX];
  ctx_t        take_ctx;
  ctx_t        fin_ctx;
  logic        end_want   [NUM_CTX];

  assign end_want[0] = end_try;
  assign end_want[1] = end_try1;
  assign take_ctx = (decoder[0] != 2'd0) ? ctx_t'(1) :
      ((decoder[1] != 2'd0) ? ctx_t'(0) : ctx_t'(take_second));
  assign dec_take = rst_n && take_try && dec_avail &&
      ((decoder[0] == 2'd0) || (decoder[1] == 2'd0));
  assign fin_ctx = ctx_t'(finish_pick);
  assign dec_finish = rst_n && finish_try && decoder[fin_ctx] == 2'd2;
  assign ctx_slot = taken_slot[fin_ctx];
  assign ctx_bank = taken_bank[fin_ctx];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_end[c] = rst_n && end_want[c] && decoder[c] == 2'd1 && bank_done[taken_bank[c]];
      ctx_busy[c] = decoder[c] != 2'd0;
      ctx_slots[c] = taken_slot[c];
    end
  end

  // The drain takes the head once its block has ended, and later frees a handed slot
  assign hand = rst_n && hand_try && head_valid && (head_drop || head_ended);
  assign free_valid = rst_n && free_try && u_slots.state_q[free_slot_ret] == SLOT_HANDED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_running <= 1'b0;
      pass_redo <= 1'b0;
      pass_bank <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        decoder[c] <= 2'd0;
        taken_slot[c] <= '0;
        taken_bank[c] <= '0;
      end
    end else begin
      if (start_valid && start_ready) begin
        pass_running <= 1'b1;
        pass_redo <= start_redo;
        pass_bank <= start_bank;
      end else if (pass_done) begin
        pass_running <= 1'b0;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (dec_take && (take_ctx == ctx_t'(c))) begin
          decoder[c] <= 2'd1;
          taken_slot[c] <= dec_slot;
          taken_bank[c] <= dec_bank;
        end else if (ctx_end[c]) begin
          decoder[c] <= 2'd2;
        end else if (dec_finish && (fin_ctx == ctx_t'(c))) begin
          decoder[c] <= 2'd0;
        end
      end
    end
  end

  // Reset first, then no reset
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (close_slot < slot_t'(NUM_SLOTS));
    assume (free_slot_ret < slot_t'(NUM_SLOTS));
  end

  // The ownership properties of the sequencer's context checker, with no jobs or loads
  hcount_t no_h [NUM_CTX];

  assign no_h[0] = '0;
  assign no_h[1] = '0;

  sam_seq_ctx_checker #(
      .IMMEDIATE(1'b1)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_active(ctx_busy),
      .ctx_slot(ctx_slots),
      .ctx_bank(taken_bank),
      .ctx_h(no_h),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_slot(start_slot),
      .start_bank(start_bank),
      .pass_done(pass_done),
      .pass_done_bank(pass_done_bank),
      .colreq_valid(1'b0),
      .colreq_ready(1'b0),
      .colreq_slot('0),
      .colreq_ctx('0),
      .rowjob_valid(1'b0),
      .rowjob_ready(1'b0),
      .rowjob_slot('0),
      .rowjob_ctx('0),
      .verdict_valid(1'b0),
      .verdict_slot('0),
      .verdict_ctx('0),
      .rowres_valid(1'b0),
      .rowres_slot('0),
      .rowres_ctx('0),
      .load_start(1'b0),
      .load_ctx('0),
      .load_slot('0),
      .load_done(1'b0)
  );

  // A block offered to the contexts is in neither of them.
  always_comb begin
    if (cycle != 2'd0) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        assert (!(dec_avail && ctx_busy[c] && (dec_slot == ctx_slots[c])));
      end
    end
  end

  // reach both contexts busy beside a pass, and two ends in one cycle
  always_comb begin
    if (cycle != 2'd0) begin
      cover (ctx_busy[0] && ctx_busy[1] && pass_running);
      cover (ctx_end[0] && ctx_end[1]);
    end
  end

endmodule
