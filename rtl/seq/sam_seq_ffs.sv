// Pipelined find-first-set scanner

module sam_seq_ffs #(
    parameter int GROUPS = 16,
    parameter int GROUP_BITS = 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          load,
    input  logic [ GROUPS*GROUP_BITS-1:0] load_map,
    input  logic                          out_ready,
    output logic                          out_valid,
    output logic [    $clog2(GROUPS)-1:0] out_group,
    output logic [$clog2(GROUP_BITS)-1:0] out_bit,
    output logic                          busy
);

  localparam int GROUP_W = $clog2(GROUPS);
  localparam int BIT_W = $clog2(GROUP_BITS);

  typedef logic [GROUP_BITS-1:0] group_word_t;

  group_word_t               pending_q    [GROUPS];
  group_word_t               word_q;
  logic        [GROUP_W-1:0] word_group_q;
  logic                      out_valid_q;
  logic        [GROUP_W-1:0] out_group_q;
  logic        [  BIT_W-1:0] out_bit_q;

  logic        [ GROUPS-1:0] group_nz;
  logic                      any_group;
  logic        [GROUP_W-1:0] pick_group;
  group_word_t               word_low;
  group_word_t               word_rest;
  logic        [  BIT_W-1:0] word_bit;
  logic                      word_nz;
  logic                      advance_taken;
  logic                      advance_held;
  logic                      refill_taken;
  logic                      refill_held;
  logic                      advance;
  logic                      refill;

  // group flags and the first nonempty group
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_nz[g] = |pending_q[g];
    end
    any_group  = |group_nz;
    pick_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_nz[g]) begin
        pick_group = GROUP_W'(g);
      end
    end
  end

  // lowest set bit of the current word
  always_comb begin
    word_low  = word_q & (~word_q + group_word_t'(1));
    word_rest = word_q & ~word_low;
    word_bit  = '0;
    for (int b = 0; b < GROUP_BITS; b++) begin
      if (word_low[b]) begin
        word_bit = word_bit | BIT_W'(b);
      end
    end
  end

  // Pop when the output register is free, refill when the word runs dry. Both are formed for
  // each value of out_ready and selected by it last, because out_ready arrives late from a port.
  assign word_nz        = word_q != '0;
  assign advance_taken  = word_nz;
  assign advance_held   = word_nz && !out_valid_q;
  assign refill_taken   = any_group && (!word_nz || (word_rest == '0));
  assign refill_held    = any_group && (!word_nz || (advance_held && (word_rest == '0)));
  assign advance        = out_ready ? advance_taken : advance_held;
  assign refill         = out_ready ? refill_taken : refill_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        pending_q[g] <= '0;
      end
      word_q <= '0;
      word_group_q <= '0;
      out_valid_q <= 1'b0;
      out_group_q <= '0;
      out_bit_q <= '0;
    end else if (load) begin
      for (int g = 0; g < GROUPS; g++) begin
        pending_q[g] <= load_map[g*GROUP_BITS+:GROUP_BITS];
      end
      word_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      // output stage
      if (advance) begin
        out_valid_q <= 1'b1;
        out_group_q <= word_group_q;
        out_bit_q   <= word_bit;
      end else if (out_ready) begin
        out_valid_q <= 1'b0;
      end

      // group stage
      if (refill) begin
        word_q <= pending_q[pick_group];
        word_group_q <= pick_group;
        pending_q[pick_group] <= '0;
      end else if (advance) begin
        word_q <= word_rest;
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_group = out_group_q;
  assign out_bit = out_bit_q;
  assign busy = any_group || (word_q != '0) || out_valid_q;

endmodule
