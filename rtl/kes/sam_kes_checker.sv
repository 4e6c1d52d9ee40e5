// Solver checks

module sam_kes_checker
  import sam_pkg::*;
#(
    parameter int NumCores = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_valid,
    input logic                   job_ready,
    input eps_t                   eps,
    input logic                   key_valid,
    input logic                   key_ready,
    input col_t                   key_col,
    input lambda_t                key_lambda,
    input omega_t                 key_omega,
    input len_t                   key_len,
    input gf_t                    key_s0,
    input logic    [NumCores-1:0] core_idle,
    input logic    [NumCores-1:0] core_done,
    input logic    [NumCores-1:0] core_active
);

  // check the key hand-off
  a_key_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid && !key_ready |=> key_valid && $stable(
      {key_col, key_lambda, key_omega, key_len, key_s0}
  ))
  else $error("key changed before it was taken");

  a_key_length :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> key_len <= len_t'(NUM_CSYN))
  else $error("key length above 32");

  a_key_scale :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> key_lambda[0] != 8'h00)
  else $error("key with a zero constant term");

  // check job intake
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !job_ready)
  else $error("job ready in reset");

  a_job_erasures :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> eps <= eps_t'(MAX_ERASURES))
  else $error("job with more than 32 erasures");

  // check each core's run of load plus 32 steps
  for (genvar i = 0; i < NumCores; i++) begin : g_core
    a_core_run :
    assert property (@(posedge clk) disable iff (!rst_n)
      core_idle[i] && core_active[i] |=> (core_active[i] && !core_idle[i] && !core_done[i]) [* NUM_CSYN]
        ##1 (core_done[i] && !core_active[i]))
    else $error("core %0d did not finish in 33 cycles", i);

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
    .eps(ctx.eps),
    .key_valid(key.valid),
    .key_ready(key.ready),
    .key_col(key.col),
    .key_lambda(key.lambda),
    .key_omega(key.omega),
    .key_len(key.len),
    .key_s0(key.s0),
    .core_idle(core_idle),
    .core_done(core_done),
    .core_active(core_active)
);
