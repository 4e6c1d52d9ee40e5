// Column parity update, C2 remainders and extension of one slice

module sam_enc_c2
  import sam_pkg::*;
#(
    localparam int LANE_W = NUM_CSYN * 8
) (
    input  logic                               first_row,
    input  logic                               data_row,
    input  logic                               ext_row,
    input  logic                               tail,
    input  word_t                              coded,
    input  logic  [SLICE_COLS-1:0][LANE_W-1:0] state,
    output word_t                              out,
    output logic  [SLICE_COLS-1:0][LANE_W-1:0] next_state
);

  localparam int PARITY_ROWS = NUM_ROWS - NUM_DATA_ROWS - 1;
  localparam int EXT_BYTE = NUM_CSYN - 1;

  typedef logic [7:0][7:0] matrix_t;
  typedef gf_t [PARITY_ROWS:0] generator_t;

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

  // generator with roots alpha^1 to alpha^31, lowest coefficient first
  function automatic generator_t build_generator();
    generator_t generator;
    gf_t root;
    generator = '0;
    generator[0] = 8'h01;
    root = 8'h01;
    for (int i = 1; i <= PARITY_ROWS; i++) begin
      root = gf_mul(root, 8'h02);
      for (int k = i; k >= 1; k--) begin
        generator[k] = generator[k-1] ^ gf_mul(root, generator[k]);
      end
      generator[0] = gf_mul(root, generator[0]);
    end
    return generator;
  endfunction

  localparam generator_t GENERATOR = build_generator();

  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_lane
    gf_t [NUM_CSYN-1:0] current;
    gf_t [NUM_CSYN-1:0] updated;
    gf_t                symbol;
    gf_t                feedback;

    // a block starts from a zero state, whatever the array holds
    assign current = first_row ? '0 : state[lane];

    // data rows pass through, parity rows shift out the remainder, row 255 is the extension
    always_comb begin
      if (tail && lane == SLICE_COLS - 1) begin
        symbol = 8'h00;
      end else if (data_row) begin
        symbol = coded[8*lane+:8];
      end else if (ext_row) begin
        symbol = current[EXT_BYTE];
      end else begin
        symbol = current[PARITY_ROWS-1];
      end
    end

    // LFSR division by the generator, the same step for data and parity rows
    assign feedback = symbol ^ current[PARITY_ROWS-1];
    localparam matrix_t TAP0 = constant_matrix(GENERATOR[0]);
    assign updated[0] = scale(feedback, TAP0);
    for (genvar k = 1; k < PARITY_ROWS; k++) begin : g_tap
      localparam matrix_t TAP = constant_matrix(GENERATOR[k]);
      assign updated[k] = current[k-1] ^ scale(feedback, TAP);
    end
    assign updated[EXT_BYTE] = current[EXT_BYTE] ^ symbol;

    assign out[8*lane+:8] = symbol;
    assign next_state[lane] = updated;
  end

endmodule
