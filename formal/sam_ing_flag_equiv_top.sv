// Row flag tables beside a mutant

module sam_ing_flag_equiv_top
  import sam_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       port_valid,
    input lane_map_t  port_flags,
    input logic       write_valid,
    input slot_t      write_slot,
    input row_t       write_row,
    input logic       rd_valid,
    input slot_t      rd_slot,
    input row_t       rd_row,
    input logic       wr_valid,
    input slot_t      wr_slot,
    input row_t       wr_row,
    input row_flags_t wr_flags
);

  localparam int ROW_BEATS = NUM_SLICES;
  localparam int COLLECT_TOP = NUM_SLICES * SLICE_COLS - 1;

  sam_rflag_if product_if ();
  sam_rflag_if mutant_if ();
  row_flags_t  product_flags;
  row_flags_t  mutant_flags;

  // same inputs into both copies
  assign product_if.rd_valid = rd_valid;
  assign product_if.rd_slot  = rd_slot;
  assign product_if.rd_row   = rd_row;
  assign product_if.wr_valid = wr_valid;
  assign product_if.wr_slot  = wr_slot;
  assign product_if.wr_row   = wr_row;
  assign product_if.wr_flags = wr_flags;
  assign mutant_if.rd_valid  = rd_valid;
  assign mutant_if.rd_slot   = rd_slot;
  assign mutant_if.rd_row    = rd_row;
  assign mutant_if.wr_valid  = wr_valid;
  assign mutant_if.wr_slot   = wr_slot;
  assign mutant_if.wr_row    = wr_row;
  assign mutant_if.wr_flags  = wr_flags;

  sam_ing_flag u_product (
      .clk(clk),
      .rst_n(rst_n),
      .port_valid(port_valid),
      .port_flags(port_flags),
      .row_flags(product_flags),
      .write_valid(write_valid),
      .write_slot(write_slot),
      .write_row(write_row),
      .rflag(product_if)
  );

  sam_ing_flag_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .port_valid(port_valid),
      .port_flags(port_flags),
      .row_flags(mutant_flags),
      .write_valid(write_valid),
      .write_slot(write_slot),
      .write_row(write_row),
      .rflag(mutant_if)
  );

  // count the product's shifts since reset, up to a whole row
  logic       started = 1'b0;
  logic       after_reset = 1'b0;
  logic [3:0] shifts = '0;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    after_reset <= !rst_n;
    if (!rst_n) begin
      shifts <= '0;
    end else if (u_product.beat_valid && shifts != 4'(ROW_BEATS)) begin
      shifts <= shifts + 4'd1;
    end
  end

  // Ingest writes a row's flags only after its 11 beats, so a table write follows a whole row
  // of shifts since reset.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!write_valid || !rst_n || shifts == 4'(ROW_BEATS));
  end

  // ports and table inputs agree, and the flag vector once a row has been shifted in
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
      assert (shifts != 4'(ROW_BEATS) || product_flags == mutant_flags);

      // Only the valid of the first cycle after reset differs, and the extra shift that it
      // causes leaves with the shifts of the next row.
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

  for (genvar k = 1; k <= ROW_BEATS; k++) begin : g_beat
    always_comb begin
      if (started && shifts >= 4'(k)) begin
        assert (u_product.collect[COLLECT_TOP-:SLICE_COLS*k] ==
                u_mutant.collect[COLLECT_TOP-:SLICE_COLS*k]);
      end
    end
  end

endmodule
