// Row flag tables

module sam_ing_flag
  import sam_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // flag field of the read port
    input  logic               port_valid,
    input  lane_map_t          port_flags,
    // place of the handled beat in its row
    input  logic               beat_odd,
    input  logic               beat_last,
    output flag_word_t         pair_flags,
    output lane_map_t          held_flags,
    // ingest write of a word, in the cycle after its beat
    input  logic               write_valid,
    input  slot_t              write_slot,
    input  row_t               write_row,
    input  flag_idx_t          write_word,
           sam_rflag_if.server rflag
);

  localparam int ADDR_W = $clog2(FLAG_RAM_DEPTH);
  localparam lane_map_t LAST_LANES = lane_map_t'((1 << LAST_BEAT_BYTES) - 1);

  typedef logic [ADDR_W-1:0] addr_t;

  logic                       beat_valid;
  lane_map_t                  beat_flags;
  logic       [NUM_SLOTS-1:0] ingest_hit;
  logic       [NUM_SLOTS-1:0] read_hit;
  logic       [NUM_SLOTS-1:0] port_hit;
  logic                       read_fire;
  logic                       port_fire;
  logic                       read_pending;
  logic       [NUM_SLOTS-1:0] read_select;
  flag_word_t                 table_rdata  [NUM_SLOTS];
  flag_word_t                 read_flags;

  // Register the field beside the row fields, with a valid of its own, so that the pair
  // register loads nothing on the row decision path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= port_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (port_valid) begin
      beat_flags <= port_flags;
    end
  end

  assign held_flags = beat_flags;

  // Pair beats 2k and 2k+1 into word k. Beat 10 starts word 5 alone, without lane 15.
  always_ff @(posedge clk) begin
    if (beat_valid) begin
      if (beat_odd) begin
        pair_flags <= {beat_flags, pair_flags[SLICE_COLS-1:0]};
      end else if (beat_last) begin
        pair_flags <= {{SLICE_COLS{1'b0}}, beat_flags & LAST_LANES};
      end else begin
        pair_flags <= {{SLICE_COLS{1'b0}}, beat_flags};
      end
    end
  end

  // ingest writes win their table, reads and writes of the other tables go on
  assign rflag.rd_ready = rst_n && !(write_valid && write_slot == rflag.rd_slot);
  assign rflag.wr_ready = rst_n && !(write_valid && write_slot == rflag.wr_slot);
  assign read_fire = rflag.rd_valid && rflag.rd_ready;
  assign port_fire = rflag.wr_valid && rflag.wr_ready;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_table
    addr_t      addr;
    flag_word_t wdata;

    assign ingest_hit[s] = write_valid && write_slot == slot_t'(s);
    assign read_hit[s]   = read_fire && rflag.rd_slot == slot_t'(s);
    assign port_hit[s]   = port_fire && rflag.wr_slot == slot_t'(s);

    always_comb begin
      if (ingest_hit[s]) begin
        addr  = addr_t'({write_row, write_word});
        wdata = pair_flags;
      end else if (port_hit[s]) begin
        addr  = addr_t'({rflag.wr_row, rflag.wr_word});
        wdata = rflag.wr_flags;
      end else begin
        addr  = addr_t'({rflag.rd_row, rflag.rd_word});
        wdata = rflag.wr_flags;
      end
    end

    sam_ram_sp #(
        .DEPTH(FLAG_RAM_DEPTH),
        .WIDTH(FLAG_WORD_W)
    ) u_ram (
        .clk(clk),
        .ce(ingest_hit[s] || port_hit[s] || read_hit[s]),
        .we(ingest_hit[s] || port_hit[s]),
        .addr(addr),
        .wdata(wdata),
        .rdata(table_rdata[s])
    );
  end

  // A word write follows its beat by one cycle, and the close of the block is reported at least
  // six cycles after the last beat, so busy only needs to cover the write cycle.
  assign rflag.wr_busy = ingest_hit;

  // answer RFLAG_RD_LAT cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending    <= 1'b0;
      rflag.rsp_valid <= 1'b0;
    end else begin
      read_pending    <= read_fire;
      rflag.rsp_valid <= read_pending;
    end
  end

  // select the table by its one-hot hit, so no slot code reads past the six tables
  always_comb begin
    read_flags = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      read_flags |= read_select[s] ? table_rdata[s] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_select <= read_hit;
    end
    if (read_pending) begin
      rflag.rsp_flags <= read_flags;
    end
  end

endmodule
