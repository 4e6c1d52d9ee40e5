// Solver core assertions

module sam_kes_core_checker
  import sam_pkg::*;
#(
    parameter int STEP_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              running,
    input logic              erasing,
    input eps_t              eps,
    input logic [STEP_W-1:0] step,
    input gf_t               discrepancy,
    input logic              erase_pop,
    input gf_t               erase_locator,
    input gf_t  [       7:0] coef_basis
);

  // value times alpha^0..alpha^7
  function automatic logic [7:0][7:0] basis_of(input gf_t value);
    logic [7:0][7:0] basis;
    basis[0] = value;
    for (int b = 1; b < 8; b++) begin
      basis[b] = {basis[b-1][6:0], 1'b0} ^ (basis[b-1][7] ? 8'h1d : 8'h00);
    end
    return basis;
  endfunction

  // keep the last fetched locator, as the step reads it
  gf_t locator;

  always_ff @(posedge clk) begin
    if (erase_pop) begin
      locator <= erase_locator;
    end
  end

  // the registered erasure test matches the count and the step
  a_erasing :
  assert property (@(posedge clk) disable iff (!rst_n) erasing == (eps > eps_t'(step)));

  // the coefficient formed a cycle ahead is the locator in an erasure step, else the discrepancy
  a_coef :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> coef_basis == basis_of(
      erasing ? locator : discrepancy
  ));

endmodule

bind sam_kes_core sam_kes_core_checker #(
    .STEP_W(StepW)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .running(state == CORE_RUN),
    .erasing(erasing),
    .eps(eps),
    .step(step),
    .discrepancy(delta[0]),
    .erase_pop(erase_pop),
    .erase_locator(erase_locator),
    .coef_basis(coef_basis)
);
