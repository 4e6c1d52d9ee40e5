// Slot life cycle and block order

module sam_seq_slots
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // ingest
    output logic                       free_ok,
    output slot_t                      free_slot,
    input  logic                       alloc,
    input  logic                       drop,
    input  blk_t                       drop_block,
    input  logic                       flush,
    input  logic                       close_valid,
    input  slot_t                      close_slot,
    input  blk_t                       close_block,
    input  row_map_t                   close_arrived,
    input  row_map_t                   close_exact,
    input  track_map_t                 close_mask,
    input  logic                       close_erase_off,
    // staging windows
    input  logic                       window            [NUM_SLOTS],
    input  logic                       eligible          [NUM_SLOTS],
    output logic                       held              [NUM_SLOTS],
    output logic                       filling           [NUM_SLOTS],
    output logic                       redo_done,
    output slot_t                      redo_slot,
    // syndrome pass
    output logic                       start_valid,
    output slot_t                      start_slot,
    output bank_t                      start_bank,
    output row_map_t                   start_missing,
    output logic                       start_redo,
    output row_map_t                   start_exact,
    input  logic                       start_ready,
    output logic                       start_accum,
    output slot_t                      pass_head,
    input  logic                       pass_hold,
    input  logic                       pass_accum,
    input  logic                       pass_done,
    input  bank_t                      pass_done_bank,
    input  logic                       pass_done_redo,
    input  row_map_t                   pass_done_replaced,
    input  row_map_t                   pass_done_taken,
    output logic                       bank_done         [NUM_BANKS],
    output logic                       start_combine,
    // retained read and combine
    input  logic                       keep_valid,
    input  slot_t                      keep_slot,
    input  logic                       keep_owned,
    input  logic                       keep_start,
    input  row_map_t                   keep_exact,
    input  logic       [NUM_SLOTS-1:0] await_decision,
    // buffer
    input  logic       [NUM_SLOTS-1:0] slot_idle,
    input  logic                       map_done,
    input  slot_t                      map_slot,
    input  row_map_t                   map_missing,
    input  track_map_t                 map_mask,
    input  logic                       map_erase_off,
    output logic                       plain_free,
    output logic                       combine_done,
    input  slot_t                      sel_slot,
    output row_map_t                   sel_missing,
    output logic                       sel_redo,
    // decoder
    output logic                       dec_avail,
    output slot_t                      dec_slot,
    output bank_t                      dec_bank,
    output logic                       dec_redo,
    input  logic                       dec_take,
    output logic                       take_older        [NUM_CTX],
    input  logic                       dec_end           [NUM_CTX],
    input  logic                       dec_finish,
    input  slot_t                      fin_slot,
    input  bank_t                      fin_bank,
    input  logic                       fin_failed,
    input  logic                       fin_early,
    // decode contexts
    input  logic                       ctx_busy          [NUM_CTX],
    input  slot_t                      ctx_slot          [NUM_CTX],
    output row_map_t                   ctx_missing       [NUM_CTX],
    output track_map_t                 ctx_mask          [NUM_CTX],
    output logic                       ctx_erase_off     [NUM_CTX],
    output blk_t                       ctx_block         [NUM_CTX],
    output row_map_t                   ctx_exact         [NUM_CTX],
    output logic                       ctx_redecoded     [NUM_CTX],
    output logic                       ctx_combined      [NUM_CTX],
    output logic                       preempt_req       [NUM_CTX],
    // drain
    output logic                       head_valid,
    output logic                       head_drop,
    output slot_t                      head_slot,
    output blk_t                       head_block,
    output blk_t                       head_count,
    output logic                       head_ended,
    input  logic                       hand,
    input  logic                       free_valid,
    input  slot_t                      free_slot_ret,
    // status
    output logic       [          2:0] free_slots,
    output logic                       idle
);

  localparam int QUEUE_DEPTH = 16;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  typedef logic [PTR_W:0] ptr_t;

  // slot state
  slot_state_e                 state_q         [  NUM_SLOTS];
  slot_state_e                 state_d         [  NUM_SLOTS];
  bank_t                       bank_q          [  NUM_SLOTS];
  ptr_t                        pos_q           [  NUM_SLOTS];
  logic                        redecoded       [  NUM_SLOTS];
  logic                        combined        [  NUM_SLOTS];
  logic                        free_ok_q;


  // order queue
  logic                        entry_drop_q    [QUEUE_DEPTH];
  slot_t                       entry_slot_q    [QUEUE_DEPTH];
  blk_t                        entry_block_q   [QUEUE_DEPTH];
  blk_t                        entry_count_q   [QUEUE_DEPTH];
  ptr_t                        head_q;
  ptr_t                        dec_ptr_q;
  ptr_t                        pass_ptr_q;
  ptr_t                        tail_q;
  logic                        drop_open_q;
  blk_t                        last_count_q;

  // drop record waiting for room in the queue
  logic                        spill_valid_q;
  logic                        spill_open_q;
  blk_t                        spill_block_q;
  blk_t                        spill_count_q;

  // syndrome pass request
  logic                        start_valid_q;
  slot_t                       start_slot_q;
  bank_t                       start_bank_q;
  logic                        start_redo_q;
  logic                        start_accum_q;
  logic                        repass_q;

  slot_t                       free_slot_q;
  logic                        any_hold;
  logic                        any_take;
  logic                        all_free;
  logic                        combine_match   [  NUM_SLOTS];
  logic        [          2:0] free_count;
  ptr_t                        last_ptr;
  ptr_t                        level;
  ptr_t                        level_left;
  logic                        full_after_push;
  logic                        full_after_hold;
  logic                        queue_full;
  logic        [    PTR_W-1:0] head_index;
  logic        [    PTR_W-1:0] dec_index;
  logic        [    PTR_W-1:0] pass_index;
  logic        [    PTR_W-1:0] tail_index;
  logic        [    PTR_W-1:0] last_index;
  logic                        merge_drop;
  logic                        merge_if_drop;
  logic                        spill_if_drop;
  logic                        new_if_drop;
  logic                        drop_merge;
  logic                        drop_new;
  logic                        drop_spill;
  logic                        spill_push;
  logic                        spill_hold;
  logic                        ok_if_alloc;
  logic                        ok_if_drop;
  logic                        ok_if_idle;
  logic                        push;
  blk_t                        spill_step;
  blk_t                        last_step;
  logic                        tail_drop;
  slot_t                       tail_slot;
  blk_t                        tail_block;
  blk_t                        tail_count;
  blk_t                        last_count_d;
  logic                        drop_open_d;
  logic                        pass_skip;
  logic                        pass_request;
  logic                        pass_closed;
  logic                        redo_any;
  slot_t                       redo_pick;
  logic                        redo_request;
  logic                        rewait_any;
  slot_t                       rewait_pick;
  logic                        dec_skip;
  logic                        order_avail;
  logic                        start_fire;
  logic                        bank_free;
  bank_t                       bank_pick;
  logic                        replaced_any;
  logic                        redo_match      [  NUM_SLOTS];
  logic                        redo_wait       [  NUM_SLOTS];
  logic                        redo_state      [  NUM_SLOTS];
  logic                        hold_fin;
  logic                        end_match       [  NUM_SLOTS];
  logic                        bank_release;

  assign head_index = head_q[PTR_W-1:0];
  assign dec_index = dec_ptr_q[PTR_W-1:0];
  assign pass_index = pass_ptr_q[PTR_W-1:0];
  assign tail_index = tail_q[PTR_W-1:0];
  assign last_index = last_ptr[PTR_W-1:0];

  assign replaced_any = (pass_done_replaced != '0);

  // A failed decode that did not end early is held when rows may be staged for it, unless it is
  // already a second decode.
  assign hold_fin = fin_failed && !fin_early;

  // match the re-pass that finished
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      redo_match[s] = pass_done && pass_done_redo && (state_q[s] == SLOT_REPASS) &&
          (bank_q[s] == pass_done_bank);
      combine_match[s] = redo_match[s] && combined[s];
      redo_wait[s] = (state_q[s] == SLOT_REDO) && !await_decision[s] && slot_idle[s];
    end
  end

  // Both contexts can end their decode in one cycle.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      end_match[s] = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (dec_end[c] && (ctx_slot[c] == slot_t'(s))) begin
          end_match[s] = 1'b1;
        end
      end
    end
  end

  // slot state transitions
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      state_d[s] = state_q[s];
      case (state_q[s])
        SLOT_FREE: if (alloc && (free_slot_q == slot_t'(s))) state_d[s] = SLOT_FILL;
        SLOT_FILL: if (close_valid && (close_slot == slot_t'(s))) state_d[s] = SLOT_CLOSED;
        SLOT_CLOSED: begin
          if (start_fire && !start_redo_q && (start_slot_q == slot_t'(s))) state_d[s] = SLOT_PASS;
        end
        SLOT_PASS: begin
          if (dec_take && !dec_redo && (dec_slot == slot_t'(s))) begin
            state_d[s] = SLOT_DECODE;
          end else if (pass_done && !pass_done_redo && (pass_done_bank == bank_q[s])) begin
            state_d[s] = SLOT_WAIT;
          end
        end
        SLOT_WAIT: if (dec_take && !dec_redo && (dec_slot == slot_t'(s))) state_d[s] = SLOT_DECODE;
        SLOT_DECODE: if (end_match[s]) state_d[s] = SLOT_ENDING;
        SLOT_ENDING: begin
          if (dec_finish && (fin_slot == slot_t'(s))) begin
            if (hold_fin && eligible[s] && !redecoded[s]) begin
              state_d[s] = window[s] ? SLOT_HELD : SLOT_REDO;
            end else begin
              state_d[s] = SLOT_END;
            end
          end
        end
        SLOT_HELD: if (!window[s]) state_d[s] = SLOT_REDO;
        SLOT_END: begin
          if (map_done && (map_slot == slot_t'(s))) begin
            state_d[s] = SLOT_REDO;
          end else if (hand && !head_drop && (head_slot == slot_t'(s))) begin
            state_d[s] = SLOT_HANDED;
          end
        end
        SLOT_REDO: begin
          if (start_fire && start_redo_q && (start_slot_q == slot_t'(s))) state_d[s] = SLOT_REPASS;
        end
        SLOT_REPASS: begin
          if (redo_match[s]) state_d[s] = (replaced_any || combined[s]) ? SLOT_REWAIT : SLOT_END;
        end
        SLOT_REWAIT: if (dec_take && dec_redo && (dec_slot == slot_t'(s))) state_d[s] = SLOT_DECODE;
        SLOT_HANDED: if (free_valid && (free_slot_ret == slot_t'(s))) state_d[s] = SLOT_FREE;
        default: state_d[s] = SLOT_FREE;
      endcase
    end
  end

  sam_seq_offer u_offer (
      .clk(clk),
      .rst_n(rst_n),
      .state(state_q),
      .alloc(alloc),
      .free_valid(free_valid),
      .free_slot_ret(free_slot_ret),
      .keep_valid(keep_valid),
      .keep_slot(keep_slot),
      .keep_owned(keep_owned),
      .keep_start(keep_start),
      .combine_done(combine_done),
      .free_slot(free_slot_q),
      .any_hold(any_hold),
      .any_take(any_take),
      .plain_free(plain_free),
      .free_count(free_count),
      .all_free(all_free)
  );

  // slots by state
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      held[s] = (state_q[s] == SLOT_HELD);
      redo_state[s] = (state_q[s] == SLOT_REDO) || (state_q[s] == SLOT_REPASS) ||
          (state_q[s] == SLOT_REWAIT);
      filling[s] = (state_q[s] == SLOT_FILL);
    end
  end

  sam_seq_entry u_entry (
      .state(state_q),
      .pos(pos_q),
      .head(head_q),
      .alloc(alloc),
      .free_count(free_count),
      .dec_slot(dec_slot),
      .ctx_busy(ctx_busy),
      .ctx_slot(ctx_slot),
      .take_older(take_older),
      .preempt_req(preempt_req)
  );

  // A drop record stays open for merging, and is not handed on, until a block opens with a
  // slot or a flush closes every open block.
  assign last_ptr = tail_q - ptr_t'(1);
  assign merge_drop = drop_open_q && (last_count_q != '1);
  assign level = tail_q - head_q;
  assign queue_full = (level == ptr_t'(QUEUE_DEPTH));

  // A drop that finds the queue full starts the spill record, which takes every later drop and
  // enters the queue at the first free entry.
  assign merge_if_drop = !spill_valid_q && merge_drop && !flush;
  assign spill_if_drop = !merge_if_drop && (spill_valid_q || queue_full);
  assign new_if_drop = !merge_if_drop && !spill_if_drop;
  assign drop_merge = drop && merge_if_drop;
  assign drop_spill = drop && spill_if_drop;
  assign drop_new = drop && new_if_drop;
  assign spill_push = spill_valid_q && !queue_full;
  assign spill_hold = spill_valid_q && !spill_push;
  assign push = alloc || drop_new || spill_push;
  // Judge the level for both outcomes of this cycle's push, so that the late push from ingest
  // only selects between two compares.
  assign level_left = level - ptr_t'(hand);
  assign full_after_push = level_left == ptr_t'(QUEUE_DEPTH - 1);
  assign full_after_hold = level_left == ptr_t'(QUEUE_DEPTH);

  // Offer a slot only while the queue and the spill record leave room for the block, judged for
  // each outcome of this cycle's request.
  assign ok_if_alloc = any_take && !full_after_push && !spill_hold;
  assign ok_if_drop = any_hold && !spill_if_drop && !spill_hold &&
      !((new_if_drop || spill_push) ? full_after_push : full_after_hold);
  assign ok_if_idle = any_hold && !spill_hold &&
      !(spill_push ? full_after_push : full_after_hold);

  // Prepare the tail record and the drop record's count for every outcome, because alloc and
  // drop arrive late from ingest and should only select among them. An opened block's entry
  // keeps only its slot, and a drop record only its block and count.
  assign spill_step = spill_count_q + blk_t'(spill_count_q != '1);
  assign last_step = last_count_q + blk_t'(1);
  assign tail_drop = !alloc;
  assign tail_slot = free_slot_q;
  assign tail_block = spill_push ? spill_block_q : drop_block;
  assign tail_count = !spill_push ? blk_t'(1) : (drop ? spill_step : spill_count_q);

  always_comb begin
    if (alloc) begin
      last_count_d = '0;
      drop_open_d  = 1'b0;
    end else if (drop) begin
      if (merge_if_drop) begin
        last_count_d = last_step;
      end else if (spill_push) begin
        last_count_d = spill_step;
      end else if (new_if_drop) begin
        last_count_d = blk_t'(1);
      end else begin
        last_count_d = last_count_q;
      end
      drop_open_d = new_if_drop || spill_push || (drop_open_q && !flush);
    end else begin
      last_count_d = spill_push ? spill_count_q : last_count_q;
      drop_open_d  = spill_push ? (spill_open_q && !flush) : (drop_open_q && !flush);
    end
  end

  // Release the bank of a finished block, or of a re-pass that replaced nothing.
  assign bank_release = pass_done && pass_done_redo && !replaced_any && !combine_done;

  sam_seq_banks u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .start_fire(start_fire),
      .start_bank(start_bank_q),
      .pass_done(pass_done),
      .pass_done_bank(pass_done_bank),
      .dec_finish(dec_finish),
      .fin_bank(fin_bank),
      .repass_release(bank_release),
      .repass_bank(pass_done_bank),
      .bank_free(bank_free),
      .bank_pick(bank_pick),
      .bank_done(bank_done)
  );

  // held blocks that wait for a re-pass or a re-decode, lowest slot first
  always_comb begin
    redo_any = 1'b0;
    redo_pick = '0;
    rewait_any = 1'b0;
    rewait_pick = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (redo_wait[s]) begin
        redo_any  = 1'b1;
        redo_pick = slot_t'(s);
      end
      if (state_q[s] == SLOT_REWAIT) begin
        rewait_any  = 1'b1;
        rewait_pick = slot_t'(s);
      end
    end
  end

  // A waiting re-pass starts before the in-order pass, as the older block. While a re-pass runs,
  // no other re-pass is requested, so that the next first pass can be offered to the pass unit,
  // which takes it in a yield of the re-pass.
  assign redo_request = redo_any && !repass_q && !start_valid_q && bank_free;
  assign pass_skip = (pass_ptr_q != tail_q) && entry_drop_q[pass_index];
  assign pass_request = (pass_ptr_q != tail_q) && !entry_drop_q[pass_index] && pass_closed &&
      !pass_hold && !start_valid_q && bank_free && !(redo_any && !repass_q);
  assign pass_head = entry_slot_q[pass_index];
  assign start_fire = start_valid_q && start_ready;

  // A re-decode goes ahead of the in-order decoder pointer.
  assign dec_skip = (dec_ptr_q != pass_ptr_q) && entry_drop_q[dec_index];
  assign order_avail = (dec_ptr_q != pass_ptr_q) && !entry_drop_q[dec_index];
  assign dec_avail = rewait_any || order_avail;
  assign dec_redo = rewait_any;
  assign dec_slot = rewait_any ? rewait_pick : entry_slot_q[dec_index];

  // drain head
  assign head_valid = (head_q != dec_ptr_q) && !(drop_open_q && (head_q == last_ptr));
  assign head_drop = entry_drop_q[head_index];
  assign head_slot = entry_slot_q[head_index];
  assign head_block = entry_block_q[head_index];
  assign head_count = entry_count_q[head_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        state_q[s] <= SLOT_FREE;
        bank_q[s] <= '0;
        pos_q[s] <= '0;
      end
      free_ok_q <= 1'b1;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        entry_drop_q[e]  <= 1'b0;
        entry_slot_q[e]  <= '0;
        entry_block_q[e] <= '0;
        entry_count_q[e] <= '0;
      end
      head_q <= '0;
      dec_ptr_q <= '0;
      pass_ptr_q <= '0;
      tail_q <= '0;
      drop_open_q <= 1'b0;
      last_count_q <= '0;
      spill_valid_q <= 1'b0;
      spill_open_q <= 1'b0;
      spill_block_q <= '0;
      spill_count_q <= '0;
      start_valid_q <= 1'b0;
      start_slot_q <= '0;
      start_bank_q <= '0;
      start_redo_q <= 1'b0;
      start_accum_q <= 1'b0;
      repass_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        state_q[s] <= state_d[s];
      end

      // no free slot for ingest while the queue has no room for the block
      free_ok_q <= alloc ? ok_if_alloc : (drop ? ok_if_drop : ok_if_idle);

      // Write the tail entry in every cycle with room, and let a push only move the tail. The
      // entry lies outside the queue until then, so no reader sees the records of other cycles.
      if (!queue_full) begin
        entry_drop_q[tail_index]  <= tail_drop;
        entry_slot_q[tail_index]  <= tail_slot;
        entry_block_q[tail_index] <= tail_block;
        entry_count_q[tail_index] <= tail_count;
      end
      if (drop_merge && !alloc) begin
        entry_count_q[last_index] <= last_step;
      end
      if (alloc) begin
        pos_q[free_slot_q] <= tail_q;
      end
      if (push) begin
        tail_q <= tail_q + ptr_t'(1);
      end
      last_count_q <= last_count_d;
      drop_open_q  <= drop_open_d;

      // The spill record saturates at 65,535 blocks. A flush completes it and a later drop
      // opens it again.
      if (spill_push) begin
        spill_valid_q <= 1'b0;
        spill_open_q  <= 1'b0;
      end else if (drop_spill && !spill_valid_q) begin
        spill_valid_q <= 1'b1;
        spill_open_q  <= 1'b1;
        spill_block_q <= drop_block;
      end else if (drop_spill) begin
        spill_open_q <= 1'b1;
      end else if (flush) begin
        spill_open_q <= 1'b0;
      end

      // Write the spill count under one enable, with its value ready before the late drop.
      if (drop_spill && !spill_push) begin
        spill_count_q <= spill_valid_q ? spill_step : blk_t'(1);
      end

      // start re-passes first, then syndrome passes in order
      if (pass_skip) begin
        pass_ptr_q <= pass_ptr_q + ptr_t'(1);
      end
      if (redo_request) begin
        start_valid_q <= 1'b1;
        start_slot_q  <= redo_pick;
        start_bank_q  <= bank_pick;
        start_redo_q  <= 1'b1;
        start_accum_q <= 1'b0;
      end else if (pass_request && !pass_skip) begin
        start_valid_q <= 1'b1;
        start_slot_q  <= entry_slot_q[pass_index];
        start_bank_q  <= bank_pick;
        start_redo_q  <= 1'b0;
        start_accum_q <= pass_accum;
      end else if (start_fire) begin
        start_valid_q <= 1'b0;
        if (!start_redo_q) begin
          pass_ptr_q <= pass_ptr_q + ptr_t'(1);
        end
        bank_q[start_slot_q] <= start_bank_q;
      end

      if (start_fire && start_redo_q) begin
        repass_q <= 1'b1;
      end else if (pass_done && pass_done_redo) begin
        repass_q <= 1'b0;
      end

      // hand blocks to the decoder in order
      if (dec_skip || (dec_take && !dec_redo)) begin
        dec_ptr_q <= dec_ptr_q + ptr_t'(1);
      end

      // hand entries to the drain in order
      if (hand) begin
        head_q <= head_q + ptr_t'(1);
      end
    end
  end

  assign free_ok = free_ok_q;
  assign free_slot = free_slot_q;

  assign start_valid = start_valid_q;
  assign start_slot = start_slot_q;
  assign start_bank = start_bank_q;
  assign start_redo = start_redo_q;
  assign start_accum = start_accum_q;

  assign redo_done = pass_done && pass_done_redo;

  sam_seq_record u_record (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .alloc_slot(free_slot_q),
      .close_valid(close_valid),
      .close_slot(close_slot),
      .close_block(close_block),
      .close_arrived(close_arrived),
      .close_exact(close_exact),
      .close_mask(close_mask),
      .close_erase_off(close_erase_off),
      .redo_match(redo_match),
      .combine_match(combine_match),
      .pass_done_replaced(pass_done_replaced),
      .pass_done_taken(pass_done_taken),
      .keep_exact(keep_exact),
      .map_done(map_done),
      .map_slot(map_slot),
      .map_missing(map_missing),
      .map_mask(map_mask),
      .map_erase_off(map_erase_off),
      .redecoded(redecoded),
      .combined(combined),
      .start_slot(start_slot_q),
      .start_redo(start_redo_q),
      .start_missing(start_missing),
      .start_exact(start_exact),
      .start_combine(start_combine),
      .ctx_slot(ctx_slot),
      .ctx_missing(ctx_missing),
      .ctx_mask(ctx_mask),
      .ctx_erase_off(ctx_erase_off),
      .ctx_block(ctx_block),
      .ctx_exact(ctx_exact),
      .ctx_redecoded(ctx_redecoded),
      .ctx_combined(ctx_combined),
      .sel_slot(sel_slot),
      .sel_missing(sel_missing)
  );

  // Select slot states with a compare per slot, because a slot number can name an entry past
  // the sixth.
  always_comb begin
    pass_closed = 1'b0;
    dec_bank = '0;
    head_ended = 1'b0;
    redo_slot = '0;
    combine_done = 1'b0;
    sel_redo = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (entry_slot_q[pass_index] == slot_t'(s)) begin
        pass_closed = (state_q[s] == SLOT_CLOSED);
      end
      if (dec_slot == slot_t'(s)) begin
        dec_bank = bank_q[s];
      end
      // A combined re-read keeps its decision flag up to the cycle after the map, so that its
      // re-pass sees the combine. Keep it off the head then, or the store loads it again.
      if (head_slot == slot_t'(s)) begin
        head_ended = ((state_q[s] == SLOT_END) ||
            ((state_q[s] == SLOT_REDO) && await_decision[s])) &&
            !(map_done && (map_slot == slot_t'(s))) && slot_idle[s];
      end
      if (redo_match[s]) begin
        redo_slot = slot_t'(s);
      end
      if (combine_match[s]) begin
        combine_done = 1'b1;
      end
      if (sel_slot == slot_t'(s)) begin
        sel_redo = (state_q[s] == SLOT_REDO);
      end
    end
  end

  assign free_slots = free_count;
  // A drop record holds no slot, so idle also waits for the order queue to empty. Otherwise a
  // mode change could strand the record behind the descriptor mux.
  assign idle = all_free && (head_q == tail_q) && !spill_valid_q;

endmodule
