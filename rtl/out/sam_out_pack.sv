// Drain reader and byte packer

module sam_out_pack
  import sam_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  slot_t                       slot,
    output logic                        done,
           sam_bufport_if.client        buf_port,
    output logic                        hout_tvalid,
    input  logic                        hout_tready,
    output word_t                       hout_tdata,
    output logic                 [15:0] hout_tkeep,
    output logic                        hout_tlast
);

  localparam int FIFO_DEPTH = 8;
  localparam int FW = $clog2(FIFO_DEPTH);
  localparam int LAST_SLICE = NUM_SLICES - 1;
  localparam int SHORT_BYTES = NUM_DATA_COLS - LAST_SLICE * SLICE_COLS;

  typedef struct packed {
    logic  last;
    word_t data;
  } beat_t;

  // request side
  logic                    reading;
  slot_t                   read_slot;
  row_t                    read_row;
  slice_t                  read_slice;
  logic                    request_fire;
  logic   [           3:0] in_flight;
  logic   [BUF_RD_LAT-1:0] pending_valid;
  logic   [BUF_RD_LAT-1:0] pending_short;

  // response and packer
  logic                    word_valid;
  logic                    word_short;
  word_t                   word_data;
  logic   [           3:0] level;
  word_t                   held;
  logic   [         255:0] merged;
  logic   [           4:0] total;
  logic                    beat_push;
  logic   [          11:0] beat_count;

  // beat FIFO
  beat_t                   fifo          [FIFO_DEPTH];
  logic   [        FW-1:0] fifo_write;
  logic   [        FW-1:0] fifo_read;
  logic   [          FW:0] fifo_count;
  logic                    fifo_pop;
  logic                    hout_fire;

  // read rows 0 to 223, slices 0 to 10, while the FIFO has room for every answer
  assign buf_port.req_valid = reading && (32'(fifo_count) + 32'(in_flight) < FIFO_DEPTH);
  assign buf_port.req_write = 1'b0;
  assign buf_port.req_slot = read_slot;
  assign buf_port.req_slice = read_slice;
  assign buf_port.req_row = read_row;
  assign buf_port.req_wdata = '0;
  assign request_fire = buf_port.req_valid && buf_port.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading    <= 1'b0;
      read_slot  <= '0;
      read_row   <= '0;
      read_slice <= '0;
    end else if (start) begin
      reading    <= 1'b1;
      read_slot  <= slot;
      read_row   <= '0;
      read_slice <= '0;
    end else if (request_fire) begin
      if (read_slice == slice_t'(LAST_SLICE)) begin
        read_slice <= '0;
        read_row   <= read_row + 8'd1;
        if (read_row == row_t'(NUM_DATA_ROWS - 1)) begin
          reading <= 1'b0;
        end
      end else begin
        read_slice <= read_slice + 4'd1;
      end
    end
  end

  // the buffer answers after exactly BUF_RD_LAT cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
      pending_short <= '0;
      in_flight     <= '0;
    end else begin
      pending_valid <= {pending_valid[BUF_RD_LAT-2:0], request_fire};
      pending_short <= {pending_short[BUF_RD_LAT-2:0], read_slice == slice_t'(LAST_SLICE)};
      in_flight     <= in_flight + 4'(request_fire) - 4'(word_valid);
    end
  end

  // register the answer, keeping columns 0 to 172 only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= pending_valid[BUF_RD_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    if (pending_valid[BUF_RD_LAT-1]) begin
      word_short <= pending_short[BUF_RD_LAT-1];
      word_data  <= buf_port.rsp_rdata;
      if (pending_short[BUF_RD_LAT-1]) begin
        word_data[127:8*SHORT_BYTES] <= '0;
      end
    end
  end

  // append the word after the bytes held and emit a beat once 16 are in
  assign merged = {128'b0, held} | ({128'b0, word_data} << {level, 3'b000});
  assign total = {1'b0, level} + (word_short ? 5'(SHORT_BYTES) : 5'd16);
  assign beat_push = word_valid && total[4];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      level      <= '0;
      held       <= '0;
      beat_count <= '0;
    end else if (word_valid) begin
      level <= total[3:0];
      held  <= total[4] ? merged[255:128] : merged[127:0];
      if (beat_push) begin
        beat_count <= beat_count + 12'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push) begin
      fifo[fifo_write] <= '{last: (beat_count == 12'(HOST_BEATS - 1)), data: merged[127:0]};
    end
  end

  // FIFO into the output register
  assign hout_fire = hout_tvalid && hout_tready;
  assign fifo_pop  = (fifo_count != '0) && (!hout_tvalid || hout_tready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write <= '0;
      fifo_read  <= '0;
      fifo_count <= '0;
    end else begin
      if (beat_push) begin
        fifo_write <= fifo_write + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read <= fifo_read + 1'b1;
      end
      fifo_count <= fifo_count + (FW + 1)'(beat_push) - (FW + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hout_tvalid <= 1'b0;
      hout_tdata  <= '0;
      hout_tlast  <= 1'b0;
    end else if (fifo_pop) begin
      hout_tvalid <= 1'b1;
      hout_tdata  <= fifo[fifo_read].data;
      hout_tlast  <= fifo[fifo_read].last;
    end else if (hout_fire) begin
      hout_tvalid <= 1'b0;
    end
  end

  assign hout_tkeep = {16{hout_tvalid}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= hout_fire && hout_tlast;
    end
  end

  logic unused_rsp;
  assign unused_rsp = buf_port.rsp_valid;

endmodule
