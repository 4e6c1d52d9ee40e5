// Accumulator term assertions

module sam_csyn_acc_term_checker
  import sam_pkg::*;
#(
    parameter int LATENCY = 2
) (
    input logic      clk,
    input logic      rst_n,
    input row_t      in_row,
    input word_t     in_data,
    input csyn_vec_t term   [SLICE_COLS]
);

  // Reference by other means than the design: X_r by doubling 1 for 254 - r times, its powers and
  // the products by a multiplier that reduces after every shift.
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

  function automatic gf_t row_locator_by_doubling(input row_t row);
    gf_t locator;
    locator = 8'h01;
    for (int i = 0; i < EXT_ROW - 1; i++) begin
      if (i < EXT_ROW - 1 - int'(row)) locator = double_element(locator);
    end
    return (row == row_t'(EXT_ROW)) ? 8'h00 : locator;
  endfunction

  row_t                    row_delay  [   LATENCY];
  word_t                   data_delay [   LATENCY];
  logic      [LATENCY-1:0] primed;
  csyn_vec_t               expect_term[SLICE_COLS];
  logic                    term_ok;

  always_ff @(posedge clk) begin
    row_delay[0]  <= in_row;
    data_delay[0] <= in_data;
    for (int k = 1; k < LATENCY; k++) begin
      row_delay[k]  <= row_delay[k-1];
      data_delay[k] <= data_delay[k-1];
    end
    if (!rst_n) begin
      primed <= '0;
    end else begin
      primed <= {primed[LATENCY-2:0], 1'b1};
    end
  end

  always_comb begin
    gf_t locator;
    gf_t power;
    locator = row_locator_by_doubling(row_delay[LATENCY-1]);
    term_ok = 1'b1;
    for (int lane = 0; lane < SLICE_COLS; lane++) begin
      expect_term[lane][0] = data_delay[LATENCY-1][8*lane+:8];
    end
    power = 8'h01;
    for (int j = 1; j < NUM_CSYN; j++) begin
      power = shift_multiply(power, locator);
      for (int lane = 0; lane < SLICE_COLS; lane++) begin
        expect_term[lane][j] = shift_multiply(data_delay[LATENCY-1][8*lane+:8], power);
      end
    end
    for (int lane = 0; lane < SLICE_COLS; lane++) begin
      if (term[lane] != expect_term[lane]) term_ok = 1'b0;
    end
  end

  // every product equals byte * X_r^j
  a_term_products :
  assert property (@(posedge clk) disable iff (!rst_n) primed[LATENCY-1] |-> term_ok);

endmodule

bind sam_csyn_acc sam_csyn_acc_term_checker #(
    .LATENCY(TERM_LATENCY)
) u_term_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_row(term_row),
    .in_data(term_data),
    .term(term)
);
