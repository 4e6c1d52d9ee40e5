// Sparse pass after a hand-over

module sam_csyn_sparse
  import sam_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  row_map_t                     start_missing,
    input  logic        [FLAG_WORDS-1:0] start_mask   [NUM_ROWS],
    input  logic                         busy,
    output logic                         zero_valid,
    input  logic                         zero_ready,
    output slice_t                       zero_slice,
    output row_t                         zero_row,
    output logic                         rd_valid,
    input  logic                         rd_ready,
    output row_t                         rd_row,
    output flag_idx_t                    rd_word,
    input  flag_word_t                   rsp_flags,
    output logic                         write_valid,
    output col_t                         write_col,
    output row_map_t                     write_data,
    output logic                         done,
    output flag_count_t                  count
);

  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);
  localparam lane_t LAST_LANE = lane_t'(SLICE_COLS - 1);
  localparam lane_t LAST_LANE_OF_BLOCK = lane_t'(LAST_BEAT_BYTES - 1);
  localparam flag_idx_t LAST_WORD = flag_idx_t'(FLAG_WORDS - 1);
  localparam int ONES_W = $clog2(FLAG_WORD_W) + 1;
  localparam int ROW_GROUPS = 16;
  localparam int GROUP_ROWS = NUM_ROWS / ROW_GROUPS;
  localparam int ROW_GROUP_W = $clog2(ROW_GROUPS);
  localparam int GROUP_ROW_W = $clog2(GROUP_ROWS);

  typedef enum logic [1:0] {
    FLAG_IDLE,
    FLAG_LOAD,
    FLAG_READ,
    FLAG_WRITE
  } flag_state_e;

  logic                           zero_any;
  logic                           zero_busy;
  logic                           zero_pop;
  logic                           zero_fire;
  logic        [ ROW_GROUP_W-1:0] zero_group;
  logic        [ GROUP_ROW_W-1:0] zero_bit;

  flag_state_e                    state;
  row_map_t                       start_rows     [    FLAG_WORDS];
  row_map_t                       word_rows      [1:FLAG_WORDS-1];
  flag_idx_t                      word;
  logic                           word_step;
  logic                           scan_load;
  row_map_t                       scan_map;
  row_map_t                       next_rows;
  logic                           scan_ahead;
  logic                           scan_valid;
  logic                           scan_busy;
  logic        [ ROW_GROUP_W-1:0] scan_group;
  logic        [ GROUP_ROW_W-1:0] scan_bit;
  logic                           rows_pending;
  logic                           read_fire;
  logic        [RFLAG_RD_LAT-1:0] tag_valid;
  row_t                           tag_row        [  RFLAG_RD_LAT];
  logic                           arrival_valid;
  row_t                           arrival_row;
  flag_word_t                     arrival_flags;
  logic        [             1:0] arrival_halves;
  logic        [             1:0] flagged;
  logic        [             1:0] flagged_next;
  logic                           reads_end;
  row_map_t                       map            [   FLAG_WORD_W];
  logic                           half;
  lane_t                          lane;
  slice_t                         write_slice;
  logic                           write_last;
  logic                           held_valid;
  logic        [      ONES_W-1:0] held_ones;

  // Zero writes, eleven per missing row, lowest row first. A pipelined scan in groups of 16 rows
  // gives the rows from registers, its first one three cycles after the start.
  sam_seq_ffs #(
      .GROUPS(ROW_GROUPS),
      .GROUP_BITS(GROUP_ROWS)
  ) u_zero_scan (
      .clk(clk),
      .rst_n(rst_n),
      .load(start),
      .load_map(start_missing),
      .out_ready(zero_pop),
      .out_valid(zero_any),
      .out_group(zero_group),
      .out_bit(zero_bit),
      .busy(zero_busy)
  );

  assign zero_valid = zero_any;
  assign zero_fire  = zero_valid && zero_ready;
  assign zero_pop   = zero_fire && zero_slice == LAST_SLICE;
  assign zero_row   = row_t'({zero_group, zero_bit});

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      zero_slice <= '0;
    end else if (zero_fire) begin
      zero_slice <= (zero_slice == LAST_SLICE) ? '0 : zero_slice + 1'b1;
    end
  end

  // rows to read for each flag word, never a missing one
  always_comb begin
    for (int k = 0; k < FLAG_WORDS; k++) begin
      for (int r = 0; r < NUM_ROWS; r++) begin
        start_rows[k][r] = start_mask[r][k] && !start_missing[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int k = 1; k < FLAG_WORDS; k++) begin
        word_rows[k] <= start_rows[k];
      end
    end
  end

  // Visit the flag words in order. Each word's rows are read one per cycle, then the maps of
  // each of its two slices that holds a flag are written out.
  assign rd_valid = state == FLAG_READ && !scan_ahead && scan_valid && !busy;
  assign rd_row = row_t'({scan_group, scan_bit});
  assign rd_word = word;
  assign read_fire = rd_valid && rd_ready;
  assign rows_pending = !scan_ahead && scan_busy;
  assign reads_end = state == FLAG_READ && !rows_pending && tag_valid[RFLAG_RD_LAT-2:0] == '0;

  assign write_slice = slice_t'({word, half});
  assign write_last = lane == ((write_slice == LAST_SLICE) ? LAST_LANE_OF_BLOCK : LAST_LANE);

  always_comb begin
    word_step = 1'b0;
    if (state == FLAG_READ) begin
      word_step = reads_end && flagged_next == '0;
    end else if (state == FLAG_WRITE) begin
      word_step = write_last && !(!half && flagged[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FLAG_IDLE;
      word  <= '0;
      half  <= 1'b0;
      lane  <= '0;
    end else if (start) begin
      state <= FLAG_LOAD;
      word  <= '0;
    end else begin
      case (state)
        FLAG_LOAD: state <= FLAG_READ;
        FLAG_READ: begin
          if (reads_end) begin
            half <= !flagged_next[0];
            lane <= '0;
            if (flagged_next != '0) begin
              state <= FLAG_WRITE;
            end
          end
        end
        FLAG_WRITE: begin
          lane <= lane + 1'b1;
          if (write_last) begin
            lane <= '0;
            if (!half && flagged[1]) begin
              half <= 1'b1;
            end
          end
        end
        default:   state <= FLAG_IDLE;
      endcase
      if (word_step) begin
        state <= (word == LAST_WORD) ? FLAG_IDLE : FLAG_LOAD;
        word  <= word + 1'b1;
      end
    end
  end

  // Load the scan of the next word as soon as the current word has issued its last read, so
  // that its first row is ready when the word's reads begin. The first word is loaded at the
  // start.
  always_comb begin
    next_rows = '0;
    for (int k = 1; k < FLAG_WORDS; k++) begin
      if (word == flag_idx_t'(k - 1)) begin
        next_rows = word_rows[k];
      end
    end
  end

  assign scan_load = start || (state != FLAG_IDLE && word != LAST_WORD && !scan_ahead && !scan_busy);
  assign scan_map = start ? start_rows[0] : next_rows;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      scan_ahead <= 1'b0;
    end else if (word_step) begin
      scan_ahead <= 1'b0;
    end else if (scan_load) begin
      scan_ahead <= 1'b1;
    end
  end

  sam_seq_ffs #(
      .GROUPS(ROW_GROUPS),
      .GROUP_BITS(GROUP_ROWS)
  ) u_read_scan (
      .clk(clk),
      .rst_n(rst_n),
      .load(scan_load),
      .load_map(scan_map),
      .out_ready(read_fire),
      .out_valid(scan_valid),
      .out_group(scan_group),
      .out_bit(scan_bit),
      .busy(scan_busy)
  );

  // track each read until its flags are due
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[RFLAG_RD_LAT-2:0], read_fire};
    end
  end

  always_ff @(posedge clk) begin
    tag_row[0] <= rd_row;
    for (int i = 1; i < RFLAG_RD_LAT; i++) begin
      tag_row[i] <= tag_row[i-1];
    end
  end

  // Drop the upper half of the last word, which holds no slice.
  assign arrival_valid = tag_valid[RFLAG_RD_LAT-1];
  assign arrival_row = tag_row[RFLAG_RD_LAT-1];
  assign arrival_flags = (word == LAST_WORD) ? {{SLICE_COLS{1'b0}}, rsp_flags[0+:SLICE_COLS]} :
      rsp_flags;
  assign arrival_halves = arrival_valid ? {|arrival_flags[SLICE_COLS+:SLICE_COLS],
                                           |arrival_flags[0+:SLICE_COLS]} : 2'b00;
  assign flagged_next = flagged | arrival_halves;

  // set each read row's bit in the 32 column maps of the word
  always_ff @(posedge clk) begin
    if (state == FLAG_LOAD) begin
      flagged <= '0;
      for (int bit_index = 0; bit_index < FLAG_WORD_W; bit_index++) begin
        map[bit_index] <= '0;
      end
    end else begin
      flagged <= flagged_next;
      if (arrival_valid) begin
        for (int bit_index = 0; bit_index < FLAG_WORD_W; bit_index++) begin
          map[bit_index][arrival_row] <= arrival_flags[bit_index];
        end
      end
    end
  end

  assign write_valid = state == FLAG_WRITE;
  assign write_col   = col_t'({write_slice, lane});
  assign write_data  = map[{half, lane}];

  // count the flag bits a cycle behind the maps
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= arrival_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arrival_valid) begin
      held_ones <= ONES_W'($countones(arrival_flags));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      count <= '0;
    end else if (held_valid) begin
      count <= count + flag_count_t'(held_ones);
    end
  end

  assign done = !zero_busy && state == FLAG_IDLE && !held_valid;

endmodule
