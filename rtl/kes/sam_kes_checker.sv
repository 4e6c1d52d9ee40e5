// Solver checks

module sam_kes_checker
  import sam_pkg::*;
#(
    parameter int NumCores = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_valid,
    input logic                       job_ready,
    input row_map_t                   job_flags,
    input col_t                       job_col,
    input slot_t                      job_slot,
    input ctx_t                       job_ctx,
    input logic                       ctx_active     [NUM_CTX],
    input eps_t                       ctx_eps        [NUM_CTX],
    input row_map_t                   ctx_erase_map  [NUM_CTX],
    input logic                       ctx_flags_en   [NUM_CTX],
    input flag_limit_t                ctx_flag_limit [NUM_CTX],
    input ctx_t                       prio,
    input logic                       key_valid,
    input logic                       key_ready,
    input col_t                       key_col,
    input lambda_t                    key_lambda,
    input omega_t                     key_omega,
    input len_t                       key_len,
    input gf_t                        key_s0,
    input eps_t                       key_eps,
    input logic                       key_dropped,
    input slot_t                      key_slot,
    input ctx_t                       key_ctx,
    input logic        [NumCores-1:0] core_idle,
    input logic        [NumCores-1:0] core_done,
    input logic        [NumCores-1:0] core_active,
    input logic        [NumCores-1:0] core_start,
    input eps_t                       core_eps     [NumCores],
    input logic        [NumCores-1:0] core_dropped,
    input logic        [NumCores-1:0] front_go,
    input eps_t                       front_count  [NumCores],
    input logic        [NumCores-1:0] front_dropped,
    input row_t                       front_row    [NumCores],
    input logic        [NumCores-1:0] front_pop,
    input logic        [NumCores-1:0] front_busy,
    input logic                       erase_fresh    [NUM_CTX],
    input row_t                       erase_row      [NUM_CTX]
);

  localparam int FrontCycles = 3;

  typedef struct packed {
    col_t  col;
    slot_t slot;
    ctx_t  ctx;
  } tag_t;

  // constants of the job's context
  eps_t        eps;
  row_map_t    erase_map;
  logic        flags_en;
  flag_limit_t flag_limit;

  assign eps        = ctx_eps[job_ctx];
  assign erase_map  = ctx_erase_map[job_ctx];
  assign flags_en   = ctx_flags_en[job_ctx];
  assign flag_limit = ctx_flag_limit[job_ctx];

  // tag of the job in each core
  tag_t                tags      [NumCores];
  logic [NumCores-1:0] key_match;
  logic                key_held;
  logic [15:0]         jobs_open [NUM_CTX];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumCores; i++) begin
      if (core_start[i]) begin
        tags[i] <= '{col: job_col, slot: job_slot, ctx: job_ctx};
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumCores; i++) begin
      key_match[i] = core_done[i] && tags[i] == {key_col, key_slot, key_ctx};
    end
  end

  // count open jobs of each context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_held <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        jobs_open[c] <= '0;
      end
    end else begin
      key_held <= key_valid && !key_ready;
      for (int c = 0; c < NUM_CTX; c++) begin
        jobs_open[c] <= jobs_open[c] + 16'(job_valid && job_ready && job_ctx == ctx_t'(c))
            - 16'(key_valid && key_ready && key_ctx == ctx_t'(c));
      end
    end
  end

  // check the key hand-off
  a_key_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid && !key_ready |=> key_valid && $stable(
      {key_col, key_lambda, key_omega, key_len, key_s0, key_eps, key_dropped, key_slot, key_ctx}
  ))
  else $error("key changed before it was taken");

  a_key_length :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> key_len <= len_t'(NUM_CSYN))
  else $error("key length above 32");

  a_key_scale :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> key_lambda[0] != 8'h00)
  else $error("key with a zero constant term");

  a_key_erasures :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid |-> key_eps <= eps_t'(MAX_ERASURES) && key_len >= len_t'(key_eps))
  else $error("key with more than 32 erasures or a length below them");

  // check that every result carries the tag of a job held in a core
  a_key_tag :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> |key_match)
  else $error("key column %0d slot %0d context %0d matches no held job", key_col, key_slot,
              key_ctx);

  a_key_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid && key_ready |-> jobs_open[key_ctx] != '0)
  else $error("key of context %0d with no open job", key_ctx);

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(jobs_open[0]) + 32'(jobs_open[1]) <= NumCores)
  else $error("more open jobs than cores");

  // Check the hand-off order when two results of different contexts wait and none is held.
  a_key_prio :
  assert property (@(posedge clk) disable iff (!rst_n)
    &core_done && tags[0].ctx != tags[1].ctx && !key_held |-> key_ctx == prio)
  else $error("key of context %0d went ahead of the priority context", key_ctx);

  // check job intake
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !job_ready)
  else $error("job ready in reset");

  a_job_erasures :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> eps <= eps_t'(MAX_ERASURES))
  else $error("job with more than 32 erasures");

  a_job_eps :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready |-> eps == eps_t'($countones(
      erase_map
  )))
  else $error("job taken while eps is not the size of the erasure map");

  // check that the context holds during a decode
  // Compare with registered copies, because the fields of a context and its active bit rise
  // together.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    localparam int FieldsW = $bits(row_map_t) + $bits(eps_t) + 1 + $bits(flag_limit_t);

    logic               active_last;
    logic [FieldsW-1:0] fields;
    logic [FieldsW-1:0] fields_last;

    assign fields = {ctx_erase_map[c], ctx_eps[c], ctx_flags_en[c], ctx_flag_limit[c]};

    always_ff @(posedge clk) begin
      active_last <= rst_n && ctx_active[c];
      fields_last <= fields;
    end

    a_ctx_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      active_last && ctx_active[c] |-> fields == fields_last)
    else $error("block context %0d changed during a decode", c);
  end

  // check the shared erasure start of each context
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_start
    a_start_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      erase_fresh[c] && ctx_active[c] && ctx_erase_map[c] != '0
        |-> ctx_erase_map[c][erase_row[c]]
        && (ctx_erase_map[c] & ((row_map_t'(1) << erase_row[c]) - row_map_t'(1))) == '0)
    else $error("erasure start of context %0d is not the lowest row of its map", c);
  end

  // erasure rule of each column
  row_map_t union_now;
  logic     union_now_fits;
  row_map_t chosen_now;
  logic     dropped_now;

  assign union_now = erase_map | job_flags;
  assign union_now_fits = flags_en && $countones(union_now) <= int'(flag_limit);
  assign chosen_now = union_now_fits ? union_now : erase_map;
  assign dropped_now = flags_en && (job_flags & ~erase_map) != '0 && !union_now_fits;

  for (genvar i = 0; i < NumCores; i++) begin : g_core
    row_map_t chosen_held;
    logic     dropped_held;
    row_map_t fed_held;
    row_map_t chosen;
    logic     dropped;
    row_map_t fed;

    // follow the chosen map and the rows fed so far
    assign chosen  = core_start[i] ? chosen_now : chosen_held;
    assign dropped = core_start[i] ? dropped_now : dropped_held;
    assign fed     = core_start[i] ? '0 : fed_held;

    always_ff @(posedge clk) begin
      if (core_start[i]) begin
        chosen_held  <= chosen_now;
        dropped_held <= dropped_now;
      end
      if (core_start[i] || front_pop[i]) begin
        fed_held <= fed | (front_pop[i] ? row_map_t'(1) << front_row[i] : '0);
      end
    end

    a_go_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      front_go[i] |-> front_count[i] == eps_t'($countones(
        chosen
    )))
    else $error("core %0d started with a count that breaks the erasure rule", i);

    a_go_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
      front_go[i] |-> front_dropped[i] == dropped)
    else $error("core %0d started with a wrong dropped bit", i);

    a_row_chosen :
    assert property (@(posedge clk) disable iff (!rst_n) front_pop[i] |-> chosen[front_row[i]])
    else $error("core %0d fed row %0d outside its erasures", i, front_row[i]);

    a_row_once :
    assert property (@(posedge clk) disable iff (!rst_n) front_pop[i] |-> !fed[front_row[i]])
    else $error("core %0d fed row %0d twice", i, front_row[i]);

    a_rows_all :
    assert property (@(posedge clk) disable iff (!rst_n) core_done[i] |-> fed_held == chosen_held)
    else $error("core %0d finished without every erasure row", i);

    a_result_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      core_done[i] |-> core_eps[i] == eps_t'($countones(
        chosen_held
    )) && core_dropped[i] == dropped_held)
    else $error("core %0d result with a wrong eps or dropped bit", i);

    // check each core's start and its run of 32 steps
    a_go_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      front_go[i] |-> core_start[i] || (!core_idle[i] && !core_active[i] && !core_done[i]))
    else $error("core %0d started while busy", i);

    a_front_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      core_start[i] && !front_go[i] |=> (front_busy[i] && !front_go[i]) [* FrontCycles - 1]
        ##1 front_go[i])
    else $error("core %0d front stage did not start the core after %0d cycles", i, FrontCycles);

    a_core_run :
    assert property (@(posedge clk) disable iff (!rst_n)
      front_go[i] |=> (core_active[i] && !core_idle[i] && !core_done[i]) [* NUM_CSYN]
        ##1 (core_done[i] && !core_active[i]))
    else $error("core %0d did not finish in 32 steps", i);

    a_core_still :
    assert property (@(posedge clk) disable iff (!rst_n) core_done[i] |-> !core_active[i])
    else $error("core %0d active while holding a result", i);
  end

endmodule

bind sam_kes sam_kes_checker #(
    .NumCores(NumCores)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_flags(job.flags),
    .job_col(job.col),
    .job_slot(job.slot),
    .job_ctx(job.ctx),
    .ctx_active(ctx.active),
    .ctx_eps(ctx.eps),
    .ctx_erase_map(ctx.erase_map),
    .ctx_flags_en(ctx.flags_en),
    .ctx_flag_limit(ctx.flag_limit),
    .prio(ctx.prio),
    .key_valid(key.valid),
    .key_ready(key.ready),
    .key_col(key.col),
    .key_lambda(key.lambda),
    .key_omega(key.omega),
    .key_len(key.len),
    .key_s0(key.s0),
    .key_eps(key.eps),
    .key_dropped(key.dropped),
    .key_slot(key.slot),
    .key_ctx(key.ctx),
    .core_idle(core_idle),
    .core_done(core_done),
    .core_active(core_active),
    .core_start(core_start),
    .core_eps(core_eps),
    .core_dropped(core_dropped),
    .front_go(front_go),
    .front_count(front_count),
    .front_dropped(front_dropped),
    .front_row(front_row),
    .front_pop(front_pop),
    .front_busy(front_busy),
    .erase_fresh(erase_fresh),
    .erase_row(erase_row)
);
