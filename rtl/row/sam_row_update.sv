// Row syndrome update from column corrections

module sam_row_update
  import sam_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  ctx_t in_ctx,
    input  row_t in_row,
    input  col_t in_col,
    input  gf_t  in_value,
    output logic [NUM_CTX-1:0] busy,
    output logic upd_valid,
    output ctx_t upd_ctx,
    output row_t upd_row,
    output gf_t  upd_s1,
    output gf_t  upd_s2
);

  gf_t  locator;
  gf_t  square;
  gf_t  unused_inverse;

  logic take_valid;
  ctx_t take_ctx;
  row_t take_row;
  col_t take_col;
  gf_t  take_value;

  logic lookup_valid;
  ctx_t lookup_ctx;
  row_t lookup_row;
  gf_t  lookup_value;
  gf_t  lookup_locator;
  gf_t  lookup_square;

  // Register the correction before the locator lookup, because the lookup is too slow to
  // follow a port that arrives late in the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
    end else begin
      take_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      take_ctx   <= in_ctx;
      take_row   <= in_row;
      take_col   <= in_col;
      take_value <= in_value;
    end
  end

  sam_row_locator u_locator (
      .col(take_col),
      .locator(locator),
      .square(square),
      .inverse(unused_inverse)
  );

  // look up the column locators
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      lookup_ctx     <= take_ctx;
      lookup_row     <= take_row;
      lookup_value   <= take_value;
      lookup_locator <= locator;
      lookup_square  <= square;
    end
  end

  // scale the value by X and X^2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      upd_ctx <= lookup_ctx;
      upd_row <= lookup_row;
      upd_s1  <= gf_mul(lookup_value, lookup_locator);
      upd_s2  <= gf_mul(lookup_value, lookup_square);
    end
  end

  // mark the tables with an update in flight
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = (take_valid && take_ctx == ctx_t'(c)) || (lookup_valid && lookup_ctx == ctx_t'(c))
          || (upd_valid && upd_ctx == ctx_t'(c));
    end
  end

endmodule
