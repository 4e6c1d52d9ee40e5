// Combine decision tap for the retention reference

module sam_tb_retain_tap
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic combine,
    input blk_t block
);
  import sam_tb_pkg::*;

  // Sample at the falling edge, so that the reference takes the decision at the rising edge that
  // ends its cycle together with the probe's events of that cycle, whatever order the edge's
  // processes run in. The reference predicts the outcome itself and keeps the sequencer's choice
  // only to compare it.
  always @(negedge clk) begin
    if (rst_n && decide) hub.retain.on_decide(combine, int'(block));
  end
endmodule

bind sam_seq sam_tb_retain_tap u_tb_retain_tap (
    .clk(clk),
    .rst_n(rst_n),
    .decide(u_retain.decide),
    .combine(u_retain.combine),
    .block(u_retain.out_desc[DB_BLOCK_LSB+:16])
);
