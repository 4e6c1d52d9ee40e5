// Write-mode encoder

module sam_enc
  import sam_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      hin_tvalid,
    output logic                      hin_tready,
    input  word_t                     hin_tdata,
    input  logic               [15:0] hin_tkeep,
    input  logic                      hin_tlast,
           sam_cfg_if.sink            cfg,
           sam_wrow_if.source         wrow,
           sam_stat_if.encoder        stat
);

  localparam int RING_SLOTS = 3;
  localparam int LEVEL_W = $clog2(RING_SLOTS * SLICE_COLS + 1);
  localparam int TAIL_BYTES = NUM_DATA_COLS - (NUM_SLICES - 1) * SLICE_COLS;
  localparam int LANE_W = NUM_CSYN * 8;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);
  localparam row_t LAST_ROW = row_t'(NUM_ROWS - 1);

  typedef logic [SLICE_COLS-1:0][LANE_W-1:0] slice_state_t;

  // row class, decoded at issue to keep it off the column update
  typedef struct packed {
    logic first_row;
    logic data_row;
    logic ext_row;
    logic tail;
  } place_t;

  typedef struct packed {
    word_t       data;
    row_t        row;
    slice_t      slice;
    logic        block_first;
    logic        block_last;
    host_flags_t host_flags;
  } beat_t;

  // intake
  logic [LEVEL_W-1:0] level;
  word_t head;
  host_flags_t block_flags;
  logic intake_busy;

  // issue
  row_t row;
  slice_t slice;
  logic data_row;
  logic tail;
  logic have_data;
  logic have_credit;
  logic bank_busy;
  logic issue;
  place_t place;

  // pipeline
  logic s1_valid;
  row_t s1_row;
  slice_t s1_slice;
  word_t s1_data;
  host_flags_t s1_flags;
  place_t s1_place;
  word_t s1_coded;

  logic s2_valid;
  row_t s2_row;
  slice_t s2_slice;
  word_t s2_coded;
  host_flags_t s2_flags;
  place_t s2_place;
  slice_state_t s2_state;
  slice_state_t read_state;
  word_t s2_out;
  slice_state_t s2_next;

  logic s3_valid;
  logic s3_write;
  slice_t s3_slice;
  slice_state_t s3_state;

  beat_t push_beat;
  beat_t head_beat;
  logic queue_valid;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic wrow_fire;

  sam_enc_pack #(
      .RING_SLOTS(RING_SLOTS)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .mode_write(cfg.mode_write),
      .mode_pending(cfg.mode_pending),
      .hin_tvalid(hin_tvalid),
      .hin_tready(hin_tready),
      .hin_tdata(hin_tdata),
      .hin_tkeep(hin_tkeep),
      .hin_tlast(hin_tlast),
      .take(issue && data_row),
      .take_tail(tail),
      .level(level),
      .head(head),
      .block_flags(block_flags),
      .busy(intake_busy)
  );

  // Issue one slice per cycle when its bytes are in, the queue has room for everything in flight,
  // and the slice's bank is not being written back. The write lands three cycles after the issue,
  // which costs one bubble per row: slice 0 would meet the write of slice 8.
  assign data_row = row < row_t'(NUM_DATA_ROWS);
  assign tail = slice == LAST_SLICE;
  assign have_data = !data_row || (level >= LEVEL_W'(tail ? TAIL_BYTES : SLICE_COLS));
  assign have_credit = (queue_count + QUEUE_COUNT_W'(s1_valid) + QUEUE_COUNT_W'(s2_valid))
                       < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign bank_busy = s3_valid && (s3_slice[0] == slice[0]);
  assign issue = rst_n && have_data && have_credit && !bank_busy;

  assign place.first_row = row == '0;
  assign place.data_row = data_row;
  assign place.ext_row = row == LAST_ROW;
  assign place.tail = tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row   <= '0;
      slice <= '0;
    end else if (issue) begin
      if (tail) begin
        slice <= '0;
        row   <= row + row_t'(1);
      end else begin
        slice <= slice + slice_t'(1);
      end
    end
  end

  // stage 1, state read and row parity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_row   <= row;
      s1_slice <= slice;
      s1_data  <= head;
      s1_flags <= (place.ext_row && tail) ? block_flags : '0;
      s1_place <= place;
    end
  end

  sam_enc_state u_state (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(issue && !place.first_row),
      .read_slice(slice),
      .write_en(s3_write),
      .write_slice(s3_slice),
      .write_data(s3_state),
      .read_data(read_state)
  );

  sam_enc_c1 u_c1 (
      .clk  (clk),
      .valid(s1_valid && s1_place.data_row),
      .slice(s1_slice),
      .data (s1_data),
      .coded(s1_coded)
  );

  // stage 2, column update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_row   <= s1_row;
      s2_slice <= s1_slice;
      s2_coded <= s1_coded;
      s2_flags <= s1_flags;
      s2_place <= s1_place;
      s2_state <= read_state;
    end
  end

  sam_enc_c2 u_c2 (
      .first_row(s2_place.first_row),
      .data_row(s2_place.data_row),
      .ext_row(s2_place.ext_row),
      .tail(s2_place.tail),
      .coded(s2_coded),
      .state(s2_state),
      .out(s2_out),
      .next_state(s2_next)
  );

  // stage 3, write back; row 255 leaves nothing for the next block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_write <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_write <= s2_valid && !s2_place.ext_row;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_slice <= s2_slice;
      s3_state <= s2_next;
    end
  end

  // output queue
  assign push_beat.data = s2_out;
  assign push_beat.row = s2_row;
  assign push_beat.slice = s2_slice;
  assign push_beat.block_first = s2_place.first_row && s2_slice == '0;
  assign push_beat.block_last = s2_place.ext_row && s2_place.tail;
  assign push_beat.host_flags = s2_flags;

  assign wrow_fire = queue_valid && wrow.ready;

  sam_enc_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(s2_valid),
      .push_data(push_beat),
      .pop(wrow_fire),
      .valid(queue_valid),
      .head(head_beat),
      .count(queue_count)
  );

  assign wrow.valid = queue_valid;
  assign wrow.data = head_beat.data;
  assign wrow.row = head_beat.row;
  assign wrow.slice = head_beat.slice;
  assign wrow.block_first = head_beat.block_first;
  assign wrow.block_last = head_beat.block_last;
  assign wrow.host_flags = head_beat.host_flags;

  // status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.host_err <= 1'b0;
    end else begin
      stat.host_err <= wrow_fire && head_beat.block_last && (head_beat.host_flags != '0);
    end
  end

  assign stat.enc_idle = !intake_busy && level == '0 && row == '0 && slice == '0 && !s1_valid
                         && !s2_valid && !s3_valid && !queue_valid;

  logic unused_cfg;
  assign unused_cfg = ^{cfg.cap, cfg.deadline, cfg.vote_thr, cfg.dtd_window, cfg.dtd_dead_thr,
                        cfg.dtd_live_thr, cfg.flush, cfg.dtd_restart, cfg.wr_block,
                        cfg.wr_block_we, cfg.retry_limit, cfg.vfy_timeout, cfg.hold_cycles};

endmodule
