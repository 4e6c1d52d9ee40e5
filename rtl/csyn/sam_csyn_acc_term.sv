// Accumulator term products

module sam_csyn_acc_term
  import sam_pkg::*;
(
    input  logic      clk,
    input  row_t      in_row,
    input  word_t     in_data,
    output csyn_vec_t term   [SLICE_COLS]
);

  typedef logic [NUM_ROWS-1:0][7:0] power_table_t;

  // tabulate X_r^j for every row, with X_255 = 0
  function automatic power_table_t locator_powers(input int power);
    power_table_t table_bits;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (row == EXT_ROW) begin
        table_bits[row] = 8'h00;
      end else begin
        table_bits[row] = gf_pow(power * row_loc_exp(row));
      end
    end
    return table_bits;
  endfunction

  word_t data_q;
  gf_t   power_q[1:NUM_CSYN-1];

  // look up the row's locator powers
  always_ff @(posedge clk) begin
    data_q <= in_data;
  end

  for (genvar j = 1; j < NUM_CSYN; j++) begin : g_power
    localparam power_table_t POWERS = locator_powers(j);

    always_ff @(posedge clk) begin
      power_q[j] <= POWERS[in_row];
    end
  end

  // multiply every byte by every power
  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      term[lane][0] <= data_q[8*lane+:8];
    end

    for (genvar j = 1; j < NUM_CSYN; j++) begin : g_product
      always_ff @(posedge clk) begin
        term[lane][j] <= gf_mul(data_q[8*lane+:8], power_q[j]);
      end
    end
  end

endmodule
