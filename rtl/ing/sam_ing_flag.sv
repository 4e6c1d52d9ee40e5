// Row flag tables

module sam_ing_flag
  import sam_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // flag field of the read port
    input  logic               port_valid,
    input  lane_map_t          port_flags,
    output row_flags_t         row_flags,
    // kept row, in the cycle after its last beat
    input  logic               write_valid,
    input  slot_t              write_slot,
    input  row_t               write_row,
           sam_rflag_if.server rflag
);

  localparam int COLLECT_W = NUM_SLICES * SLICE_COLS;

  logic                       beat_valid;
  lane_map_t                  beat_flags;
  logic       [COLLECT_W-1:0] collect;
  logic       [NUM_SLOTS-1:0] ingest_hit;
  logic       [NUM_SLOTS-1:0] read_hit;
  logic       [NUM_SLOTS-1:0] port_hit;
  logic                       read_fire;
  logic                       port_fire;
  logic                       read_pending;
  logic       [NUM_SLOTS-1:0] read_select;
  row_flags_t                 table_rdata  [NUM_SLOTS];
  row_flags_t                 read_flags;

  // Register the field beside the row fields, with a valid of its own, so that the shift
  // enable loads nothing on the row decision path.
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

  // Shift the flags of every beat in from the top. After the 11 beats of a row, beat b sits
  // at bits 16b to 16b+15, and lane 15 of beat 10 falls off the 175 kept bits.
  always_ff @(posedge clk) begin
    if (beat_valid) begin
      collect <= {beat_flags, collect[COLLECT_W-1:SLICE_COLS]};
    end
  end

  assign row_flags = collect[NUM_COLS-1:0];

  // ingest writes win their table, reads and writes of the other tables go on
  assign rflag.rd_ready = rst_n && !(write_valid && write_slot == rflag.rd_slot);
  assign rflag.wr_ready = rst_n && !(write_valid && write_slot == rflag.wr_slot);
  assign read_fire = rflag.rd_valid && rflag.rd_ready;
  assign port_fire = rflag.wr_valid && rflag.wr_ready;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_table
    row_t       addr;
    row_flags_t wdata;

    assign ingest_hit[s] = write_valid && write_slot == slot_t'(s);
    assign read_hit[s]   = read_fire && rflag.rd_slot == slot_t'(s);
    assign port_hit[s]   = port_fire && rflag.wr_slot == slot_t'(s);

    always_comb begin
      if (ingest_hit[s]) begin
        addr  = write_row;
        wdata = row_flags;
      end else if (port_hit[s]) begin
        addr  = rflag.wr_row;
        wdata = rflag.wr_flags;
      end else begin
        addr  = rflag.rd_row;
        wdata = rflag.wr_flags;
      end
    end

    sam_ram_sp #(
        .DEPTH(NUM_ROWS),
        .WIDTH($bits(row_flags_t))
    ) u_ram (
        .clk(clk),
        .ce(ingest_hit[s] || port_hit[s] || read_hit[s]),
        .we(ingest_hit[s] || port_hit[s]),
        .addr(addr),
        .wdata(wdata),
        .rdata(table_rdata[s])
    );
  end

  // A table write follows its row's last beat by one cycle, and the close of the block is
  // reported at least six cycles after that, so busy only needs to cover the write cycle.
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

  logic unused_collect;
  assign unused_collect = ^collect[COLLECT_W-1:NUM_COLS];

endmodule
