// Byte-flag state of the block in the decoder

module sam_seq_flags
  import sam_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // decode start
    input  logic        start,
    input  flag_limit_t limit,
    input  logic        erase_off,
    // column verdicts
    input  logic        verdict_valid,
    input  logic        verdict_dropped,
    input  col_t        verdict_col,
    // syndrome passes
    input  logic        pass_done,
    input  bank_t       pass_done_bank,
    input  flag_count_t pass_done_flagged,
    // block in the decoder
    input  bank_t       ctx_bank,
    output logic        flags_en,
    output flag_limit_t flag_limit,
    output drop_count_t drop_count,
    output flag_count_t flagged_count
);

  localparam int COL_CODES = 2 ** $bits(col_t);

  flag_limit_t                 limit_q;
  logic                        flags_en_q;
  logic                        drop_valid_q;
  col_t                        drop_col_q;
  col_map_t                    dropped_q;
  drop_count_t                 drop_count_q;
  flag_count_t                 flagged_q     [NUM_BANKS];

  logic        [COL_CODES-1:0] dropped_codes;
  bank_sel_t                   bank_sel;

  // Read the map over every code of a column number, so that no read passes its end.
  assign dropped_codes = COL_CODES'(dropped_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q <= '0;
      flags_en_q <= 1'b0;
      drop_valid_q <= 1'b0;
      drop_col_q <= '0;
      dropped_q <= '0;
      drop_count_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        flagged_q[b] <= '0;
      end
    end else begin
      // sample the limit at each decode start
      if (start) begin
        limit_q <= limit;
        flags_en_q <= (limit != '0) && !erase_off;
      end

      // Register dropped verdicts before the map lookup, which keeps the 175-way read off the
      // verdict path. Drops are taken only while flags are enabled, so a block decoded without
      // flags reports none.
      drop_valid_q <= verdict_valid && verdict_dropped && flags_en_q &&
          (verdict_col < col_t'(NUM_COLS));
      if (verdict_valid) begin
        drop_col_q <= verdict_col;
      end

      // count a column when its bit first sets
      if (start) begin
        dropped_q <= '0;
        drop_count_q <= '0;
      end else if (drop_valid_q && !dropped_codes[drop_col_q]) begin
        dropped_q[drop_col_q] <= 1'b1;
        drop_count_q <= drop_count_q + drop_count_t'(1);
      end

      // Keep the flagged-byte count per syndrome bank. A bank holds one block from its pass to
      // the end of that block's decode, where the descriptor is built.
      if (pass_done) begin
        flagged_q[pass_done_bank] <= pass_done_flagged;
      end
    end
  end

  assign flags_en   = flags_en_q;
  assign flag_limit = limit_q;
  assign drop_count = drop_count_q;
  // select the count of the block's bank
  assign bank_sel   = bank_select(ctx_bank);

  always_comb begin
    flagged_count = flagged_q[0] & {FLAG_COUNT_W{bank_sel[0]}};
    for (int b = 1; b < NUM_BANKS; b++) begin
      flagged_count |= flagged_q[b] & {FLAG_COUNT_W{bank_sel[b]}};
    end
  end

endmodule
