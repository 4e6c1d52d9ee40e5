// Source of each row of a combined block

module sam_seq_srcmap
  import sam_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       start,
    // retained read
    input  row_map_t   arrived1,
    input  row_map_t   exact1,
    input  row_map_t   zero1,
    input  track_map_t mask1,
    input  logic       decoded1,
    // re-read
    input  row_map_t   missing2,
    input  row_map_t   exact2,
    input  row_map_t   fail2,
    input  track_map_t mask2,
    input  hcount_t    h2,
    // combined block
    output row_map_t   take,
    output row_map_t   missing,
    output track_map_t mask,
    output logic       erase_off
);

  typedef logic [2:0] rank_t;

  localparam rank_t RANK_MISSING = 3'd0;
  localparam rank_t RANK_MASKED = 3'd1;
  localparam rank_t RANK_OTHER = 3'd2;
  localparam rank_t RANK_DECODED = 3'd3;
  localparam rank_t RANK_EXACT = 3'd4;

  row_map_t         take_q;
  row_map_t         missing_q;
  track_map_t       mask_q;
  logic             erase_off_q;

  row_map_t         take_d;
  row_map_t         missing_d;
  track_map_t       mask_d;
  logic       [5:0] mask_count;
  logic             decoded2;

  function automatic rank_t rank(input logic arrived, input logic masked, input logic exact,
                                 input logic zero, input logic decoded);
    if (!arrived) begin
      return RANK_MISSING;
    end
    if (masked) begin
      return RANK_MASKED;
    end
    if (exact && zero) begin
      return RANK_EXACT;
    end
    if (zero && decoded) begin
      return RANK_DECODED;
    end
    return RANK_OTHER;
  endfunction

  assign decoded2 = (h2 != '0);
  assign mask_d   = mask1 & mask2;

  // rank both copies of every row, the re-read winning ties
  always_comb begin
    rank_t rank1;
    rank_t rank2;
    for (int r = 0; r < NUM_ROWS; r++) begin
      rank1 = rank(arrived1[r], mask1[r%NUM_TRACKS], exact1[r], zero1[r], decoded1);
      rank2 = rank(!missing2[r], mask2[r%NUM_TRACKS], exact2[r], !fail2[r], decoded2);
      take_d[r] = (rank1 > rank2) && (rank1 > RANK_MASKED);
      missing_d[r] = (rank1 <= RANK_MASKED) && (rank2 <= RANK_MASKED);
    end
  end

  always_comb begin
    mask_count = '0;
    for (int t = 0; t < NUM_TRACKS; t++) begin
      mask_count = mask_count + 6'(mask_d[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= '0;
      missing_q <= '0;
      mask_q <= '0;
      erase_off_q <= 1'b0;
    end else if (start) begin
      take_q <= take_d;
      missing_q <= missing_d;
      mask_q <= mask_d;
      erase_off_q <= (mask_count > 6'(MAX_DEAD_TRACKS));
    end
  end

  assign take = take_q;
  assign missing = missing_q;
  assign mask = mask_q;
  assign erase_off = erase_off_q;

endmodule
