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

  csyn_vec_t        term           [SLICE_COLS];
  csyn_vec_t        expect_term    [SLICE_COLS];
  word_t            data_q;
  gf_t              power_q        [1:NUM_CSYN-1];
  row_t             row_q;
  row_t             row_qq;
  logic      [ 1:0] cycle = 2'd0;

  sam_csyn_acc_term u_term (
      .clk(clk),
      .in_row(in_row),
      .in_data(in_data),
      .term(term)
  );

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) cycle <= cycle + 2'd1;
    data_q <= in_data;
    row_q  <= in_row;
    row_qq <= row_q;
  end

  // The proof has two parts, which together give term = y * alpha^(j(254 - r)). The reference
  // pipeline takes its powers from antilogs built by doubling 1 and multiplies by the package
  // multiplier, so its products equal the design's exactly when the power tables agree. The
  // package multiplier in turn equals the shift-and-reduce product for every pair of bytes.
  // Comparing the two multiplier forms in all 496 places did not finish, once does.
  for (genvar j = 1; j < NUM_CSYN; j++) begin : g_table
    localparam power_table_t POWERS = doubled_powers(j);

    always_ff @(posedge clk) begin
      power_q[j] <= POWERS[in_row];
    end
  end

  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      expect_term[lane][0] <= data_q[8*lane+:8];
    end

    for (genvar j = 1; j < NUM_CSYN; j++) begin : g_product
      always_ff @(posedge clk) begin
        expect_term[lane][j] <= gf_mul(data_q[8*lane+:8], power_q[j]);
      end
    end
  end

  always_comb begin
    assert (gf_mul(factor_a, factor_b) == shift_multiply(factor_a, factor_b));
  end

  // every lane and power, once the pipeline holds inputs of the harness
  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_check
    for (genvar j = 0; j < NUM_CSYN; j++) begin : g_power
      always_comb begin
        if (cycle >= 2'(LATENCY)) begin
          assert (term[lane][j] == expect_term[lane][j]);
        end
      end
    end
  end

  // reach a nonzero product of the extension row's neighbour and of row 0
  always_comb begin
    if (cycle >= 2'(LATENCY)) begin
      cover (row_qq == 8'd254 && term[3][31] != 8'h00);
      cover (row_qq == 8'd0 && term[15][17] != 8'h00);
    end
  end

endmodule
