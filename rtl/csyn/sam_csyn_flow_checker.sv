// Column syndrome update flow assertions

module sam_csyn_flow_checker
  import sam_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      start_fire,
    input bank_t     start_bank,
    input logic      pass_write,
    input bank_t     pass_bank,
    input col_t      pass_col,
    input csyn_vec_t pass_data,
    input logic      update_valid,
    input logic      update_ready,
    input bank_t     update_bank,
    input col_t      update_col,
    input gf_t       update_value,
    input logic      clear,
    input bank_t     clear_bank,
    input col_t      clear_col,
    input logic      op_valid,
    input logic      op_write,
    input bank_t     op_bank,
    input col_t      op_col,
    input csyn_vec_t op_wdata,
    input col_map_t  col_nz      [NUM_BANKS],
    input logic      busy        [NUM_BANKS]
);

  // Syndrome 0 of a column is the sum of its row values, so a lost, duplicated or misdirected
  // correction shows there once the update path holds nothing for its bank. Later rules win
  // within a cycle, as in the flags: a pass start clears its bank, and a clear overrides an
  // update write.

  gf_t  memory   [NUM_BANKS][NUM_COLS];
  gf_t  expected [NUM_BANKS][NUM_COLS];
  logic touched  [NUM_BANKS][NUM_COLS];
  logic mismatch [NUM_BANKS];
  logic update_fire;
  logic update_lands;

  assign update_fire  = update_valid && update_ready;
  assign update_lands = op_valid && op_write && !(pass_write && pass_bank == op_bank);

  // macro content, syndrome 0 only
  always_ff @(posedge clk) begin
    if (pass_write) begin
      memory[pass_bank][pass_col] <= pass_data[0];
    end
    if (update_lands) begin
      memory[op_bank][op_col] <= op_wdata[0];
    end
  end

  // content once every accepted correction has landed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int col = 0; col < NUM_COLS; col++) begin
          expected[bank][col] <= 8'h00;
          touched[bank][col]  <= 1'b0;
        end
      end
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int col = 0; col < NUM_COLS; col++) begin
          if (start_fire && start_bank == bank_t'(bank)) begin
            expected[bank][col] <= 8'h00;
          end
          if (!busy[bank]) begin
            touched[bank][col] <= 1'b0;
          end
        end
      end
      if (pass_write) begin
        expected[pass_bank][pass_col] <= pass_data[0];
      end
      if (clear) begin
        expected[clear_bank][clear_col] <= 8'h00;
      end
      if (update_fire) begin
        expected[update_bank][update_col] <= ((clear && clear_bank == update_bank &&
            clear_col == update_col) ? 8'h00 : expected[update_bank][update_col]) ^ update_value;
        touched[update_bank][update_col] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      mismatch[bank] = 1'b0;
      for (int col = 0; col < NUM_COLS; col++) begin
        if (touched[bank][col] &&
            (col_nz[bank][col] ? memory[bank][col] : 8'h00) != expected[bank][col]) begin
          mismatch[bank] = 1'b1;
        end
      end
    end
  end

  // every correction lands exactly once unless a clear of its column follows it
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_land
    a_updates_land :
    assert property (@(posedge clk) disable iff (!rst_n) !busy[bank] |-> !mismatch[bank]);
  end

endmodule

bind sam_csyn sam_csyn_flow_checker u_flow_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start_fire(pass.start_valid && pass.start_ready),
    .start_bank(pass.start_bank),
    .pass_write(pass_write),
    .pass_bank(pass_bank),
    .pass_col(pass_col),
    .pass_data(pass_data),
    .update_valid(row_corr.valid),
    .update_ready(row_corr.ready),
    .update_bank(corr_bank),
    .update_col(row_corr.col),
    .update_value(row_corr.value),
    .clear(clear),
    .clear_bank(clear_bank),
    .clear_col(verdict.col),
    .op_valid(update_op),
    .op_write(update_write),
    .op_bank(update_bank),
    .op_col(update_col),
    .op_wdata(update_wdata),
    .col_nz(col_nz),
    .busy(bank_upd_busy)
);
