// Column syndromes of the syndrome pass

module sam_csyn_columns
  import sam_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      restart,
    input  logic      word_valid,
    input  slice_t    word_slice,
    input  row_t      word_row,
    input  word_t     word_data,
    input  logic      load,
    input  slice_t    load_slice,
    input  csyn_vec_t load_data  [SLICE_COLS],
    output logic      write_valid,
    output col_t      write_col,
    output csyn_vec_t write_data,
    output logic      busy,
    output logic      last_write,
    output logic      written
);

  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);
  localparam lane_t LAST_LANE = lane_t'(SLICE_COLS - 1);
  localparam lane_t LAST_LANE_OF_BLOCK = lane_t'(LAST_BEAT_BYTES - 1);

  logic      slice_end;
  csyn_vec_t next         [SLICE_COLS];
  csyn_vec_t shadow       [SLICE_COLS];
  logic      drain_active;
  slice_t    drain_slice;
  lane_t     drain_lane;
  logic      drain_last;

  assign slice_end = word_valid && word_row == row_t'(EXT_ROW);

  // sixteen column accumulators
  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_column
    sam_csyn_horner u_horner (
        .clk(clk),
        .load(word_valid),
        .first(word_row == '0),
        .extension(word_row == row_t'(EXT_ROW)),
        .symbol(word_data[8*lane+:8]),
        .next(next[lane])
    );
  end

  // hand a finished slice to the shadow and write it out while the next one runs
  always_ff @(posedge clk) begin
    if (slice_end) begin
      shadow <= next;
    end else if (load) begin
      shadow <= load_data;
    end else if (drain_active) begin
      for (int lane = 0; lane < SLICE_COLS - 1; lane++) begin
        shadow[lane] <= shadow[lane+1];
      end
    end
  end

  assign drain_last = drain_lane == ((drain_slice == LAST_SLICE) ? LAST_LANE_OF_BLOCK : LAST_LANE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_slice  <= '0;
      drain_lane   <= '0;
    end else begin
      if (slice_end) begin
        drain_active <= 1'b1;
        drain_slice  <= word_slice;
        drain_lane   <= '0;
      end else if (load) begin
        drain_active <= 1'b1;
        drain_slice  <= load_slice;
        drain_lane   <= '0;
      end else if (drain_active) begin
        drain_lane   <= drain_lane + 1'b1;
        drain_active <= !drain_last;
      end
    end
  end

  assign last_write = drain_active && drain_last && drain_slice == LAST_SLICE;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      written <= 1'b0;
    end else if (last_write) begin
      written <= 1'b1;
    end
  end

  assign write_valid = drain_active;
  assign write_col   = col_t'({drain_slice, drain_lane});
  assign write_data  = shadow[0];
  assign busy        = drain_active;

endmodule
