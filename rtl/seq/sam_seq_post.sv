// Post-processing votes and stall columns

module sam_seq_post
  import sam_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           vote_clear,
    input  logic           vote_valid,
    input  col_t           vote_col,
    output logic           vote_busy,
    input  logic     [8:0] vote_thr,
    input  logic           judge,
    input  col_map_t       col_nz,
    output logic           judge_done,
    output col_map_t       judged,
    output logic           any_judged,
    output logic     [1:0] stall_num,
    output col_t           stall_col0,
    output col_t           stall_col1
);

  localparam int VOTE_W = 9;
  localparam int GROUPS = NUM_SLICES;
  localparam int GROUP_BITS = SLICE_COLS;
  localparam int PAD_COLS = GROUPS * GROUP_BITS;

  typedef logic [VOTE_W-1:0] vote_t;

  vote_t                   votes_q       [NUM_COLS];
  logic                    event_valid_q;
  col_t                    event_col_q;

  logic                    judge_q;
  logic                    sum_q;
  col_map_t                judged_q;
  logic                    any_judged_q;
  logic     [         1:0] group_count_q [  GROUPS];
  logic     [         3:0] group_low_q   [  GROUPS];
  logic     [         3:0] group_high_q  [  GROUPS];
  logic     [         1:0] stall_num_q;
  col_t                    stall_col0_q;
  col_t                    stall_col1_q;

  logic     [PAD_COLS-1:0] nz_padded;
  logic     [         1:0] group_count   [  GROUPS];
  logic     [         3:0] group_low     [  GROUPS];
  logic     [         3:0] group_high    [  GROUPS];
  logic     [         1:0] total_count;
  col_t                    total_low;
  col_t                    total_high;

  // vote counters, one event per cycle from a register stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_col_q   <= '0;
      for (int c = 0; c < NUM_COLS; c++) begin
        votes_q[c] <= '0;
      end
    end else begin
      event_valid_q <= vote_valid && !vote_clear;
      event_col_q   <= vote_col;
      for (int c = 0; c < NUM_COLS; c++) begin
        if (vote_clear) begin
          votes_q[c] <= '0;
        end else if (event_valid_q && (event_col_q == col_t'(c)) && (votes_q[c] != '1)) begin
          votes_q[c] <= votes_q[c] + vote_t'(1);
        end
      end
    end
  end

  // count, lowest and highest nonzero column per slice group
  assign nz_padded = PAD_COLS'(col_nz);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_count[g] = '0;
      group_low[g]   = '0;
      group_high[g]  = '0;
      for (int b = GROUP_BITS - 1; b >= 0; b--) begin
        if (nz_padded[g*GROUP_BITS+b]) begin
          group_low[g] = 4'(b);
        end
      end
      for (int b = 0; b < GROUP_BITS; b++) begin
        if (nz_padded[g*GROUP_BITS+b]) begin
          group_high[g] = 4'(b);
          if (group_count[g] != 2'd3) begin
            group_count[g] = group_count[g] + 2'd1;
          end
        end
      end
    end
  end

  // combine the groups
  always_comb begin
    total_count = '0;
    total_low   = '0;
    total_high  = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_count_q[g] != '0) begin
        total_low = col_t'({g[3:0], group_low_q[g]});
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (group_count_q[g] != '0) begin
        total_high = col_t'({g[3:0], group_high_q[g]});
      end
      if ((3'(total_count) + 3'(group_count_q[g])) >= 3'd3) begin
        total_count = 2'd3;
      end else begin
        total_count = total_count + group_count_q[g];
      end
    end
  end

  // judge in two register stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judge_q <= 1'b0;
      sum_q <= 1'b0;
      judged_q <= '0;
      any_judged_q <= 1'b0;
      stall_num_q <= '0;
      stall_col0_q <= '0;
      stall_col1_q <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        group_count_q[g] <= '0;
        group_low_q[g]   <= '0;
        group_high_q[g]  <= '0;
      end
    end else begin
      judge_q <= judge;
      sum_q   <= judge_q;

      if (vote_clear) begin
        judged_q <= '0;
      end else if (judge) begin
        for (int c = 0; c < NUM_COLS; c++) begin
          judged_q[c] <= (votes_q[c] >= vote_t'(vote_thr));
        end
        for (int g = 0; g < GROUPS; g++) begin
          group_count_q[g] <= group_count[g];
          group_low_q[g]   <= group_low[g];
          group_high_q[g]  <= group_high[g];
        end
      end

      if (judge_q) begin
        any_judged_q <= |judged_q;
        stall_num_q  <= total_count;
        stall_col0_q <= total_low;
        stall_col1_q <= total_high;
      end
    end
  end

  assign vote_busy = event_valid_q;
  assign judge_done = sum_q;
  assign judged = judged_q;
  assign any_judged = any_judged_q;
  assign stall_num = stall_num_q;
  assign stall_col0 = stall_col0_q;
  assign stall_col1 = stall_col1_q;

endmodule
