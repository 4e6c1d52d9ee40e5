// Column syndrome pass

module sam_csyn_pass
  import sam_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start_valid,
    output logic                 start_ready,
    input  slot_t                start_slot,
    input  bank_t                start_bank,
    input  row_map_t             start_missing,
           sam_bufport_if.client buf_port,
    output logic                 write_valid,
    output bank_t                write_bank,
    output col_t                 write_col,
    output csyn_vec_t            write_data,
    output logic                 done,
    output bank_t                done_bank
);

  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);
  localparam lane_t LAST_LANE = lane_t'(SLICE_COLS - 1);
  localparam lane_t LAST_LANE_OF_BLOCK = lane_t'(LAST_BEAT_BYTES - 1);

  typedef struct packed {
    logic   missing;
    slice_t slice;
    row_t   row;
  } tag_t;

  logic                       busy;
  slot_t                      slot;
  row_map_t                   missing;
  slice_t                     issue_slice;
  row_t                       issue_row;
  logic                       issue_done;
  logic                       issue_missing;
  row_t                       next_row;
  logic                       request_fire;

  logic      [BUF_RD_LAT-1:0] tag_valid;
  tag_t                       tag           [BUF_RD_LAT];
  logic                       arrival_valid;
  tag_t                       arrival;
  word_t                      word;
  logic                       slice_end;
  csyn_vec_t                  next          [SLICE_COLS];

  csyn_vec_t                  shadow        [SLICE_COLS];
  logic                       drain_active;
  slice_t                     drain_slice;
  lane_t                      drain_lane;
  logic                       drain_last;

  // start one pass at a time
  assign start_ready = rst_n && !busy;

  // requests, slice-major, zero writes for missing rows
  assign buf_port.req_valid = rst_n && busy && !issue_done;
  assign buf_port.req_write = issue_missing;
  assign buf_port.req_slot = slot;
  assign buf_port.req_slice = issue_slice;
  assign buf_port.req_row = issue_row;
  assign buf_port.req_wdata = '0;
  assign request_fire = buf_port.req_valid && buf_port.req_ready;
  assign next_row = issue_row + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      issue_done <= 1'b0;
      issue_slice <= '0;
      issue_row <= '0;
    end else begin
      if (start_valid && start_ready) begin
        busy <= 1'b1;
        issue_done <= 1'b0;
        issue_slice <= '0;
        issue_row <= '0;
      end else if (request_fire) begin
        issue_row <= next_row;
        if (issue_row == row_t'(EXT_ROW)) begin
          issue_slice <= issue_slice + 1'b1;
          issue_done  <= issue_slice == LAST_SLICE;
        end
      end
      if (done) begin
        busy <= 1'b0;
      end
    end
  end

  // look up the next row's missing bit a cycle ahead
  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      slot <= start_slot;
      write_bank <= start_bank;
      missing <= start_missing;
      issue_missing <= start_missing[0];
    end else if (request_fire) begin
      issue_missing <= missing[next_row];
    end
  end

  // track each request until its word is due
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[BUF_RD_LAT-2:0], request_fire};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= '{missing: buf_port.req_write, slice: issue_slice, row: issue_row};
    for (int i = 1; i < BUF_RD_LAT; i++) begin
      tag[i] <= tag[i-1];
    end
  end

  assign arrival_valid = tag_valid[BUF_RD_LAT-1];
  assign arrival = tag[BUF_RD_LAT-1];
  assign word = arrival.missing ? '0 : buf_port.rsp_rdata;
  assign slice_end = arrival_valid && arrival.row == row_t'(EXT_ROW);

  // sixteen column accumulators
  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_column
    sam_csyn_horner u_horner (
        .clk(clk),
        .load(arrival_valid),
        .first(arrival.row == '0),
        .extension(arrival.row == row_t'(EXT_ROW)),
        .symbol(word[8*lane+:8]),
        .next(next[lane])
    );
  end

  // hand a finished slice to the shadow and write it out while the next one runs
  always_ff @(posedge clk) begin
    if (slice_end) begin
      shadow <= next;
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
      drain_slice <= '0;
      drain_lane <= '0;
      done <= 1'b0;
    end else begin
      done <= drain_active && drain_last && drain_slice == LAST_SLICE;
      if (slice_end) begin
        drain_active <= 1'b1;
        drain_slice  <= arrival.slice;
        drain_lane   <= '0;
      end else if (drain_active) begin
        drain_lane   <= drain_lane + 1'b1;
        drain_active <= !drain_last;
      end
    end
  end

  assign write_valid = drain_active;
  assign write_col   = col_t'({drain_slice, drain_lane});
  assign write_data  = shadow[0];
  assign done_bank   = write_bank;

  logic unused_response;
  assign unused_response = buf_port.rsp_valid;

endmodule
