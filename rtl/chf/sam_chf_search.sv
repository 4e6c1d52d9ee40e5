// Parallel Chien search with per-lane Forney values

module sam_chf_search
  import sam_pkg::*;
#(
    parameter  int Lanes      = 16,
    localparam int LaneCountW = $clog2(Lanes) + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     start_tag,
    input  lambda_t                  start_lambda,
    input  omega_t                   start_omega,
    output logic                     can_start,
    output logic                     active,
    output logic                     found_valid,
    output logic                     found_tag,
    output logic                     found_last,
    output logic    [LaneCountW-1:0] found_count,
    output logic    [LaneCountW-1:0] found_roots,
    output gf_t                      found_sum,
    output row_t                     found_row   [Lanes],
    output gf_t                      found_value [Lanes]
);

  localparam int LaneW = $clog2(Lanes);
  localparam int Groups = 256 / Lanes;
  localparam int GroupW = $clog2(Groups);

  typedef logic [GroupW-1:0] group_t;
  typedef logic [LaneW-1:0] lane_index_t;
  typedef logic [LaneCountW-1:0] lane_count_t;

  // compaction item
  typedef struct packed {
    logic        valid;
    lane_index_t gap;
    row_t        row;
    gf_t         value;
  } item_t;

  // stage 0, lambda_k and omega_k times alpha^(k(16g+1)) for group g
  logic        search_busy;
  lambda_t     term_lambda;
  omega_t      term_omega;
  group_t      group;
  logic        tag0;

  // stage 1
  logic        valid1;
  logic        tag1;
  logic        last1;
  group_t      group1;
  gf_t         even1       [Lanes];
  gf_t         odd1        [Lanes];
  gf_t         omega1      [Lanes];

  // stage 2
  logic        valid2;
  logic        tag2;
  logic        last2;
  group_t      group2;
  logic        root2       [Lanes];
  logic        send2       [Lanes];
  gf_t         inverse2    [Lanes];
  gf_t         omega2      [Lanes];

  // stage 3
  logic        valid3;
  logic        tag3;
  logic        last3;
  group_t      group3;
  logic        send3       [Lanes];
  lane_index_t gap3        [Lanes];
  lane_count_t count3;
  lane_count_t roots3;
  gf_t         value3      [Lanes];

  // stage 4
  logic        valid4;
  logic        tag4;
  logic        last4;
  lane_count_t count4;
  lane_count_t roots4;
  gf_t         sum4;
  item_t       items4      [Lanes];

  // stage inputs
  gf_t         even_sum    [Lanes];
  gf_t         odd_sum     [Lanes];
  gf_t         omega_sum   [Lanes];
  logic        root_sum    [Lanes];
  logic        send_sum    [Lanes];
  lane_index_t gap_sum     [Lanes];
  gf_t         inverse_sum [Lanes];
  gf_t         value_sum   [Lanes];
  item_t       items_sum   [Lanes];
  item_t       packed_sum  [Lanes];
  lane_count_t count_sum;
  lane_count_t roots_sum;
  gf_t         xor_sum;

  // accept a column in the last group of the previous one
  assign can_start = !search_busy || group == group_t'(Groups - 1);

  // step the term registers
  for (genvar k = 0; k <= NUM_CSYN; k++) begin : g_term_lambda
    localparam gf_t LoadFactor = gf_pow(k);
    localparam gf_t StepFactor = gf_pow(k * Lanes);
    always_ff @(posedge clk) begin
      if (start) begin
        term_lambda[k] <= gf_mul(start_lambda[k], LoadFactor);
      end else if (search_busy) begin
        term_lambda[k] <= gf_mul(term_lambda[k], StepFactor);
      end
    end
  end

  for (genvar k = 0; k < NUM_CSYN; k++) begin : g_term_omega
    localparam gf_t LoadFactor = gf_pow(k);
    localparam gf_t StepFactor = gf_pow(k * Lanes);
    always_ff @(posedge clk) begin
      if (start) begin
        term_omega[k] <= gf_mul(start_omega[k], LoadFactor);
      end else if (search_busy) begin
        term_omega[k] <= gf_mul(term_omega[k], StepFactor);
      end
    end
  end

  // count the groups
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_busy <= 1'b0;
      group <= '0;
      tag0 <= 1'b0;
    end else if (start) begin
      search_busy <= 1'b1;
      group <= '0;
      tag0 <= start_tag;
    end else if (search_busy) begin
      search_busy <= group != group_t'(Groups - 1);
      group <= group + group_t'(1);
    end
  end

  // evaluate even and odd Lambda and Omega at 16 rows
  for (genvar j = 0; j < Lanes; j++) begin : g_lane_sum
    always_comb begin
      even_sum[j]  = '0;
      odd_sum[j]   = '0;
      omega_sum[j] = '0;
      for (int k = 0; k <= NUM_CSYN; k++) begin
        if (k % 2 == 0) begin
          even_sum[j] = even_sum[j] ^ gf_mul(term_lambda[k], gf_pow(k * j));
        end else begin
          odd_sum[j] = odd_sum[j] ^ gf_mul(term_lambda[k], gf_pow(k * j));
        end
      end
      for (int k = 0; k < NUM_CSYN; k++) begin
        omega_sum[j] = omega_sum[j] ^ gf_mul(term_omega[k], gf_pow(k * j));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search_busy) begin
      group1 <= group;
      tag1   <= tag0;
      last1  <= group == group_t'(Groups - 1);
      for (int j = 0; j < Lanes; j++) begin
        even1[j]  <= even_sum[j];
        odd1[j]   <= odd_sum[j];
        omega1[j] <= omega_sum[j];
      end
    end
  end

  // test roots and invert the odd part
  // Row 255 shares X^-1 with row 0 and is masked. A root's value is nonzero exactly when Omega and
  // Lambda_odd are, which lets the compaction gaps start a stage early.
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      root_sum[j] = even1[j] == odd1[j] && !(group1 == group_t'(Groups - 1) && j == Lanes - 1);
      send_sum[j] = root_sum[j] && odd1[j] != 8'h00 && omega1[j] != 8'h00;
      inverse_sum[j] = gf_inv(odd1[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid1) begin
      group2 <= group1;
      tag2   <= tag1;
      last2  <= last1;
      for (int j = 0; j < Lanes; j++) begin
        root2[j] <= root_sum[j];
        send2[j] <= send_sum[j];
        inverse2[j] <= inverse_sum[j];
        omega2[j] <= omega1[j];
      end
    end
  end

  // form the values and the compaction gaps
  // The value is X Omega(X^-1) / Lambda'(X^-1), which is Omega(X^-1) / Lambda_odd(X^-1).
  always_comb begin
    lane_index_t gap;
    gap = '0;
    count_sum = '0;
    roots_sum = '0;
    for (int j = 0; j < Lanes; j++) begin
      value_sum[j] = gf_mul(omega2[j], inverse2[j]);
      gap_sum[j]   = gap;
      if (send2[j]) begin
        count_sum = count_sum + lane_count_t'(1);
      end else begin
        gap = gap + lane_index_t'(1);
      end
      if (root2[j]) begin
        roots_sum = roots_sum + lane_count_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid2) begin
      group3 <= group2;
      tag3   <= tag2;
      last3  <= last2;
      count3 <= count_sum;
      roots3 <= roots_sum;
      for (int j = 0; j < Lanes; j++) begin
        send3[j]  <= send2[j];
        gap3[j]   <= gap_sum[j];
        value3[j] <= value_sum[j];
      end
    end
  end

  // compact the sent lanes towards lane 0
  always_comb begin
    item_t shifted[Lanes];
    xor_sum = '0;
    for (int j = 0; j < Lanes; j++) begin
      items_sum[j].valid = send3[j];
      items_sum[j].gap   = gap3[j];
      items_sum[j].row   = {group3, lane_index_t'(j)};
      items_sum[j].value = value3[j];
      if (send3[j]) begin
        xor_sum = xor_sum ^ value3[j];
      end
    end

    // Shift by the gap bits, low bit first, which never lands two items on one lane.
    packed_sum = items_sum;
    for (int b = 0; b < LaneW; b++) begin
      for (int j = 0; j < Lanes; j++) begin
        shifted[j] = '0;
        if (j + (1 << b) < Lanes && packed_sum[j+(1<<b)].valid && packed_sum[j+(1<<b)].gap[b]) begin
          shifted[j] = packed_sum[j+(1<<b)];
        end else if (packed_sum[j].valid && !packed_sum[j].gap[b]) begin
          shifted[j] = packed_sum[j];
        end
      end
      packed_sum = shifted;
    end
  end

  always_ff @(posedge clk) begin
    if (valid3) begin
      tag4   <= tag3;
      last4  <= last3;
      count4 <= count3;
      roots4 <= roots3;
      sum4   <= xor_sum;
      items4 <= packed_sum;
    end
  end

  // step the stage flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
      valid4 <= 1'b0;
    end else begin
      valid1 <= search_busy;
      valid2 <= valid1;
      valid3 <= valid2;
      valid4 <= valid3;
    end
  end

  // report activity
  assign active = start || search_busy || valid1 || valid2 || valid3;

  // drive the results
  assign found_valid = valid4;
  assign found_tag = tag4;
  assign found_last = last4;
  assign found_count = count4;
  assign found_roots = roots4;
  assign found_sum = sum4;
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      found_row[j]   = items4[j].row;
      found_value[j] = items4[j].value;
    end
  end

endmodule
