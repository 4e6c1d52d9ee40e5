// Reformulated inversionless Berlekamp-Massey core

module sam_kes_core
  import sam_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      start,
    input  col_t      start_col,
    input  csyn_vec_t start_syn,
    input  logic      go,
    input  eps_t      go_count,
    input  logic      go_dropped,
    input  gf_t       erase_locator,
    output logic      erase_pop,
    output logic      run_pop,
    input  logic      take,
    output logic      idle,
    output logic      done,
    output logic      active,
    output col_t      res_col,
    output lambda_t   res_lambda,
    output omega_t    res_omega,
    output len_t      res_len,
    output gf_t       res_s0,
    output eps_t      res_eps,
    output logic      res_dropped
);

  localparam int NumSteps = NUM_CSYN;
  localparam int StepW = $clog2(NumSteps);
  localparam int OrderW = StepW + 2;

  typedef logic [StepW-1:0] step_t;
  typedef logic signed [OrderW-1:0] order_t;
  typedef gf_t [7:0] gf_basis_t;
  typedef gf_t [NUM_CSYN-1:0] poly32_t;

  typedef enum logic [1:0] {
    CORE_IDLE = 2'd0,
    CORE_RUN  = 2'd1,
    CORE_DONE = 2'd2,
    CORE_WAIT = 2'd3
  } core_state_e;

  // form value times alpha^0..alpha^7
  function automatic gf_basis_t gf_basis(input gf_t value);
    gf_basis_t basis;
    basis[0] = value;
    for (int b = 1; b < 8; b++) begin
      basis[b] = {basis[b-1][6:0], 1'b0} ^ (basis[b-1][7] ? 8'h1d : 8'h00);
    end
    return basis;
  endfunction

  // multiply through a formed basis
  function automatic gf_t gf_mul_basis(input gf_basis_t basis, input gf_t value);
    gf_t product;
    product = '0;
    for (int b = 0; b < 8; b++) begin
      product = product ^ (value[b] ? basis[b] : 8'h00);
    end
    return product;
  endfunction

  // control
  core_state_e state;
  step_t       step;
  order_t      order;
  len_t        err_len;
  eps_t        eps;
  logic        dropped;

  // datapath
  poly32_t     delta;
  poly32_t     theta;
  lambda_t     lambda;
  poly32_t     prior;
  col_t        col;
  gf_t         s0;

  // step terms
  logic        erasing;
  step_t       step_next;
  logic        swap;
  logic        last_step;
  logic        use_locator;
  gf_t         coef_data;
  gf_basis_t   gamma_basis;
  gf_basis_t   coef_basis;
  poly32_t     theta_masked;
  poly32_t     delta_next;
  poly32_t     theta_next;
  lambda_t     lambda_next;
  poly32_t     prior_next;
  order_t      order_next;
  len_t        err_len_next;
  len_t        bm_step;

  // report the state
  assign idle = state == CORE_IDLE;
  assign done = state == CORE_DONE;
  assign active = start || state == CORE_RUN;
  assign last_step = step == step_t'(NumSteps - 1);

  // classify the step
  assign swap = !erasing && delta[0] != 8'h00 && order >= 0;

  // update the polynomials
  // Delta and theta rotate down one place per step, so delta[0] is always the discrepancy and
  // delta holds Omega in natural order after 32 steps. The theta term that would wrap into x^0 is
  // masked. In an erasure step gamma stays 1 and theta tracks delta, so the same products form
  // Lambda(x)(1 + X x) and its syndrome product.
  always_comb begin
    for (int i = 0; i < NUM_CSYN; i++) begin
      theta_masked[i] = (i + int'(step) == NUM_CSYN - 1) ? 8'h00 : theta[i];
    end
    for (int i = 0; i < NUM_CSYN; i++) begin
      delta_next[i] = gf_mul_basis(gamma_basis, delta[(i+1)%NUM_CSYN]) ^
          gf_mul_basis(coef_basis, theta_masked[i]);
    end
    lambda_next[0] = gf_mul_basis(gamma_basis, lambda[0]);
    for (int m = 1; m <= NUM_CSYN; m++) begin
      lambda_next[m] = gf_mul_basis(gamma_basis, lambda[m]) ^ gf_mul_basis(coef_basis, prior[m-1]);
    end
    for (int i = 0; i < NUM_CSYN; i++) begin
      if (erasing) begin
        theta_next[i] = delta_next[i];
      end else if (swap) begin
        theta_next[i] = delta[(i+1)%NUM_CSYN];
      end else begin
        theta_next[i] = theta_masked[i];
      end
    end
    for (int m = 0; m < NUM_CSYN; m++) begin
      if (erasing) begin
        prior_next[m] = lambda_next[m];
      end else if (swap) begin
        prior_next[m] = lambda[m];
      end else begin
        prior_next[m] = (m == 0) ? 8'h00 : prior[m-1];
      end
    end
  end

  // track the errors part of the length
  assign bm_step = len_t'(step) - len_t'(eps);
  assign order_next = swap ? -order - order_t'(1) : (erasing ? order : order + order_t'(1));
  assign err_len_next = swap ? bm_step + len_t'(1) - err_len : err_len;

  // fetch the next erasure locator
  assign run_pop = state == CORE_RUN && eps > eps_t'(step) + eps_t'(1);
  assign erase_pop = go ? go_count != '0 : run_pop;

  // Form the coefficient of the next step a cycle ahead and keep it in its basis form, as gamma
  // is kept, so that the step path starts at registers. The coefficient is the fetched locator in
  // an erasure step and the discrepancy otherwise. Outside a run it is formed as if the core
  // started now, because only a start leads into a run and go arrives late.
  assign use_locator = (state == CORE_RUN) ? run_pop : go_count != '0;
  assign coef_data = (state == CORE_RUN) ? delta_next[0] :
      ((state == CORE_IDLE) ? start_syn[0] : delta[0]);

  // Load the datapath in every idle cycle rather than on start, so that the wide load enables
  // come from the state register and not from the job handshake, which carries the reset.
  // Results are read only in CORE_DONE, so the idle loads disturb nothing.
  always_ff @(posedge clk) begin
    if (state == CORE_IDLE) begin
      delta <= start_syn;
      theta <= start_syn;
      lambda <= lambda_t'(1);
      prior <= poly32_t'(1);
      gamma_basis <= gf_basis(8'h01);
      col <= start_col;
      s0 <= start_syn[0];
    end else if (state == CORE_RUN) begin
      delta  <= delta_next;
      theta  <= theta_next;
      lambda <= lambda_next;
      prior  <= prior_next;
      if (swap) begin
        gamma_basis <= gf_basis(delta[0]);
      end
    end
    coef_basis <= gf_basis(use_locator ? erase_locator : coef_data);
  end

  // Register the erasure test of the next step, because it selects every product of the step.
  // It equals eps > step in every cycle.
  assign step_next = (state == CORE_RUN) ? step + step_t'(1) :
      ((state == CORE_IDLE && start) ? '0 : step);

  // step the control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CORE_IDLE;
      step <= '0;
      order <= '0;
      err_len <= '0;
      eps <= '0;
      dropped <= 1'b0;
      erasing <= 1'b0;
    end else begin
      erasing <= go ? go_count > eps_t'(step_next) : eps > eps_t'(step_next);
      if (go) begin
        eps <= go_count;
        dropped <= go_dropped;
      end

      case (state)
        CORE_IDLE: begin
          if (start) begin
            state <= go ? CORE_RUN : CORE_WAIT;
            step <= '0;
            order <= '0;
            err_len <= '0;
          end
        end
        CORE_WAIT: begin
          if (go) begin
            state <= CORE_RUN;
          end
        end
        CORE_RUN: begin
          step <= step + step_t'(1);
          order <= order_next;
          err_len <= err_len_next;
          if (last_step) begin
            state <= CORE_DONE;
          end
        end
        CORE_DONE: begin
          if (take) begin
            state <= CORE_IDLE;
          end
        end
        default: state <= CORE_IDLE;
      endcase
    end
  end

  // drive the result
  assign res_col = col;
  assign res_lambda = lambda;
  assign res_omega = delta;
  assign res_len = len_t'(eps) + err_len;
  assign res_s0 = s0;
  assign res_eps = eps;
  assign res_dropped = dropped;

endmodule
