// Errors-and-erasures key equation solvers

module sam_kes
  import sam_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          sam_blkctx_if.sink  ctx,
          sam_coljob_if.sink  job,
          sam_keyeq_if.source key,
          sam_stat_if.solver  stat
);

  localparam int NumCores = 2;
  localparam int ScanGroups = 16;
  localparam int ScanGroupBits = NUM_ROWS / ScanGroups;
  localparam int ScanW = 2 * ScanGroupBits + 2 * $clog2(ScanGroups) + ScanGroups;

  logic    [NumCores-1:0] core_idle;
  logic    [NumCores-1:0] core_done;
  logic    [NumCores-1:0] core_active;
  logic    [NumCores-1:0] core_start;
  logic    [NumCores-1:0] core_take;
  col_t                   core_col        [NumCores];
  lambda_t                core_lambda     [NumCores];
  omega_t                 core_omega      [NumCores];
  len_t                   core_len        [NumCores];
  gf_t                    core_s0         [NumCores];
  eps_t                   core_eps        [NumCores];
  logic    [NumCores-1:0] core_dropped;
  slot_t                  core_slot       [NumCores];
  ctx_t                   core_ctx        [NumCores];

  logic    [NumCores-1:0] front_go;
  eps_t                   front_count     [NumCores];
  logic    [NumCores-1:0] front_dropped;
  row_t                   front_row       [NumCores];
  gf_t                    front_locator   [NumCores];
  logic    [NumCores-1:0] front_pop;
  logic    [NumCores-1:0] core_run_pop;
  logic    [NumCores-1:0] front_busy;

  logic                   erase_fresh     [NUM_CTX];
  row_t                   erase_row       [NUM_CTX];
  gf_t                    erase_locator   [NUM_CTX];
  logic    [ScanW-1:0]    erase_rest      [NUM_CTX];

  logic                   job_next;
  logic                   job_pick;
  logic                   key_next;
  logic                   key_lock;
  logic                   key_locked_core;
  logic                   key_pick;
  logic                   key_free_pick;
  logic                   key_contend;

  // dispatch jobs round robin
  assign job.ready = rst_n && |core_idle;
  assign job_pick  = core_idle[job_next] ? job_next : !job_next;

  always_comb begin
    for (int i = 0; i < NumCores; i++) begin
      core_start[i] = job.valid && job.ready && job_pick == 1'(i);
    end
  end

  // form the erasure start of each context once for both solvers
  sam_kes_start #(
      .GROUPS(ScanGroups),
      .GROUP_BITS(ScanGroupBits)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_active(ctx.active),
      .ctx_erase_map(ctx.erase_map),
      .fresh(erase_fresh),
      .first_row(erase_row),
      .first_locator(erase_locator),
      .rest_scan(erase_rest)
  );

  // instantiate the solvers
  for (genvar i = 0; i < NumCores; i++) begin : g_core
    sam_kes_front #(
        .GROUPS(ScanGroups),
        .GROUP_BITS(ScanGroupBits)
    ) u_front (
        .clk(clk),
        .rst_n(rst_n),
        .ctx_erase_map(ctx.erase_map),
        .ctx_erase_count(ctx.eps),
        .ctx_flags_en(ctx.flags_en),
        .ctx_flag_limit(ctx.flag_limit),
        .start(core_start[i]),
        .start_ctx(job.ctx),
        .start_flags(job.flags),
        .core_idle(core_idle[i]),
        .erase_fresh(erase_fresh),
        .erase_row(erase_row),
        .erase_locator(erase_locator),
        .erase_rest(erase_rest),
        .go(front_go[i]),
        .go_count(front_count[i]),
        .go_dropped(front_dropped[i]),
        .row(front_row[i]),
        .locator(front_locator[i]),
        .pop(front_pop[i]),
        .run_pop(core_run_pop[i]),
        .busy(front_busy[i])
    );

    sam_kes_core u_core (
        .clk(clk),
        .rst_n(rst_n),
        .start(core_start[i]),
        .start_col(job.col),
        .start_syn(job.syn),
        .go(front_go[i]),
        .go_count(front_count[i]),
        .go_dropped(front_dropped[i]),
        .erase_locator(front_locator[i]),
        .erase_pop(front_pop[i]),
        .run_pop(core_run_pop[i]),
        .take(core_take[i]),
        .idle(core_idle[i]),
        .done(core_done[i]),
        .active(core_active[i]),
        .res_col(core_col[i]),
        .res_lambda(core_lambda[i]),
        .res_omega(core_omega[i]),
        .res_len(core_len[i]),
        .res_s0(core_s0[i]),
        .res_eps(core_eps[i]),
        .res_dropped(core_dropped[i])
    );
  end

  // keep each job's slot and context beside its solver
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumCores; i++) begin
      if (core_start[i]) begin
        core_slot[i] <= job.slot;
        core_ctx[i]  <= job.ctx;
      end
    end
  end

  // hand off results
  // Two results of different contexts go out in the order of ctx.prio, otherwise the cores take
  // turns. A presented result stays selected until it is taken, whichever core finishes
  // meanwhile or whichever way the priority turns.
  assign key_contend = &core_done && core_ctx[0] != core_ctx[1];
  assign key_free_pick = key_contend ? (core_ctx[1] == ctx.prio) :
      (core_done[key_next] ? key_next : !key_next);
  assign key_pick = key_lock ? key_locked_core : key_free_pick;
  assign key.valid = core_done[key_pick];
  assign key.col = core_col[key_pick];
  assign key.lambda = core_lambda[key_pick];
  assign key.omega = core_omega[key_pick];
  assign key.len = core_len[key_pick];
  assign key.s0 = core_s0[key_pick];
  assign key.eps = core_eps[key_pick];
  assign key.dropped = core_dropped[key_pick];
  assign key.slot = core_slot[key_pick];
  assign key.ctx = core_ctx[key_pick];

  always_comb begin
    for (int i = 0; i < NumCores; i++) begin
      core_take[i] = key.valid && key.ready && key_pick == 1'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_next <= 1'b0;
      key_next <= 1'b0;
      key_lock <= 1'b0;
      key_locked_core <= 1'b0;
    end else begin
      if (job.valid && job.ready) begin
        job_next <= !job_pick;
      end
      if (key.valid && key.ready) begin
        key_next <= !key_pick;
      end
      key_lock <= key.valid && !key.ready;
      key_locked_core <= key_pick;
    end
  end

  // report activity
  assign stat.kes_active = core_active | front_busy;

endmodule
