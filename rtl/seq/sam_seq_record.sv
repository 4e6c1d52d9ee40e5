// Slot records

module sam_seq_record
  import sam_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // ingest
    input  logic       alloc,
    input  slot_t      alloc_slot,
    input  logic       close_valid,
    input  slot_t      close_slot,
    input  blk_t       close_block,
    input  row_map_t   close_arrived,
    input  row_map_t   close_exact,
    input  track_map_t close_mask,
    input  logic       close_erase_off,
    // re-passes and combines
    input  logic       redo_match    [NUM_SLOTS],
    input  logic       combine_match [NUM_SLOTS],
    input  row_map_t   pass_done_replaced,
    input  row_map_t   pass_done_taken,
    input  row_map_t   keep_exact,
    input  logic       map_done,
    input  slot_t      map_slot,
    input  row_map_t   map_missing,
    input  track_map_t map_mask,
    input  logic       map_erase_off,
    output logic       redecoded     [NUM_SLOTS],
    output logic       combined      [NUM_SLOTS],
    // syndrome pass
    input  slot_t      start_slot,
    input  logic       start_redo,
    output row_map_t   start_missing,
    output row_map_t   start_exact,
    output logic       start_combine,
    // decoder
    input  slot_t      ctx_slot      [NUM_CTX],
    output row_map_t   ctx_missing   [NUM_CTX],
    output track_map_t ctx_mask      [NUM_CTX],
    output logic       ctx_erase_off [NUM_CTX],
    output blk_t       ctx_block     [NUM_CTX],
    output row_map_t   ctx_exact     [NUM_CTX],
    output logic       ctx_redecoded [NUM_CTX],
    output logic       ctx_combined  [NUM_CTX],
    // drain head
    input  slot_t      sel_slot,
    output row_map_t   sel_missing
);

  row_map_t   missing_q   [NUM_SLOTS];
  row_map_t   exact_q     [NUM_SLOTS];
  track_map_t mask_q      [NUM_SLOTS];
  logic       erase_off_q [NUM_SLOTS];
  blk_t       block_q     [NUM_SLOTS];
  logic       redecoded_q [NUM_SLOTS];
  logic       combined_q  [NUM_SLOTS];

  logic       replaced_any;

  assign replaced_any = (pass_done_replaced != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        missing_q[s] <= '0;
        exact_q[s] <= '0;
        mask_q[s] <= '0;
        erase_off_q[s] <= 1'b0;
        block_q[s] <= '0;
        redecoded_q[s] <= 1'b0;
        combined_q[s] <= 1'b0;
      end
    end else begin
      // record a closed block
      if (close_valid) begin
        missing_q[close_slot] <= ~close_arrived;
        exact_q[close_slot] <= close_exact;
        mask_q[close_slot] <= close_mask;
        erase_off_q[close_slot] <= close_erase_off;
        block_q[close_slot] <= close_block;
      end

      // clear the flags of an opened block
      if (alloc) begin
        redecoded_q[alloc_slot] <= 1'b0;
        combined_q[alloc_slot] <= 1'b0;
      end

      // take the combined maps of a re-read
      if (map_done) begin
        missing_q[map_slot] <= map_missing;
        mask_q[map_slot] <= map_mask;
        erase_off_q[map_slot] <= map_erase_off;
        combined_q[map_slot] <= 1'b1;
      end

      // apply the rows that the re-pass replaced, and the rows a combine took
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (redo_match[s]) begin
          missing_q[s] <= missing_q[s] & ~pass_done_replaced;
          exact_q[s]   <= exact_q[s] | pass_done_replaced;
          if (replaced_any || combined_q[s]) begin
            redecoded_q[s] <= 1'b1;
          end
        end
        if (combine_match[s]) begin
          exact_q[s] <= pass_done_replaced | (((pass_done_taken & keep_exact) |
              (~pass_done_taken & exact_q[s])) & ~missing_q[s]);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      redecoded[s] = redecoded_q[s];
      combined[s]  = combined_q[s];
    end
  end

  // Select with a compare per slot, because a slot number can name an entry past the sixth.
  always_comb begin
    start_missing = '0;
    start_exact = '0;
    start_combine = 1'b0;
    sel_missing = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (start_slot == slot_t'(s)) begin
        start_missing = missing_q[s];
        start_exact   = exact_q[s];
        start_combine = start_redo && combined_q[s];
      end
      if (sel_slot == slot_t'(s)) begin
        sel_missing = missing_q[s];
      end
    end
  end

  // records of the blocks in the decode contexts
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_missing[c] = '0;
      ctx_mask[c] = '0;
      ctx_erase_off[c] = 1'b0;
      ctx_block[c] = '0;
      ctx_exact[c] = '0;
      ctx_redecoded[c] = 1'b0;
      ctx_combined[c] = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (ctx_slot[c] == slot_t'(s)) begin
          ctx_missing[c] = missing_q[s];
          ctx_mask[c] = mask_q[s];
          ctx_erase_off[c] = erase_off_q[s];
          ctx_block[c] = block_q[s];
          ctx_exact[c] = exact_q[s];
          ctx_redecoded[c] = redecoded_q[s];
          ctx_combined[c] = combined_q[s];
        end
      end
    end
  end

endmodule
