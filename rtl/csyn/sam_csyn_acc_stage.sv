// Accumulator row stage

module sam_csyn_acc_stage
  import sam_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   write_valid,
    input  logic      [$clog2(ACC_STAGE_ROWS)-1:0] write_entry,
    input  slice_t                                 write_slice,
    input  word_t                                  write_data,
    input  lane_map_t                              write_flags,
    input  logic                                   read_valid,
    input  logic      [$clog2(ACC_STAGE_ROWS)-1:0] read_entry,
    input  slice_t                                 read_slice,
    output word_t                                  read_data,
    output lane_map_t                              read_flags
);

  typedef struct packed {
    lane_map_t flags;
    word_t     data;
  } beat_t;

  beat_t                               entry_beat    [ACC_STAGE_ROWS];
  beat_t                               read_beat;
  logic                                write_q;
  logic   [$clog2(ACC_STAGE_ROWS)-1:0] write_entry_q;
  slice_t                              write_slice_q;
  beat_t                               write_beat_q;

  // Register each write before the array, which keeps the pool decision of the beat off the
  // enables of the 16 arrays. A row's last beat lands a cycle later, before its end can queue it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_valid && write_slice < slice_t'(NUM_SLICES);
    end
  end

  always_ff @(posedge clk) begin
    write_entry_q <= write_entry;
    write_slice_q <= write_slice;
    write_beat_q  <= '{flags: write_flags, data: write_data};
  end

  // write one beat per cycle into the array of its entry
  for (genvar entry = 0; entry < ACC_STAGE_ROWS; entry++) begin : g_entry
    beat_t beats[NUM_SLICES];

    always_ff @(posedge clk) begin
      if (write_q && write_entry_q == entry) begin
        beats[write_slice_q] <= write_beat_q;
      end
    end

    assign entry_beat[entry] = (read_slice < slice_t'(NUM_SLICES)) ? beats[read_slice] : '0;
  end

  // read one beat for the adder
  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_beat <= entry_beat[read_entry];
    end
  end

  assign read_data  = read_beat.data;
  assign read_flags = read_beat.flags;

endmodule
