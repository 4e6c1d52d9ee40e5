// Host intake and row packing

module sam_enc_pack
  import sam_pkg::*;
#(
    parameter int RING_SLOTS = 3,
    localparam int RING_BYTES = RING_SLOTS * SLICE_COLS,
    localparam int LEVEL_W = $clog2(RING_BYTES + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      mode_write,
    input  logic                      mode_pending,
    input  logic                      hin_tvalid,
    output logic                      hin_tready,
    input  word_t                     hin_tdata,
    input  logic        [       15:0] hin_tkeep,
    input  logic                      hin_tlast,
    input  logic                      take,
    input  logic                      take_tail,
    output logic        [LEVEL_W-1:0] level,
    output word_t                     head,
    output host_flags_t               block_flags,
    output logic                      busy
);

  localparam int TAIL_BYTES = NUM_DATA_COLS - (NUM_SLICES - 1) * SLICE_COLS;
  localparam int BEAT_W = $clog2(HOST_BEATS);
  localparam int SLOT_W = $clog2(RING_SLOTS);
  localparam int PTR_W = $clog2(RING_BYTES);

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [PTR_W-1:0] ptr_t;

  gf_t         [RING_BYTES-1:0] ring;
  logic        [    SLOT_W-1:0] write_slot;
  ptr_t                         read_ptr;
  logic                         room;
  logic        [    BEAT_W-1:0] beat;
  logic                         filling;
  host_flags_t                  flags;

  level_t                       take_bytes;
  level_t                       level_next;
  logic        [       PTR_W:0] read_sum;
  logic                         host_fire;
  logic                         push;
  logic                         last_beat;
  gf_t         [SLICE_COLS-1:0] push_bytes;
  host_flags_t                  beat_flags;

  // A beat is taken only while a whole slot is free whatever this cycle's take, which keeps
  // hin_tready off the issue logic. Three slots of 16 bytes keep the rows fed at that rule.
  assign hin_tready = rst_n && mode_write && !filling && room && !(beat == '0 && mode_pending);
  assign host_fire = hin_tvalid && hin_tready;
  assign push = host_fire || (filling && room);
  assign last_beat = beat == BEAT_W'(HOST_BEATS - 1);

  assign take_bytes = !take ? level_t'(0) : take_tail ? level_t'(TAIL_BYTES) : level_t'(SLICE_COLS);
  assign level_next = level + (push ? level_t'(SLICE_COLS) : level_t'(0)) - take_bytes;
  assign read_sum = {1'b0, read_ptr} + (PTR_W + 1)'(take_bytes);

  // zero fill after an early TLAST, and bytes with TKEEP low
  for (genvar k = 0; k < SLICE_COLS; k++) begin : g_push_byte
    assign push_bytes[k] = (filling || !hin_tkeep[k]) ? 8'h00 : hin_tdata[8*k+:8];
  end

  // framing errors of this beat
  assign beat_flags.short_block = host_fire && hin_tlast && !last_beat;
  assign beat_flags.long_block = host_fire && !hin_tlast && last_beat;
  assign beat_flags.keep = host_fire && (hin_tkeep != 16'hffff);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot  <= '0;
      read_ptr    <= '0;
      level       <= '0;
      room        <= 1'b1;
      beat        <= '0;
      filling     <= 1'b0;
      flags       <= '0;
      block_flags <= '0;
    end else begin
      level <= level_next;
      room <= level_next <= level_t'(RING_BYTES - SLICE_COLS);
      read_ptr <= (read_sum >= (PTR_W + 1)'(RING_BYTES)) ? PTR_W'(read_sum - (PTR_W + 1)'(RING_BYTES))
                                                          : PTR_W'(read_sum);
      if (push) begin
        write_slot <= (write_slot == SLOT_W'(RING_SLOTS - 1)) ? '0 : write_slot + SLOT_W'(1);
        if (last_beat) begin
          beat        <= '0;
          filling     <= 1'b0;
          flags       <= '0;
          block_flags <= flags | beat_flags;
        end else begin
          beat  <= beat + BEAT_W'(1);
          flags <= flags | beat_flags;
          if (beat_flags.short_block) begin
            filling <= 1'b1;
          end
        end
      end
    end
  end

  // write a beat into its slot
  for (genvar slot = 0; slot < RING_SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (push && write_slot == SLOT_W'(slot)) begin
        ring[SLICE_COLS*slot+:SLICE_COLS] <= push_bytes;
      end
    end
  end

  // read a slice at the read pointer
  for (genvar k = 0; k < SLICE_COLS; k++) begin : g_head
    logic [PTR_W:0] sum;
    ptr_t           index;
    assign sum = {1'b0, read_ptr} + (PTR_W + 1)'(k);
    assign index = (sum >= (PTR_W + 1)'(RING_BYTES)) ? PTR_W'(sum - (PTR_W + 1)'(RING_BYTES))
                                                      : PTR_W'(sum);

    always_comb begin
      head[8*k+:8] = 8'h00;
      for (int j = 0; j < RING_BYTES; j++) begin
        if (index == PTR_W'(j)) begin
          head[8*k+:8] = ring[j];
        end
      end
    end
  end

  assign busy = beat != '0;

endmodule
