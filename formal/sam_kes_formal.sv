// Solver output handshake proof harness

module sam_kes_formal
  import sam_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        job_valid,
    input col_t        job_col,
    input csyn_vec_t   job_syn,
    input row_map_t    job_flags,
    input logic        key_ready,
    input eps_t        eps_in,
    input erase_list_t erase_row_in,
    input row_map_t    erase_map_in,
    input logic        flags_en_in,
    input flag_limit_t flag_limit_in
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

  // Hold the block context, as the sequencer does while a block decodes
  logic        [1:0] cycle = 2'd0;
  eps_t              eps;
  erase_list_t       erase_row;
  row_map_t          erase_map;
  logic              flags_en;
  flag_limit_t       flag_limit;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
    if (cycle == 2'd0) begin
      eps <= eps_in;
      erase_row <= erase_row_in;
      erase_map <= erase_map_in;
      flags_en <= flags_en_in;
      flag_limit <= flag_limit_in;
    end
  end

  assign ctx.active[0] = 1'b1;
  assign ctx.slot[0] = '0;
  assign ctx.bank[0] = '0;
  assign ctx.eps[0] = eps;
  assign ctx.erase_row[0] = erase_row;
  assign ctx.erase_map[0] = erase_map;
  assign ctx.missing_map[0] = '0;
  assign ctx.four_track[0] = 1'b0;
  assign ctx.flags_en[0] = flags_en;
  assign ctx.flag_limit[0] = flag_limit;
  assign ctx.active[1] = 1'b0;
  assign ctx.slot[1] = '0;
  assign ctx.bank[1] = '0;
  assign ctx.eps[1] = '0;
  assign ctx.erase_row[1] = '0;
  assign ctx.erase_map[1] = '0;
  assign ctx.missing_map[1] = '0;
  assign ctx.four_track[1] = 1'b0;
  assign ctx.flags_en[1] = 1'b0;
  assign ctx.flag_limit[1] = '0;
  assign ctx.prio = '0;

  assign job.valid = job_valid;
  assign job.col = job_col;
  assign job.syn = job_syn;
  assign job.flags = job_flags;
  assign job.slot = '0;
  assign job.ctx = '0;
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

  always_ff @(posedge clk) begin
    held <= rst_n && key.valid && !key.ready;
    held_col <= key.col;
    held_lambda <= key.lambda;
    held_omega <= key.omega;
    held_len <= key.len;
    held_s0 <= key.s0;
    held_eps <= key.eps;
    held_dropped <= key.dropped;
  end

  // An offer stays, unchanged, until it is taken
  always_comb begin
    if (cycle != 2'd0 && held) begin
      assert (key.valid);
      assert (key.col == held_col && key.lambda == held_lambda && key.omega == held_omega &&
              key.len == held_len && key.s0 == held_s0 && key.eps == held_eps &&
              key.dropped == held_dropped);
    end
  end

endmodule
