// Slot ownership and block order proof harness

module sam_seq_slots_formal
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
    input logic       finish_try,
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
  logic             dec_end;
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

  // One block in the decoder at a time
  logic  [1:0] decoder;
  slot_t       taken_slot;
  bank_t       taken_bank;

  assign dec_take = rst_n && take_try && decoder == 2'd0 && dec_avail;
  assign dec_end = rst_n && end_try && decoder == 2'd1 && bank_done[taken_bank];
  assign dec_finish = rst_n && finish_try && decoder == 2'd2;
  assign ctx_slot = taken_slot;
  assign ctx_bank = taken_bank;

  // The decoder model is context 0, and context 1 stays free.
  assign ctx_end[0] = dec_end;
  assign ctx_end[1] = 1'b0;
  assign ctx_busy[0] = decoder != 2'd0;
  assign ctx_busy[1] = 1'b0;
  assign ctx_slots[0] = taken_slot;
  assign ctx_slots[1] = '0;

  // The drain takes the head once its block has ended, and later frees a handed slot
  assign hand = rst_n && hand_try && head_valid && (head_drop || head_ended);
  assign free_valid = rst_n && free_try && u_slots.state_q[free_slot_ret] == SLOT_HANDED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_running <= 1'b0;
      pass_redo <= 1'b0;
      pass_bank <= '0;
      decoder <= 2'd0;
      taken_slot <= '0;
      taken_bank <= '0;
    end else begin
      if (start_valid && start_ready) begin
        pass_running <= 1'b1;
        pass_redo <= start_redo;
        pass_bank <= start_bank;
      end else if (pass_done) begin
        pass_running <= 1'b0;
      end
      if (dec_take) begin
        decoder <= 2'd1;
        taken_slot <= dec_slot;
        taken_bank <= dec_bank;
      end else if (dec_end) begin
        decoder <= 2'd2;
      end else if (dec_finish) begin
        decoder <= 2'd0;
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

  // Live entries lie between the head and the tail
  logic [  PTR_W:0] used;
  logic [  PTR_W:0] to_dec;
  logic [  PTR_W:0] to_pass;
  logic [      3:0] owners  [NUM_SLOTS];
  logic [PTR_W-1:0] offset;

  assign used = u_slots.tail_q - u_slots.head_q;
  assign to_dec = u_slots.dec_ptr_q - u_slots.head_q;
  assign to_pass = u_slots.pass_ptr_q - u_slots.head_q;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      owners[s] = '0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        offset = PTR_W'(e) - u_slots.head_q[PTR_W-1:0];
        if ({1'b0, offset} < used && !u_slots.entry_drop_q[e] &&
            u_slots.entry_slot_q[e] == slot_t'(s)) begin
          owners[s] = owners[s] + 4'd1;
        end
      end
    end
  end

  // Every dropped block is counted once: handed on, in a queued drop record, or in the spill.
  // Counts are compared modulo 32, which the depth of the proof cannot wrap.
  typedef logic [4:0] tally_t;
  tally_t dropped;
  tally_t reported;
  tally_t queued;
  logic [PTR_W-1:0] drop_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped  <= '0;
      reported <= '0;
    end else begin
      dropped <= dropped + tally_t'(drop);
      if (hand && head_drop) begin
        reported <= reported + tally_t'(head_count);
      end
    end
  end

  always_comb begin
    queued = u_slots.spill_valid_q ? tally_t'(u_slots.spill_count_q) : '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      drop_offset = PTR_W'(e) - u_slots.head_q[PTR_W-1:0];
      if ({1'b0, drop_offset} < used && u_slots.entry_drop_q[e]) begin
        queued = queued + tally_t'(u_slots.entry_count_q[e]);
      end
    end
  end

  // Pointers keep their order, and a slot belongs to exactly one queued block until it is handed
  always_comb begin
    if (cycle != 2'd0) begin
      assert (used <= (PTR_W + 1)'(QUEUE_DEPTH));
      assert (dropped == reported + queued);
      assert (!free_ok || (used < (PTR_W + 1)'(QUEUE_DEPTH) && !u_slots.spill_valid_q));
      assert (to_dec <= to_pass && to_pass <= used);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_slots.state_q[s] == SLOT_FREE || u_slots.state_q[s] == SLOT_HANDED) begin
          assert (owners[s] == 4'd0);
        end else begin
          assert (owners[s] == 4'd1);
        end
      end
    end
  end

endmodule
