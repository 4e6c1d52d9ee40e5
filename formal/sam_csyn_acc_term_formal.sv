// Accumulator term proof harness

module sam_csyn_acc_term_formal
  import sam_pkg::*;
(
    input logic  clk,
    input row_t  in_row,
    input word_t in_data,
    input gf_t   factor_a,
    input gf_t   factor_b
);

  localparam int LATENCY = 2;

  typedef logic [NUM_ROWS-1:0][7:0] power_table_t;

  // Reference by other means than the design: antilogs by doubling 1, and products by shift
  // and reduce after every step.
  function automatic gf_t double_element(input gf_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1d : 8'h00);
  endfunction

  function automatic gf_t shift_multiply(input gf_t a, input gf_t b);
    gf_t product;
    product = '0;
    for (int i = 7; i >= 0; i--) begin
      product = double_element(product) ^ (b[i] ? a : 8'h00);
    end
    return product;
  endfunction

  function automatic power_table_t doubled_powers(input int power);
    gf_t antilog[255];
    gf_t value;
    power_table_t table_bits;
    value = 8'h01;
    for (int i = 0; i < 255; i++) begin
      antilog[i] = value;
      value = double_element(value);
    end
    for (int row = 0; row < NUM_ROWS; row++) begin
      table_bits[row] = (row == EXT_ROW) ? 8'h00 : antilog[(power*(EXT_ROW-1-row))%255];
    end
    return table_bits;
  endfunction

  csyn_vec_t        term       [SLICE_COLS];
  row_t             row_delay  [   LATENCY];
  word_t            data_delay [   LATENCY];
  logic      [ 1:0] cycle = 2'd0;
  gf_t              power      [  NUM_CSYN];

  sam_csyn_acc_term u_term (
      .clk(clk),
      .in_row(in_row),
      .in_data(in_data),
      .term(term)
  );

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) cycle <= cycle + 2'd1;
    row_delay[0]  <= in_row;
    data_delay[0] <= in_data;
    for (int k = 1; k < LATENCY; k++) begin
      row_delay[k]  <= row_delay[k-1];
      data_delay[k] <= data_delay[k-1];
    end
  end

  // X_r^j of the delayed row
  assign power[0] = 8'h01;

  for (genvar j = 1; j < NUM_CSYN; j++) begin : g_table
    localparam power_table_t POWERS = doubled_powers(j);

    assign power[j] = POWERS[row_delay[LATENCY-1]];
  end

  // The proof has two parts, which together give term = y * alpha^(j(254 - r)). Each product
  // equals the package multiplier applied to the byte and the reference power, and that
  // multiplier equals the shift-and-reduce product for every pair of bytes. Comparing two
  // multiplier forms 496 times over is too slow for the solver, once is not.
  always_comb begin
    assert (gf_mul(factor_a, factor_b) == shift_multiply(factor_a, factor_b));
  end

  // every lane and power, once the pipeline holds inputs of the harness
  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_lane
    gf_t symbol;

    assign symbol = data_delay[LATENCY-1][8*lane+:8];

    for (genvar j = 0; j < NUM_CSYN; j++) begin : g_power
      always_comb begin
        if (cycle >= 2'(LATENCY)) begin
          assert (term[lane][j] == gf_mul(symbol, power[j]));
        end
      end
    end
  end

  // reach a nonzero product of the extension row's neighbour and of row 0
  always_comb begin
    if (cycle >= 2'(LATENCY)) begin
      cover (row_delay[LATENCY-1] == 8'd254 && term[3][31] != 8'h00);
      cover (row_delay[LATENCY-1] == 8'd0 && term[15][17] != 8'h00);
    end
  end

endmodule
