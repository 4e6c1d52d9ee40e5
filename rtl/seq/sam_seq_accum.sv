// Accumulated first passes

module sam_seq_accum
  import sam_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    // syndrome store
    input  logic  accum_pending[NUM_SLOTS],
    input  logic  accum_ready  [NUM_SLOTS],
    // next first pass in block order
    input  slot_t pass_head,
    output logic  pass_hold,
    output logic  pass_accum,
    // slot records
    input  logic  alloc,
    input  slot_t alloc_slot,
    input  logic  start_fire,
    input  slot_t start_slot,
    input  logic  start_redo,
    input  logic  start_accum,
    input  slot_t ctx_slot     [  NUM_CTX],
    output logic  ctx_accum    [  NUM_CTX]
);

  logic accumulated_q[NUM_SLOTS];

  // hold the head block's pass while it accumulates, selected by compare per slot
  always_comb begin
    pass_hold  = 1'b0;
    pass_accum = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (pass_head == slot_t'(s)) begin
        pass_hold  = accum_pending[s];
        pass_accum = accum_ready[s];
      end
    end
  end

  // record whether the first pass was a hand-over, kept through re-decodes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        accumulated_q[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (alloc && alloc_slot == slot_t'(s)) begin
          accumulated_q[s] <= 1'b0;
        end else if (start_fire && !start_redo && start_slot == slot_t'(s)) begin
          accumulated_q[s] <= start_accum;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_accum[c] = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (ctx_slot[c] == slot_t'(s)) begin
          ctx_accum[c] = accumulated_q[s];
        end
      end
    end
  end

endmodule
