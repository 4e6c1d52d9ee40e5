// Row solve pipeline

module sam_row_solve
  import sam_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    input  logic            in_offer,
    input  row_t            in_row,
    input  slot_t           in_slot,
    input  ctx_t            in_ctx,
    input  row_mode_e       in_mode,
    input  logic      [1:0] in_stall_num,
    input  col_t            in_stall_col0,
    input  col_t            in_stall_col1,
    input  col_map_t        in_anchor,
    input  col_map_t        in_judged,
    input  row_map_t        erase_map  [NUM_CTX],
    input  logic            four_track [NUM_CTX],
    output ctx_t            read_ctx,
    output row_t            read_row,
    input  gf_t             read_s1,
    input  gf_t             read_s2,
    output logic      [2:0] in_flight,
    output logic            out_valid,
    output row_t            out_row,
    output slot_t           out_slot,
    output ctx_t            out_ctx,
    output logic            out_failing,
    output logic            out_located,
    output col_t            out_col,
    output logic            out_applied,
    output logic      [1:0] out_num,
    output col_t            out_col0,
    output gf_t             out_value0,
    output col_t            out_col1,
    output gf_t             out_value1
);

  localparam logic [7:0] LAST_COL = 8'(NUM_COLS - 1);

  // fields carried down the whole pipeline
  typedef struct packed {
    row_t       row;
    slot_t      slot;
    ctx_t       ctx;
    row_mode_e  mode;
    logic [1:0] stall_num;
    col_t       col0;
    col_t       col1;
  } job_t;

  logic         valid0;
  job_t         job0;

  logic         valid1;
  job_t         job1;
  gf_t          s1_1;
  gf_t          s2_1;
  logic         excluded1;
  gf_t          x1_1;
  gf_t          x2_1;
  gf_t          x1_inv_1;

  logic         valid2;
  job_t         job2;
  logic         excluded2;
  logic         failing2;
  logic         nonzero2;
  logic [  7:0] log1_2;
  logic [  7:0] log2_2;
  gf_t          s2_2;
  gf_t          cross1_2;
  gf_t          cross2_2;
  gf_t          denominator1_2;
  gf_t          denominator2_2;
  gf_t          single_2;

  logic         valid3;
  job_t         job3;
  logic         excluded3;
  logic         failing3;
  logic         located3;
  col_t         col3;
  logic [  7:0] power3;
  gf_t          numerator1_3;
  gf_t          numerator2_3;
  gf_t          denominator1_inv_3;
  gf_t          denominator2_inv_3;
  gf_t          single_3;
  logic         single_match_3;

  logic         valid4;
  job_t         job4;
  logic         excluded4;
  logic         failing4;
  logic         located4;
  col_t         col4;
  gf_t          value4;
  logic         marked4;
  gf_t          erasure1_4;
  gf_t          erasure2_4;
  gf_t          single_4;
  logic         single_match_4;
  logic [255:0] map_wide;

  gf_t          x1;
  gf_t          x2;
  gf_t          x1_inv;
  gf_t          unused_x1_square;
  gf_t          unused_x2_square;
  gf_t          unused_x2_inv;
  gf_t          x_sum;
  logic [  8:0] k_diff;
  logic [  7:0] k;
  logic [  7:0] log1_double;
  logic [  8:0] power_diff;

  // valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid0 <= 1'b0;
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
      valid4 <= 1'b0;
    end else begin
      valid0 <= in_valid;
      valid1 <= valid0;
      valid2 <= valid1;
      valid3 <= valid2;
      valid4 <= valid3;
    end
  end

  assign in_flight = 3'(valid0) + 3'(valid1) + 3'(valid2) + 3'(valid3) + 3'(valid4);

  col_map_t pass_map_q[NUM_CTX];

  // Keep a column map per context, the anchors of a solve pass or the judged columns of a forced
  // pass. Every job of a pass writes the same map, since the sequencer holds a context's fields
  // until the pass's last result, and no reset is needed because a job writes it before stage 4.
  // A job writes it while offered, not only when taken, which keeps the late ready off the 350
  // enables.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (in_offer && (in_ctx == ctx_t'(c))) begin
        pass_map_q[c] <= (in_mode == ROW_FORCE) ? in_judged : in_anchor;
      end
    end
  end

  // stage 0, take the job
  always_ff @(posedge clk) begin
    if (in_valid) begin
      job0 <= '{
          row: in_row,
          slot: in_slot,
          ctx: in_ctx,
          mode: in_mode,
          stall_num: in_stall_num,
          col0: in_stall_col0,
          col1: in_stall_col1
      };
    end
  end

  // stage 1, read the row of the job's table and the erasure locators
  assign read_ctx = job0.ctx;
  assign read_row = job0.row;

  sam_row_locator u_locator0 (
      .col(job0.col0),
      .locator(x1),
      .square(unused_x1_square),
      .inverse(x1_inv)
  );

  sam_row_locator u_locator1 (
      .col(job0.col1),
      .locator(x2),
      .square(unused_x2_square),
      .inverse(unused_x2_inv)
  );

  always_ff @(posedge clk) begin
    if (valid0) begin
      job1      <= job0;
      s1_1      <= read_s1;
      s2_1      <= read_s2;
      excluded1 <= four_track[job0.ctx] && erase_map[job0.ctx][job0.row];
      x1_1      <= x1;
      x2_1      <= x2;
      x1_inv_1  <= x1_inv;
    end
  end

  // stage 2, logarithms and the erasure products
  assign x_sum = x1_1 ^ x2_1;

  always_ff @(posedge clk) begin
    if (valid1) begin
      job2           <= job1;
      excluded2      <= excluded1;
      failing2       <= (s1_1 != '0) || (s2_1 != '0);
      nonzero2       <= (s1_1 != '0) && (s2_1 != '0);
      log1_2         <= gf_log(s1_1);
      log2_2         <= gf_log(s2_1);
      s2_2           <= s2_1;
      cross1_2       <= gf_mul(s1_1, x2_1);
      cross2_2       <= gf_mul(s1_1, x1_1);
      denominator1_2 <= gf_mul(x1_1, x_sum);
      denominator2_2 <= gf_mul(x2_1, x_sum);
      single_2       <= gf_mul(s1_1, x1_inv_1);
    end
  end

  // stage 3, locate and invert
  // k = log(S2) - log(S1) mod 255, and the value exponent 2 log(S1) - log(S2) mod 255
  assign k_diff = {1'b0, log2_2} - {1'b0, log1_2};
  assign k = k_diff[8] ? 8'(k_diff + 9'd255) : k_diff[7:0];
  assign log1_double = {log1_2[6:0], log1_2[7]};
  assign power_diff = {1'b0, log1_double} - {1'b0, log2_2};

  always_ff @(posedge clk) begin
    if (valid2) begin
      job3               <= job2;
      excluded3          <= excluded2;
      failing3           <= failing2;
      located3           <= nonzero2 && !excluded2 && (k <= LAST_COL);
      col3               <= (nonzero2 && !excluded2 && (k <= LAST_COL)) ? LAST_COL - k : '0;
      power3             <= power_diff[8] ? 8'(power_diff + 9'd255) : power_diff[7:0];
      numerator1_3       <= s2_2 ^ cross1_2;
      numerator2_3       <= s2_2 ^ cross2_2;
      denominator1_inv_3 <= gf_inv(denominator1_2);
      denominator2_inv_3 <= gf_inv(denominator2_2);
      single_3           <= single_2;
      single_match_3     <= (s2_2 == cross2_2);
    end
  end

  // stage 4, error values and the map bit of the job's context
  assign map_wide = {(256 - NUM_COLS)'(0), pass_map_q[job3.ctx]};

  always_ff @(posedge clk) begin
    if (valid3) begin
      job4           <= job3;
      excluded4      <= excluded3;
      failing4       <= failing3;
      located4       <= located3;
      col4           <= col3;
      value4         <= gf_exp(power3);
      marked4        <= map_wide[col3];
      erasure1_4     <= gf_mul(numerator1_3, denominator1_inv_3);
      erasure2_4     <= gf_mul(numerator2_3, denominator2_inv_3);
      single_4       <= single_3;
      single_match_4 <= single_match_3;
    end
  end

  // decide and pack up to two corrections
  always_comb begin
    logic use0;
    logic use1;

    out_valid   = valid4;
    out_row     = job4.row;
    out_slot    = job4.slot;
    out_ctx     = job4.ctx;
    out_failing = failing4;
    out_located = located4;
    out_col     = col4;
    out_num     = '0;
    out_col0    = col4;
    out_value0  = value4;
    out_col1    = job4.col1;
    out_value1  = erasure2_4;
    use0        = 1'b0;
    use1        = 1'b0;

    unique case (job4.mode)
      ROW_SOLVE: begin
        use0 = located4 && !marked4 && bit_weight_le2(value4);
      end
      ROW_VOTE: begin
        use0 = 1'b0;
      end
      ROW_FORCE: begin
        use0 = located4 && marked4;
      end
      ROW_STALL: begin
        out_col0 = job4.col0;
        if (excluded4) begin
          use0 = 1'b0;
        end else if (job4.stall_num == 2'd2) begin
          out_value0 = erasure1_4;
          use0 = (erasure1_4 != '0);
          use1 = (erasure2_4 != '0);
        end else if (job4.stall_num == 2'd1) begin
          out_value0 = single_4;
          use0 = (single_4 != '0) && single_match_4;
        end
        if (!use0 && use1) begin
          out_col0   = job4.col1;
          out_value0 = erasure2_4;
        end
      end
    endcase

    out_num     = 2'(use0) + 2'(use1);
    out_applied = use0 || use1;
  end

endmodule
