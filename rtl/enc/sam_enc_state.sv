// Column state array, two banks of slices

module sam_enc_state
  import sam_pkg::*;
#(
    localparam int LANE_W = NUM_CSYN * 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                read_en,
    input  slice_t                              read_slice,
    input  logic                                write_en,
    input  slice_t                              write_slice,
    input  logic   [SLICE_COLS-1:0][LANE_W-1:0] write_data,
    output logic   [SLICE_COLS-1:0][LANE_W-1:0] read_data
);

  localparam int DEPTH = 64;
  localparam int ADDR_W = $clog2(DEPTH);

  logic read_bank_q;
  logic [NUM_BANKS-1:0][SLICE_COLS-1:0][LANE_W-1:0] bank_data;

  // Even slices sit in bank 0 and odd slices in bank 1, at address slice / 2. The issue logic
  // keeps a read off the bank that is being written.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic read_hit;
    logic write_hit;
    logic [ADDR_W-1:0] addr;

    assign read_hit = read_en && (read_slice[0] == 1'(bank));
    assign write_hit = write_en && (write_slice[0] == 1'(bank));
    assign addr = write_hit ? ADDR_W'(write_slice[3:1]) : ADDR_W'(read_slice[3:1]);

    for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_lane
      sam_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(LANE_W)
      ) u_ram (
          .clk(clk),
          .ce(read_hit || write_hit),
          .we(write_hit),
          .addr(addr),
          .wdata(write_data[lane]),
          .rdata(bank_data[bank][lane])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else if (read_en) begin
      read_bank_q <= read_slice[0];
    end
  end

  assign read_data = bank_data[read_bank_q];

endmodule
