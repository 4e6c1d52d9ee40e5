// Buffer bank assertions

module sam_buf_bank_checker
  import sam_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  ing_fire,
    input slot_t ing_slot,
    input logic  syn_fire,
    input slot_t syn_slot,
    input logic  cmb_fire,
    input slot_t cmb_slot,
    input logic  drain_fire,
    input slot_t drain_slot,
    input logic  corr_op_valid,
    input logic  op_grant,
    input slot_t corr_op_slot
);

  logic corr_fire;

  assign corr_fire = corr_op_valid && op_grant;

  // at most one client per macro and cycle
  a_ing_syn :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_fire && syn_fire |-> ing_slot != syn_slot);

  a_ing_cmb :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_fire && cmb_fire |-> ing_slot != cmb_slot);

  a_syn_cmb :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_fire && cmb_fire |-> syn_slot != cmb_slot);

  a_cmb_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_fire && drain_fire |-> cmb_slot != drain_slot);

  a_ing_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_fire && drain_fire |-> ing_slot != drain_slot);

  a_syn_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_fire && drain_fire |-> syn_slot != drain_slot);

  a_corr_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_fire && drain_fire |-> corr_op_slot != drain_slot);

  a_corr_ing :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_fire && ing_fire |-> corr_op_slot != ing_slot);

  a_corr_syn :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_fire && syn_fire |-> corr_op_slot != syn_slot);

  a_corr_cmb :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_fire && cmb_fire |-> corr_op_slot != cmb_slot);

endmodule

bind sam_buf_bank sam_buf_bank_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ing_fire(ing_fire),
    .ing_slot(ing_slot),
    .syn_fire(syn_fire),
    .syn_slot(syn_slot),
    .cmb_fire(cmb_fire),
    .cmb_slot(cmb_slot),
    .drain_fire(drain_fire),
    .drain_slot(drain_slot),
    .corr_op_valid(corr_op_valid),
    .op_grant(op_grant),
    .corr_op_slot(corr_op_slot)
);
