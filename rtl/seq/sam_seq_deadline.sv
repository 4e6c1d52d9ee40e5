// Block deadlines

module sam_seq_deadline
  import sam_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [DEADLINE_W-1:0] deadline,
    input  logic                  start_fire,
    input  bank_t                 start_bank,
    input  logic                  pass_done,
    input  bank_t                 pass_done_bank,
    output logic                  expired        [NUM_BANKS]
);

  logic                  running_q [NUM_BANKS];
  logic [DEADLINE_W-1:0] elapsed_q [NUM_BANKS];
  logic                  expired_q [NUM_BANKS];

  // A block keeps its bank from the start of its syndrome pass to the end of its decode, so the
  // count of a bank is the count of its block. It runs from the pass end, whether or not the
  // decoder has taken the block, and saturates.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        running_q[b] <= 1'b0;
        elapsed_q[b] <= '0;
        expired_q[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (start_fire && (start_bank == bank_t'(b))) begin
          running_q[b] <= 1'b0;
          elapsed_q[b] <= '0;
          expired_q[b] <= 1'b0;
        end else begin
          if (pass_done && (pass_done_bank == bank_t'(b))) begin
            running_q[b] <= 1'b1;
          end
          if (running_q[b] && (elapsed_q[b] != '1)) begin
            elapsed_q[b] <= elapsed_q[b] + DEADLINE_W'(1);
          end
          expired_q[b] <= running_q[b] && (deadline != '0) && (elapsed_q[b] >= deadline);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      expired[b] = expired_q[b];
    end
  end

endmodule
