// Solver output handshake proof harness

module sam_kes_formal
  import sam_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        job_valid,
    input ctx_t        job_ctx,
    input slot_t       job_slot,
    input ctx_t        prio_in,
    input col_t        job_col,
    input csyn_vec_t   job_syn,
    input row_map_t    job_flags,
    input logic        key_ready,
    input eps_t        eps_in        [NUM_CTX],
    input erase_list_t erase_row_in  [NUM_CTX],
    input row_map_t    erase_map_in  [NUM_CTX],
    input logic        flags_en_in   [NUM_CTX],
    input flag_limit_t flag_limit_in [NUM_CTX]
);

  sam_blkctx_if ctx ();
  sam_coljob_if job ();
  sam_keyeq_if key ();
  sam_stat_if stat ();

  sam_kes u_kes (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx.sink),
      .job  (job.sink),
      .key  (key.source),
      .stat (stat.solver)
  );

  // Hold both block contexts, as the sequencer does while two blocks decode, and let the
  // priority change in every cycle
  logic        [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    always_ff @(posedge clk) begin
      if (cycle == 2'd0) begin
        ctx.eps[c] <= eps_in[c];
        ctx.erase_row[c] <= erase_row_in[c];
        ctx.erase_map[c] <= erase_map_in[c];
        ctx.flags_en[c] <= flags_en_in[c];
        ctx.flag_limit[c] <= flag_limit_in[c];
      end
    end

    assign ctx.active[c] = 1'b1;
    assign ctx.slot[c] = slot_t'(c);
    assign ctx.bank[c] = bank_t'(c);
    assign ctx.missing_map[c] = '0;
    assign ctx.four_track[c] = 1'b0;
  end

  assign ctx.prio = prio_in;

  assign job.valid = job_valid;
  assign job.col = job_col;
  assign job.syn = job_syn;
  assign job.flags = job_flags;
  assign job.slot = job_slot;
  assign job.ctx = job_ctx;
  assign key.ready = key_ready;

  // Reset first, then no reset
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Remember an offer that was not taken
  logic    held;
  col_t    held_col;
  lambda_t held_lambda;
  omega_t  held_omega;
  len_t    held_len;
  gf_t     held_s0;
  eps_t    held_eps;
  logic    held_dropped;
  slot_t   held_slot;
  ctx_t    held_ctx;

  always_ff @(posedge clk) begin
    held <= rst_n && key.valid && !key.ready;
    held_col <= key.col;
    held_lambda <= key.lambda;
    held_omega <= key.omega;
    held_len <= key.len;
    held_s0 <= key.s0;
    held_eps <= key.eps;
    held_dropped <= key.dropped;
    held_slot <= key.slot;
    held_ctx <= key.ctx;
  end

  // An offer stays, unchanged with its tags, until it is taken
  always_comb begin
    if (cycle != 2'd0 && held) begin
      assert (key.valid);
      assert (key.col == held_col && key.lambda == held_lambda && key.omega == held_omega &&
              key.len == held_len && key.s0 == held_s0 && key.eps == held_eps &&
              key.dropped == held_dropped && key.slot == held_slot && key.ctx == held_ctx);
    end
  end

  // Two waiting results of different contexts go out in the order of the priority, unless one
  // is held
  always_comb begin
    if (cycle != 2'd0) begin
      assert (u_kes.key_lock == held);
      if (!held && u_kes.core_done == 2'b11 && u_kes.core_ctx[0] != u_kes.core_ctx[1]) begin
        assert (key.valid && key.ctx == prio_in);
      end
    end
  end

endmodule
