// Column syndrome accumulator

module sam_csyn_horner
  import sam_pkg::*;
(
    input  logic      clk,
    input  logic      load,
    input  logic      first,
    input  logic      extension,
    input  gf_t       symbol,
    output csyn_vec_t next
);

  typedef logic [7:0][7:0] matrix_t;

  // bit matrix of a constant multiplier, row i selects the input bits of output bit i
  function automatic matrix_t constant_matrix(input gf_t constant);
    matrix_t matrix;
    for (int b = 0; b < 8; b++) begin
      gf_t image = gf_mul(constant, gf_t'(1 << b));
      for (int i = 0; i < 8; i++) begin
        matrix[i][b] = image[i];
      end
    end
    return matrix;
  endfunction

  csyn_vec_t acc;

  // S_0 is the plain sum over all rows
  assign next[0] = (first ? 8'h00 : acc[0]) ^ symbol;

  // S_j by Horner, acc * alpha^j + y, rows 0 to 254 only
  for (genvar j = 1; j < NUM_CSYN; j++) begin : g_power
    localparam matrix_t MATRIX = constant_matrix(gf_pow(j));
    gf_t scaled;

    for (genvar i = 0; i < 8; i++) begin : g_bit
      assign scaled[i] = !first && ^(acc[j] & MATRIX[i]);
    end
    assign next[j] = extension ? acc[j] : scaled ^ symbol;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      acc <= next;
    end
  end

endmodule
