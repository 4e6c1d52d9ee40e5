// Track distributor

module sam_fmt_send
  import sam_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 mode_write,
           sam_wrow_if.sink                      wrow,
    output logic                                 wr_tvalid,
    input  logic                                 wr_tready,
    output word_t                                wr_tdata,
    output logic                 [         15:0] wr_tkeep,
    output logic                                 wr_tlast,
    output logic                 [  TUSER_W-1:0] wr_tuser,
           sam_bufport_if.client                 buf_wr,
           sam_bufport_if.client                 buf_rd,
    input  blk_t                                 cfg_wr_block,
    input  logic                                 cfg_wr_block_we,
    output blk_t                                 next_block,
    input  logic                 [NUM_SLOTS-1:0] free_map,
    output logic                                 alloc,
    output slot_t                                alloc_slot,
    output blk_t                                 alloc_block,
    output logic                                 last_valid,
    output slot_t                                last_slot,
    output host_flags_t                          last_flags,
    output logic                                 sent_valid,
    output slot_t                                sent_slot,
    output row_t                                 sent_row,
    output logic                                 sent_rewrite,
    input  logic                                 head_valid,
    input  slot_t                                head_slot,
    input  blk_t                                 head_block,
    input  row_t                                 head_row,
    input  logic                                 pop_allow,
    output logic                                 pop,
    output logic                 [NUM_SLOTS-1:0] reading,
    output logic                                 busy
);

  localparam int OUT_DEPTH = 4;
  localparam int CW = $clog2(OUT_DEPTH + 1);
  localparam int LAST_BEAT = BEATS_PER_ROW - 1;
  localparam logic [15:0] KEEP_LAST = 16'((1 << LAST_BEAT_BYTES) - 1);

  typedef struct packed {
    logic               valid;
    logic               from_read;
    logic               last;
    slot_t              slot;
    logic [TUSER_W-1:0] user;
    word_t              data;
  } beat_t;

  // block being written and row in progress
  logic            block_open;
  slot_t           block_slot;
  blk_t            block_number;
  logic            mid_row;
  logic            credit;
  logic   [CW-1:0] reserved;
  logic            issue;
  logic            new_fire;
  slot_t           lowest_free;
  logic            any_free;
  slot_t           row_slot;
  blk_t            row_block;

  // rewrite in progress
  logic            rewrite_active;
  slot_t           rewrite_slot;
  blk_t            rewrite_block;
  row_t            rewrite_row;
  slice_t          rewrite_slice;
  logic            read_fire;
  logic            boundary;

  // issue pipeline, matched to the buffer read latency
  beat_t           issue_beat;
  beat_t           pipe           [BUF_RD_LAT];
  beat_t           out_beat;

  // output queue
  beat_t           out_queue      [ OUT_DEPTH];
  logic   [   1:0] out_write;
  logic   [   1:0] out_read;
  logic   [CW-1:0] out_count;
  logic            out_fire;
  logic   [CW-1:0] reserved_hold;
  logic   [CW-1:0] reserved_issue;

  // lowest free slot
  always_comb begin
    lowest_free = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (free_map[slot]) begin
        lowest_free = slot_t'(slot);
      end
    end
  end
  assign any_free = free_map != '0;

  // Credit counts every beat issued and not yet sent, so the output queue never overflows.
  assign credit = reserved < CW'(OUT_DEPTH);
  assign boundary = !mid_row && !rewrite_active;

  // new row beats wait for queued rewrites at a row boundary
  assign wrow.ready = rst_n && mode_write && credit &&
      (mid_row || (!rewrite_active && !head_valid && (block_open || any_free)));
  assign new_fire = wrow.valid && wrow.ready;

  assign pop = rst_n && mode_write && boundary && head_valid && pop_allow;

  assign row_slot = block_open ? block_slot : lowest_free;
  assign row_block = block_open ? block_number : next_block;

  // block start and numbering
  assign alloc = new_fire && wrow.block_first;
  assign alloc_slot = lowest_free;
  assign alloc_block = next_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_block <= '0;
      block_open <= 1'b0;
      block_slot <= '0;
      block_number <= '0;
      mid_row <= 1'b0;
    end else begin
      if (cfg_wr_block_we) begin
        next_block <= cfg_wr_block;
      end else if (alloc) begin
        next_block <= next_block + 1'b1;
      end
      if (alloc) begin
        block_open   <= 1'b1;
        block_slot   <= lowest_free;
        block_number <= next_block;
      end else if (new_fire && wrow.block_last) begin
        block_open <= 1'b0;
      end
      if (new_fire) begin
        mid_row <= wrow.slice != slice_t'(LAST_BEAT);
      end
    end
  end

  // Write each new beat into its slot in the cycle after it is taken. The request leaves a
  // register, so the buffer's arbitration of the other ports does not wait for the encoder. The
  // buffer never refuses its ingest port, and the mode changes only once the formatter is idle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_wr.req_valid <= 1'b0;
    end else begin
      buf_wr.req_valid <= new_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (new_fire) begin
      buf_wr.req_slot  <= row_slot;
      buf_wr.req_slice <= wrow.slice;
      buf_wr.req_row   <= wrow.row;
      buf_wr.req_wdata <= wrow.data;
    end
  end

  assign buf_wr.req_write = 1'b1;

  assign last_valid = new_fire && wrow.block_last;
  assign last_slot = row_slot;
  assign last_flags = wrow.host_flags;

  // take the head of the rewrite queue and read its row back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rewrite_active <= 1'b0;
      rewrite_slice  <= '0;
    end else if (pop) begin
      rewrite_active <= 1'b1;
      rewrite_slice  <= '0;
    end else if (read_fire) begin
      rewrite_active <= rewrite_slice != slice_t'(LAST_BEAT);
      rewrite_slice  <= rewrite_slice + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      rewrite_slot  <= head_slot;
      rewrite_block <= head_block;
      rewrite_row   <= head_row;
    end
  end

  assign buf_rd.req_valid = rewrite_active && credit;
  assign buf_rd.req_write = 1'b0;
  assign buf_rd.req_slot = rewrite_slot;
  assign buf_rd.req_slice = rewrite_slice;
  assign buf_rd.req_row = rewrite_row;
  assign buf_rd.req_wdata = '0;
  assign read_fire = buf_rd.req_valid && buf_rd.req_ready;

  // one issued beat per cycle, new or read back
  assign issue = new_fire || read_fire;

  // Select the beat by rewrite_active rather than by read_fire, because the buffer's grant
  // arrives late. No new beat is taken during a rewrite, so a valid beat is the same either way.
  always_comb begin
    issue_beat.valid = issue;
    issue_beat.from_read = rewrite_active;
    if (rewrite_active) begin
      issue_beat.last = rewrite_slice == slice_t'(LAST_BEAT);
      issue_beat.slot = rewrite_slot;
      issue_beat.user = '0;
      issue_beat.user[TU_TRACK_LSB+:5] = rewrite_row[4:0];
      issue_beat.user[TU_ROW_LSB+:8] = rewrite_row;
      issue_beat.user[TU_BLOCK_LSB+:16] = rewrite_block;
      issue_beat.user[TU_FLAG_BIT] = 1'b1;
      issue_beat.data = '0;
    end else begin
      issue_beat.last = wrow.slice == slice_t'(LAST_BEAT);
      issue_beat.slot = row_slot;
      issue_beat.user = '0;
      issue_beat.user[TU_TRACK_LSB+:5] = wrow.row[4:0];
      issue_beat.user[TU_ROW_LSB+:8] = wrow.row;
      issue_beat.user[TU_BLOCK_LSB+:16] = row_block;
      issue_beat.user[TU_FLAG_BIT] = 1'b0;
      issue_beat.data = wrow.data;
    end
  end

  // Reset only the valid bits, and move the rest of each beat in every cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < BUF_RD_LAT; stage++) begin
        pipe[stage].valid <= 1'b0;
      end
    end else begin
      pipe[0].valid <= issue_beat.valid;
      for (int stage = 1; stage < BUF_RD_LAT; stage++) begin
        pipe[stage].valid <= pipe[stage-1].valid;
      end
    end

    pipe[0].from_read <= issue_beat.from_read;
    pipe[0].last <= issue_beat.last;
    pipe[0].slot <= issue_beat.slot;
    pipe[0].user <= issue_beat.user;
    if (issue_beat.valid && !issue_beat.from_read) begin
      pipe[0].data <= issue_beat.data;
    end
    for (int stage = 1; stage < BUF_RD_LAT; stage++) begin
      pipe[stage].from_read <= pipe[stage-1].from_read;
      pipe[stage].last <= pipe[stage-1].last;
      pipe[stage].slot <= pipe[stage-1].slot;
      pipe[stage].user <= pipe[stage-1].user;
      if (pipe[stage-1].valid && !pipe[stage-1].from_read) begin
        pipe[stage].data <= pipe[stage-1].data;
      end
    end
  end

  // the read data arrives in the last pipeline stage
  always_comb begin
    out_beat = pipe[BUF_RD_LAT-1];
    if (pipe[BUF_RD_LAT-1].from_read) begin
      out_beat.data = buf_rd.rsp_rdata;
    end
  end

  // slots with a rewrite read still in flight
  always_comb begin
    reading = '0;
    if (rewrite_active) begin
      reading[rewrite_slot] = 1'b1;
    end
    for (int stage = 0; stage < BUF_RD_LAT; stage++) begin
      if (pipe[stage].valid && pipe[stage].from_read) begin
        reading[pipe[stage].slot] = 1'b1;
      end
    end
  end

  // output queue
  assign out_fire = wr_tvalid && wr_tready;

  // Prepare both credit counts, so that the late grant only selects one.
  assign reserved_hold = reserved - CW'(out_fire);
  assign reserved_issue = reserved + CW'(!out_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_write <= '0;
      out_read  <= '0;
      out_count <= '0;
      reserved  <= '0;
    end else begin
      if (out_beat.valid) begin
        out_write <= out_write + 1'b1;
      end
      if (out_fire) begin
        out_read <= out_read + 1'b1;
      end
      out_count <= out_count + CW'(out_beat.valid) - CW'(out_fire);
      reserved  <= issue ? reserved_issue : reserved_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (out_beat.valid) begin
      out_queue[out_write] <= out_beat;
    end
  end

  // The count is reset, so the channel is quiet from the first edge in reset.
  assign wr_tvalid = out_count != '0;
  assign wr_tdata = out_queue[out_read].data;
  // Qualify TLAST with TVALID, because the queue entries are not reset.
  assign wr_tlast = wr_tvalid && out_queue[out_read].last;
  assign wr_tkeep = wr_tlast ? KEEP_LAST : 16'hffff;
  assign wr_tuser = out_queue[out_read].user;

  // row sent, at its last beat
  assign sent_valid = out_fire && wr_tlast;
  assign sent_slot = out_queue[out_read].slot;
  assign sent_row = wr_tuser[TU_ROW_LSB+:8];
  assign sent_rewrite = wr_tuser[TU_FLAG_BIT];

  assign busy = mid_row || rewrite_active || reserved != '0 || block_open || buf_wr.req_valid;

  logic unused_ready;
  assign unused_ready = buf_wr.req_ready;

endmodule
