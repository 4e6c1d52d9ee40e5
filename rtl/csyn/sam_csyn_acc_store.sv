// Accumulator syndrome and mask store

module sam_csyn_acc_store
  import sam_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       add_valid,
    input  row_t                       add_row,
    input  slice_t                     add_slice,
    input  csyn_vec_t                  add_term  [SLICE_COLS],
    input  lane_map_t                  add_flags,
    input  logic                       read_valid,
    input  slice_t                     read_slice,
    output csyn_vec_t                  read_data [SLICE_COLS],
    output logic      [FLAG_WORDS-1:0] mask      [  NUM_ROWS]
);

  typedef csyn_vec_t [SLICE_COLS-1:0] slice_word_t;

  logic        [NUM_SLICES-1:0] slice_valid;
  slice_word_t                  slice_words [NUM_SLICES];
  slice_t                       select;
  slice_word_t                  current;
  slice_word_t                  term_word;
  slice_word_t                  sum;
  slice_word_t                  read_word;

  // read one slice for the add or the hand-over, never both in a cycle
  assign select = add_valid ? add_slice : read_slice;

  always_comb begin
    current = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (select == slice_t'(s) && slice_valid[s]) current = slice_words[s];
    end
    for (int lane = 0; lane < SLICE_COLS; lane++) begin
      term_word[lane] = add_term[lane];
    end
    sum = current ^ term_word;
  end

  // keep one register of 4,096 bits per slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    slice_word_t word;

    always_ff @(posedge clk) begin
      if (add_valid && add_slice == slice_t'(s)) begin
        word <= sum;
      end
    end

    assign slice_words[s] = word;
  end

  // A take clears only the valid bits, and a slice without its bit reads as zero.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slice_valid <= '0;
    end else if (add_valid && add_slice < slice_t'(NUM_SLICES)) begin
      slice_valid[add_slice] <= 1'b1;
    end
  end

  // record the flag-word masks of the added rows
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mask <= '{default: '0};
    end else if (add_valid && add_flags != '0 && add_slice < slice_t'(NUM_SLICES)) begin
      mask[add_row][add_slice[3:1]] <= 1'b1;
    end
  end

  // register the hand-over read, with the pad lane of the last slice at zero
  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_word <= current;
      if (read_slice == slice_t'(NUM_SLICES - 1)) begin
        for (int lane = LAST_BEAT_BYTES; lane < SLICE_COLS; lane++) read_word[lane] <= '0;
      end
    end
  end

  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_read
    assign read_data[lane] = read_word[lane];
  end

endmodule
