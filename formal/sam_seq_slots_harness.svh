// Slot module and its common free partners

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
  logic             start_combine;
  logic             pass_done;
  bank_t            pass_done_bank;
  logic             pass_done_redo;
  row_map_t         pass_done_replaced;
  row_map_t         pass_done_taken;
  logic             bank_done      [NUM_BANKS];
  logic             dec_avail;
  slot_t            dec_slot;
  bank_t            dec_bank;
  logic             dec_redo;
  logic             dec_take;
  logic             take_older     [NUM_CTX];
  logic             ctx_end        [NUM_CTX];
  logic             ctx_busy       [NUM_CTX];
  slot_t            ctx_slots      [NUM_CTX];
  logic             dec_finish;
  slot_t            ctx_slot;
  bank_t            ctx_bank;
  row_map_t         ctx_missing    [NUM_CTX];
  track_map_t       ctx_mask       [NUM_CTX];
  logic             ctx_erase_off  [NUM_CTX];
  blk_t             ctx_block      [NUM_CTX];
  row_map_t         ctx_exact      [NUM_CTX];
  logic             ctx_redecoded  [NUM_CTX];
  logic             ctx_combined   [NUM_CTX];
  logic             preempt_req    [NUM_CTX];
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
  logic             plain_free;
  logic             combine_done;
  row_map_t         out_missing;
  logic             out_redo;

  // No retained read, no combine and no descriptor in the store. A harness that runs the
  // retained-read module defines SAM_SEQ_HARNESS_RETAIN and drives these itself.
`ifndef SAM_SEQ_HARNESS_RETAIN
  logic                 keep_valid;
  slot_t                keep_slot;
  logic                 keep_owned;
  logic                 keep_start;
  row_map_t             keep_exact;
  logic [NUM_SLOTS-1:0] await_decision;
  logic                 map_done;
  slot_t                map_slot;
  row_map_t             map_missing;
  track_map_t           map_mask;
  logic                 map_erase_off;
  slot_t                out_slot;

  assign keep_valid = 1'b0;
  assign keep_slot = '0;
  assign keep_owned = 1'b0;
  assign keep_start = 1'b0;
  assign keep_exact = '0;
  assign await_decision = '0;
  assign map_done = 1'b0;
  assign map_slot = '0;
  assign map_missing = '0;
  assign map_mask = '0;
  assign map_erase_off = 1'b0;
  assign out_slot = '0;
  assign pass_done_taken = '0;
`endif

  sam_seq_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .free_ok(free_ok),
      .free_slot(free_slot),
      .alloc(alloc),
      .drop(drop),
      .drop_block(open_block),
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
      .pass_done_taken(pass_done_taken),
      .bank_done(bank_done),
      .start_combine(start_combine),
      .keep_valid(keep_valid),
      .keep_slot(keep_slot),
      .keep_owned(keep_owned),
      .keep_start(keep_start),
      .keep_exact(keep_exact),
      .await_decision(await_decision),
      .slot_idle(slot_idle_in),
      .map_done(map_done),
      .map_slot(map_slot),
      .map_missing(map_missing),
      .map_mask(map_mask),
      .map_erase_off(map_erase_off),
      .plain_free(plain_free),
      .combine_done(combine_done),
      .sel_slot(out_slot),
      .sel_missing(out_missing),
      .sel_redo(out_redo),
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

  // Ingest closes only filling slots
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
  logic  pass_combine;
  bank_t pass_bank;

  assign start_ready = rst_n && start_try && !pass_running;
  assign pass_done = rst_n && done_try && pass_running;
  assign pass_done_bank = pass_bank;
  assign pass_done_redo = pass_done && pass_redo;
  assign pass_done_replaced = row_map_t'(pass_done_redo && replaced_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_running <= 1'b0;
      pass_redo <= 1'b0;
      pass_combine <= 1'b0;
      pass_bank <= '0;
    end else if (start_valid && start_ready) begin
      pass_running <= 1'b1;
      pass_redo <= start_redo;
      pass_combine <= start_combine;
      pass_bank <= start_bank;
    end else if (pass_done) begin
      pass_running <= 1'b0;
    end
  end

  // The drain frees a handed slot in any later cycle
  assign free_valid = rst_n && free_try && u_slots.state_q[free_slot_ret] == SLOT_HANDED;

  // reset first, then no reset
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (close_slot < slot_t'(NUM_SLOTS));
    assume (free_slot_ret < slot_t'(NUM_SLOTS));
  end
