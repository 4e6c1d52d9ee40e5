// Row parity, C1 columns 173 and 174

module sam_enc_c1
  import sam_pkg::*;
(
    input  logic   clk,
    input  logic   valid,
    input  slice_t slice,
    input  word_t  data,
    output word_t  coded
);

  localparam int TAIL_BYTES = NUM_DATA_COLS - (NUM_SLICES - 1) * SLICE_COLS;
  localparam int PARITY_LANE = TAIL_BYTES;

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

  function automatic gf_t scale(input gf_t value, input matrix_t matrix);
    gf_t product;
    for (int i = 0; i < 8; i++) begin
      product[i] = ^(value & matrix[i]);
    end
    return product;
  endfunction

  localparam matrix_t SHIFT1 = constant_matrix(gf_pow(SLICE_COLS));
  localparam matrix_t SHIFT2 = constant_matrix(gf_pow(2 * SLICE_COLS));
  localparam matrix_t INV_ALPHA1 = constant_matrix(gf_pow(-1));
  localparam matrix_t INV_ALPHA2 = constant_matrix(gf_pow(-2));
  localparam matrix_t ALPHA1 = constant_matrix(gf_pow(1));
  localparam matrix_t SOLVE = constant_matrix(gf_inv(gf_pow(1) ^ gf_pow(2)));

  gf_t horner1;
  gf_t horner2;
  gf_t base1;
  gf_t base2;
  gf_t sum1;
  gf_t sum2;
  gf_t full1;
  gf_t full2;
  gf_t partial1;
  gf_t partial2;
  gf_t parity173;
  gf_t parity174;
  logic tail;
  gf_t [SLICE_COLS-1:0] bytes;
  gf_t [SLICE_COLS-1:0] term1;
  gf_t [SLICE_COLS-1:0] term2;

  assign tail = slice == slice_t'(NUM_SLICES - 1);

  // drop the bytes past column 172 on the last slice
  for (genvar k = 0; k < SLICE_COLS; k++) begin : g_term
    localparam matrix_t WEIGHT1 = constant_matrix(gf_pow(SLICE_COLS - 1 - k));
    localparam matrix_t WEIGHT2 = constant_matrix(gf_pow(2 * (SLICE_COLS - 1 - k)));

    assign bytes[k] = (tail && k >= TAIL_BYTES) ? 8'h00 : data[8*k+:8];
    assign term1[k] = scale(bytes[k], WEIGHT1);
    assign term2[k] = scale(bytes[k], WEIGHT2);
  end

  // Horner step over the 16 columns of a slice
  always_comb begin
    sum1 = '0;
    sum2 = '0;
    for (int k = 0; k < SLICE_COLS; k++) begin
      sum1 ^= term1[k];
      sum2 ^= term2[k];
    end
  end

  assign base1 = (slice == '0) ? 8'h00 : horner1;
  assign base2 = (slice == '0) ? 8'h00 : horner2;
  assign full1 = scale(base1, SHIFT1) ^ sum1;
  assign full2 = scale(base2, SHIFT2) ^ sum2;

  always_ff @(posedge clk) begin
    if (valid) begin
      horner1 <= full1;
      horner2 <= full2;
    end
  end

  // Solve p173 alpha + p174 = T1 and p173 alpha^2 + p174 = T2, the data syndromes, so that the
  // row syndromes become zero.
  assign partial1  = scale(full1, INV_ALPHA1);
  assign partial2  = scale(full2, INV_ALPHA2);
  assign parity173 = scale(partial1 ^ partial2, SOLVE);
  assign parity174 = partial1 ^ scale(parity173, ALPHA1);

  always_comb begin
    coded = data;
    if (tail) begin
      coded = '0;
      for (int k = 0; k < TAIL_BYTES; k++) begin
        coded[8*k+:8] = bytes[k];
      end
      coded[8*PARITY_LANE+:8] = parity173;
      coded[8*(PARITY_LANE+1)+:8] = parity174;
    end
  end

endmodule
