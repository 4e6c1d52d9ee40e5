// Row flag tables beside a mutant

module sam_ing_flag_equiv_top
  import sam_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       port_valid,
    input lane_map_t  port_flags,
    input logic       beat_odd,
    input logic       beat_last,
    input logic       write_valid,
    input slot_t      write_slot,
    input row_t       write_row,
    input flag_idx_t  write_word,
    input logic       rd_valid,
    input slot_t      rd_slot,
    input row_t       rd_row,
    input flag_idx_t  rd_word,
    input logic       wr_valid,
    input slot_t      wr_slot,
    input row_t       wr_row,
    input flag_idx_t  wr_word,
    input flag_word_t wr_flags
);

  sam_rflag_if product_if ();
  sam_rflag_if mutant_if ();
  flag_word_t product_pair;
  flag_word_t mutant_pair;

  // same inputs into both copies
  assign product_if.rd_valid = rd_valid;
  assign product_if.rd_slot  = rd_slot;
  assign product_if.rd_row   = rd_row;
  assign product_if.rd_word  = rd_word;
  assign product_if.wr_valid = wr_valid;
  assign product_if.wr_slot  = wr_slot;
  assign product_if.wr_row   = wr_row;
  assign product_if.wr_word  = wr_word;
  assign product_if.wr_flags = wr_flags;
  assign mutant_if.rd_valid  = rd_valid;
  assign mutant_if.rd_slot   = rd_slot;
  assign mutant_if.rd_row    = rd_row;
  assign mutant_if.rd_word   = rd_word;
  assign mutant_if.wr_valid  = wr_valid;
  assign mutant_if.wr_slot   = wr_slot;
  assign mutant_if.wr_row    = wr_row;
  assign mutant_if.wr_word   = wr_word;
  assign mutant_if.wr_flags  = wr_flags;

  sam_ing_flag u_product (
      .clk(clk),
      .rst_n(rst_n),
      .port_valid(port_valid),
      .port_flags(port_flags),
      .beat_odd(beat_odd),
      .beat_last(beat_last),
      .pair_flags(product_pair),
      .write_valid(write_valid),
      .write_slot(write_slot),
      .write_row(write_row),
      .write_word(write_word),
      .rflag(product_if)
  );

  sam_ing_flag_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .port_valid(port_valid),
      .port_flags(port_flags),
      .beat_odd(beat_odd),
      .beat_last(beat_last),
      .pair_flags(mutant_pair),
      .write_valid(write_valid),
      .write_slot(write_slot),
      .write_row(write_row),
      .write_word(write_word),
      .rflag(mutant_if)
  );

  // Note an even beat of the product since reset, which loads the whole pair, and whether the
  // last load was an odd beat or the last beat, which set the upper half.
  logic started = 1'b0;
  logic after_reset = 1'b0;
  logic paired = 1'b0;
  logic upper = 1'b0;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    after_reset <= !rst_n;
    if (!rst_n) begin
      paired <= 1'b0;
      upper  <= 1'b0;
    end else if (u_product.beat_valid) begin
      paired <= paired || !beat_odd;
      upper  <= beat_odd || beat_last;
    end
  end

  // Ingest writes word k beside the buffer write of beat 2k+1, or of beat 10 for word 5, so
  // every table write follows an even beat and then an odd or the last beat.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!write_valid || !rst_n || (paired && upper));
  end

  // ports and table inputs agree, and the pair word once an even beat has loaded it
  always_comb begin
    if (started) begin
      assert (product_if.rd_ready == mutant_if.rd_ready);
      assert (product_if.wr_ready == mutant_if.wr_ready);
      assert (product_if.wr_busy == mutant_if.wr_busy);
      assert (product_if.rsp_valid == mutant_if.rsp_valid);
      assert (product_if.rsp_flags == mutant_if.rsp_flags);
      assert (u_product.ingest_hit == u_mutant.ingest_hit);
      assert (u_product.port_hit == u_mutant.port_hit);
      assert (u_product.read_hit == u_mutant.read_hit);
      assert (!paired || product_pair[SLICE_COLS-1:0] == mutant_pair[SLICE_COLS-1:0]);
      assert (!paired || !upper || product_pair == mutant_pair);

      // Only the valid of the first cycle after reset differs, and the extra load that it
      // causes is replaced by the next even beat.
      assert (after_reset || !rst_n || u_product.beat_valid == u_mutant.beat_valid);
      assert (u_product.beat_flags == u_mutant.beat_flags);
      assert (u_product.read_pending == u_mutant.read_pending);
      assert (u_product.read_select == u_mutant.read_select);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_table
    always_comb begin
      if (started && rst_n) begin
        assert (u_product.g_table[s].addr == u_mutant.g_table[s].addr);
        assert (u_product.g_table[s].wdata == u_mutant.g_table[s].wdata);
      end
    end
  end

endmodule
