// Tap of the row corrections to the syndrome store

module sam_tb_corr_tap (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready
);
  import sam_tb_pkg::*;

  always @(negedge clk) corr_aim.sample(rst_n, valid, ready);
endmodule

bind sam_row sam_tb_corr_tap u_tb_corr_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(corr_syn.valid),
    .ready(corr_syn.ready)
);
