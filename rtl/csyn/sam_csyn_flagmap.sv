// Column flag maps of the syndrome pass

module sam_csyn_flagmap
  import sam_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  logic        resume,
    input  slice_t      resume_slice,
    input  flag_count_t resume_count,
    input  logic        pause,
    input  logic        start_missing,
    input  row_map_t    missing,
    input  logic        start_take,
    input  row_map_t    take,
    output logic        rd_valid,
    input  logic        rd_ready,
    output row_t        rd_row,
    output slice_t      rd_slice,
    output logic        rd_going,
    output flag_idx_t   rd_word,
    output logic        rd_take,
    output logic        copy_read,
    input  logic        rsp_valid,
    input  flag_word_t  rsp_flags,
    input  logic        busy,
    output logic        copy_valid,
    output row_t        copy_row,
    output flag_idx_t   copy_word,
    output logic        write_valid,
    output col_t        write_col,
    output row_map_t    write_data,
    output logic        last_write,
    output logic        written,
    output flag_count_t count,
    output logic        quiet
);

  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);
  localparam lane_t LAST_LANE = lane_t'(SLICE_COLS - 1);
  localparam lane_t LAST_LANE_OF_BLOCK = lane_t'(LAST_BEAT_BYTES - 1);

  typedef struct packed {
    logic   missing;
    logic   take;
    slice_t slice;
    row_t   row;
  } tag_t;

  logic                             going;
  logic                             issue_missing;
  slice_t                           issue_slice;
  row_t                             next_row;
  logic                             step;

  logic      [    RFLAG_RD_LAT-1:0] tag_valid;
  tag_t                             tag           [RFLAG_RD_LAT];
  logic                             arrival_valid;
  tag_t                             arrival;
  lane_map_t                        lanes;
  logic                             slice_end;

  row_map_t                         map           [  SLICE_COLS];
  row_map_t                         shadow        [  SLICE_COLS];
  logic                             drain_active;
  slice_t                           drain_slice;
  lane_t                            drain_lane;
  logic                             drain_last;

  logic                             held_valid;
  lane_map_t                        held_lanes;
  logic      [$clog2(SLICE_COLS):0] held_ones;

  // Step through the block slice by slice like the buffer reads. A missing row steps without a
  // read, and no read of the slot goes out while ingest still has a flag write of it pending.
  assign rd_valid = going && !issue_missing && !busy && !pause;
  assign step = going && !pause && (issue_missing || (rd_valid && rd_ready));
  assign next_row = rd_row + 1'b1;
  assign rd_word = issue_slice[$bits(slice_t)-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      going       <= 1'b0;
      issue_slice <= '0;
      rd_row      <= '0;
    end else if (start) begin
      going       <= 1'b1;
      issue_slice <= '0;
      rd_row      <= '0;
    end else if (resume) begin
      going       <= 1'b1;
      issue_slice <= resume_slice;
      rd_row      <= '0;
    end else if (step) begin
      rd_row <= next_row;
      if (rd_row == row_t'(EXT_ROW)) begin
        issue_slice <= issue_slice + 1'b1;
        going       <= issue_slice != LAST_SLICE;
      end
    end
  end

  // look up the next row's missing and take bits a cycle ahead
  always_ff @(posedge clk) begin
    if (start || resume) begin
      issue_missing <= start_missing;
      rd_take       <= start_take;
    end else if (step) begin
      issue_missing <= missing[next_row];
      rd_take       <= take[next_row];
    end
  end

  // copy each flag word of a taken row once, from its read in the even slice
  assign copy_read = rd_valid && rd_take && !issue_slice[0];

  // track each step until its flags are due
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[RFLAG_RD_LAT-2:0], step};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= '{missing: issue_missing, take: rd_take, slice: issue_slice, row: rd_row};
    for (int i = 1; i < RFLAG_RD_LAT; i++) begin
      tag[i] <= tag[i-1];
    end
  end

  assign arrival_valid = tag_valid[RFLAG_RD_LAT-1];
  assign arrival = tag[RFLAG_RD_LAT-1];
  assign slice_end = arrival_valid && arrival.row == row_t'(EXT_ROW);
  assign copy_valid = arrival_valid && arrival.take && !arrival.missing && !arrival.slice[0];
  assign copy_row = arrival.row;
  assign copy_word = arrival.slice[$bits(slice_t)-1:1];

  // Take the slice's half of the word, none for a missing row. Ingest writes column 175 as
  // zero, so the last slice needs no mask.
  always_comb begin
    if (arrival.missing) begin
      lanes = '0;
    end else if (arrival.slice[0]) begin
      lanes = rsp_flags[SLICE_COLS+:SLICE_COLS];
    end else begin
      lanes = rsp_flags[0+:SLICE_COLS];
    end
  end

  // shift each row into its maps from the top, as rows arrive in order
  always_ff @(posedge clk) begin
    if (arrival_valid) begin
      for (int lane = 0; lane < SLICE_COLS; lane++) begin
        map[lane] <= {lanes[lane], map[lane][NUM_ROWS-1:1]};
      end
    end
  end

  // hand a finished slice to the shadow and write it out while the next one runs
  always_ff @(posedge clk) begin
    if (slice_end) begin
      for (int lane = 0; lane < SLICE_COLS; lane++) begin
        shadow[lane] <= {lanes[lane], map[lane][NUM_ROWS-1:1]};
      end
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
    end else if (slice_end) begin
      drain_active <= 1'b1;
      drain_slice  <= arrival.slice;
      drain_lane   <= '0;
    end else if (drain_active) begin
      drain_lane   <= drain_lane + 1'b1;
      drain_active <= !drain_last;
    end
  end

  assign write_valid = drain_active;
  assign write_col   = col_t'({drain_slice, drain_lane});
  assign write_data  = shadow[0];
  assign last_write  = drain_active && drain_last && drain_slice == LAST_SLICE;

  always_ff @(posedge clk) begin
    if (!rst_n || start || resume) begin
      written <= 1'b0;
    end else if (last_write) begin
      written <= 1'b1;
    end
  end

  // count the flagged bytes a cycle behind the maps
  always_ff @(posedge clk) begin
    if (!rst_n || start || resume) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= arrival_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arrival_valid) begin
      held_lanes <= lanes;
    end
  end

  assign held_ones = ($clog2(SLICE_COLS) + 1)'($countones(held_lanes));

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      count <= '0;
    end else if (resume) begin
      count <= resume_count;
    end else if (held_valid) begin
      count <= count + flag_count_t'(held_ones);
    end
  end

  assign rd_slice = issue_slice;
  assign rd_going = going;
  assign quiet = tag_valid == '0 && !drain_active && !held_valid;

  logic unused_response;
  assign unused_response = rsp_valid;

endmodule
