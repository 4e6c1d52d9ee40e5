// Retained read and its release

module sam_seq_retain
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // configuration
    input  logic                         retain_enable,
    input  logic                         retain_arm,
    input  logic                         retain_release,
    input  logic                         flush,
    input  logic                         mode_pending,
    // ingest
    input  logic                         alloc,
    input  blk_t                         alloc_block,
    input  logic                         drop,
    input  blk_t                         drop_block,
    input  logic                         open_jump,
    input  slot_t                        free_slot,
    // descriptor at the drain hand-off
    input  logic                         out_valid,
    input  logic                         out_drop,
    input  slot_t                        out_slot,
    input  desc_t                        out_desc,
    input  logic                         hand,
    input  row_map_t                     out_missing,
    input  logic                         out_redo,
    // decode end
    input  logic                         dec_finish,
    input  slot_t                        ctx_slot,
    input  logic                         fin_failed,
    input  logic                         fin_early,
    input  logic                         ctx_redecoded,
    // slots
    input  logic                         plain_free,
    input  logic                         combine_done,
    input  row_map_t                     done_taken,
    output logic                         keep_valid,
    output slot_t                        keep_slot,
    output logic                         keep_owned,
    output logic                         keep_start,
    output logic         [NUM_SLOTS-1:0] await_decision,
    output logic                         discard,
    output logic                         map_done,
    output slot_t                        map_slot,
    // source map of a combine
    output row_map_t                     keep_arrived,
    output row_map_t                     keep_exact,
    output row_map_t                     keep_zero,
    output track_map_t                   keep_mask,
    output logic                         keep_decoded,
    // descriptor fields
    output logic                         retain_take,
    output taken_count_t                 taken_count,
    // status
    output logic                         armed,
    output blk_t                         keep_block,
    output logic                         released
);

  localparam int GROUPS = 16;
  localparam int GROUP_BITS = 16;
  localparam int PART_W = 5;

  // retained block
  logic                         valid_q;
  logic                         armed_q;
  logic                         owned_q;
  logic                         seen_q;
  logic                         flushed_q;
  slot_t                        slot_q;
  blk_t                         block_q;
  row_map_t                     arrived_q;
  row_map_t                     exact_q;
  row_map_t                     zero_q;
  track_map_t                   mask_q;
  logic                         decoded_q;

  // re-reads and their decisions
  logic         [NUM_SLOTS-1:0] reread_q;
  logic         [NUM_SLOTS-1:0] await_q;
  logic                         map_q;
  slot_t                        map_slot_q;

  // taken row count, two stages
  logic                         count_valid_q;
  logic         [   PART_W-1:0] part_q        [GROUPS];
  taken_count_t                 taken_q;

  logic                         clean_q;

  logic                         opened;
  blk_t                         open_block;
  blk_t                         ahead_alloc;
  blk_t                         ahead_drop;
  logic                         above_alloc;
  logic                         above_drop;
  logic                         open_alloc;
  logic                         open_drop;
  logic                         cause_take;
  logic                         cause_clean;
  logic                         cause_open;
  logic                         release_now;
  logic                         kept_after;
  logic                         decide;
  logic                         combine;
  logic                         reread_alloc;
  logic                         ctx_reread;
  logic                         out_await;
  logic                         out_reread;
  taken_count_t                 part_sum;

  // Select per-slot flags with a compare per slot, because a slot number can name a seventh.
  always_comb begin
    ctx_reread = 1'b0;
    out_await  = 1'b0;
    out_reread = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (ctx_slot == slot_t'(s)) begin
        ctx_reread = reread_q[s];
      end
      if (out_slot == slot_t'(s)) begin
        out_await  = await_q[s];
        out_reread = reread_q[s];
      end
    end
  end

  // Classify both opening blocks against the retained number before the late alloc and drop
  // pick one, because RETAINED goes from here into the write data of the drain's queue RAM.
  assign opened = alloc || drop;
  assign open_block = alloc ? alloc_block : drop_block;
  assign ahead_alloc = alloc_block - block_q;
  assign ahead_drop = drop_block - block_q;
  assign above_alloc = (ahead_alloc != '0) && !ahead_alloc[15];
  assign above_drop = (ahead_drop != '0) && !ahead_drop[15];
  assign open_alloc = armed_q ? (above_alloc && !seen_q) : flushed_q;
  assign open_drop = armed_q ? (above_drop && !seen_q) : flushed_q;

  // Take the clean outcome from the cycle before the decode end. The decoder holds its
  // result still while it writes the descriptor, so the value is the same and the wide
  // syndrome reductions stay off the path.
  assign cause_take = alloc && (free_slot == slot_q);
  assign cause_clean = dec_finish && ctx_reread && clean_q;
  assign cause_open = (alloc && open_alloc) || (drop && open_drop) ||
      (opened && open_jump && !armed_q);
  assign release_now = valid_q && !owned_q &&
      (cause_take || cause_clean || cause_open || retain_release || mode_pending);
  assign kept_after = valid_q && !release_now;

  // Judge retention at the hand-off, after a release in the same cycle.
  assign retain_take = out_valid && !out_drop && (out_desc[DB_FAILED] || out_desc[DB_REREAD]) &&
      retain_enable && !mode_pending && !kept_after;

  // Decide a combine once the re-read is the head and its descriptor is loaded. A re-read whose
  // copy was released since it opened is still decided, and refused.
  assign decide = out_valid && !out_drop && out_await;
  assign combine = decide && out_reread && kept_after && armed_q && plain_free;

  assign reread_alloc = alloc && kept_after && armed_q && (alloc_block == block_q);

  always_comb begin
    part_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      part_sum = part_sum + TAKEN_W'(part_q[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      armed_q <= 1'b0;
      owned_q <= 1'b0;
      seen_q <= 1'b0;
      flushed_q <= 1'b0;
      clean_q <= 1'b0;
      slot_q <= '0;
      block_q <= '0;
      arrived_q <= '0;
      exact_q <= '0;
      zero_q <= '0;
      mask_q <= '0;
      decoded_q <= 1'b0;
      reread_q <= '0;
      await_q <= '0;
      map_q <= 1'b0;
      map_slot_q <= '0;
      count_valid_q <= 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        part_q[g] <= '0;
      end
      taken_q <= '0;
    end else begin
      clean_q <= !fin_failed;

      // mark re-reads as they open, and forget them with their copy
      if (alloc) begin
        reread_q[free_slot] <= reread_alloc;
        await_q[free_slot]  <= 1'b0;
      end
      if (opened && armed_q && (open_block == block_q)) begin
        seen_q <= 1'b1;
      end
      if (flush && valid_q) begin
        flushed_q <= 1'b1;
      end
      if (retain_arm && valid_q) begin
        armed_q <= 1'b1;
        seen_q  <= 1'b0;
      end

      // wait for the decision after a failed first decode of a re-read
      if (dec_finish && ctx_reread && fin_failed && !fin_early && !ctx_redecoded) begin
        await_q[ctx_slot] <= 1'b1;
      end
      if (decide && !combine) begin
        await_q[out_slot] <= 1'b0;
      end

      // Release, then take a new copy at the hand-off. A re-read waiting for its decision keeps
      // waiting, because the store may be loading its descriptor and its re-pass must not start
      // before the decision. It loses its re-read mark, so it is never combined with a copy
      // retained later.
      if (release_now || combine_done) begin
        valid_q  <= 1'b0;
        armed_q  <= 1'b0;
        owned_q  <= 1'b0;
        reread_q <= '0;
      end
      if (hand && retain_take) begin
        valid_q <= 1'b1;
        armed_q <= 1'b0;
        owned_q <= 1'b0;
        seen_q <= 1'b0;
        flushed_q <= 1'b0;
        slot_q <= out_slot;
        block_q <= out_desc[DB_BLOCK_LSB+:16];
        arrived_q <= ~out_missing;
        exact_q <= out_desc[DB_ROW_EXACT_LSB+:NUM_ROWS];
        zero_q <= ~out_desc[DB_ROW_FAIL_LSB+:NUM_ROWS];
        mask_q <= out_desc[DB_MASK_LSB+:NUM_TRACKS];
        decoded_q <= (out_desc[DB_H_LSB+:HW] != '0);
        reread_q <= '0;
      end

      // own the copy from the decision to the end of the combine pass
      if (combine) begin
        owned_q <= 1'b1;
      end
      map_q <= combine;
      if (combine) begin
        map_slot_q <= out_slot;
      end
      if (map_q) begin
        await_q[map_slot_q] <= 1'b0;
      end

      // count the taken rows
      count_valid_q <= combine_done;
      if (combine_done) begin
        for (int g = 0; g < GROUPS; g++) begin
          part_q[g] <= count16(done_taken[g*GROUP_BITS+:GROUP_BITS]);
        end
      end
      if (count_valid_q) begin
        taken_q <= part_sum;
      end
    end
  end

  assign keep_valid = valid_q;
  assign keep_slot = slot_q;
  assign keep_owned = owned_q;
  assign keep_start = combine;
  assign await_decision = await_q;
  assign discard = decide && (combine || out_redo);
  assign map_done = map_q;
  assign map_slot = map_slot_q;
  assign keep_arrived = arrived_q;
  assign keep_exact = exact_q;
  assign keep_zero = zero_q;
  assign keep_mask = mask_q;
  assign keep_decoded = decoded_q;
  assign taken_count = taken_q;
  assign armed = armed_q;
  assign keep_block = valid_q ? block_q : '0;
  assign released = release_now;

endmodule
