// Buffer bank assertions

module sam_buf_bank_checker
  import sam_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ing_request,
    input slot_t                 ing_slot,
    input logic                  syn_request,
    input slot_t                 syn_slot,
    input logic                  cmb_request,
    input slot_t                 cmb_slot,
    input logic                  drain_request,
    input slot_t                 drain_slot,
    input logic  [NUM_SLOTS-1:0] ing_sel,
    input logic  [NUM_SLOTS-1:0] syn_sel,
    input logic  [NUM_SLOTS-1:0] cmb_sel,
    input logic  [NUM_SLOTS-1:0] drain_sel,
    input logic  [NUM_SLOTS-1:0] corr_sel
);

  logic [NUM_SLOTS-1:0] ing_on;
  logic [NUM_SLOTS-1:0] syn_on;
  logic [NUM_SLOTS-1:0] cmb_on;
  logic [NUM_SLOTS-1:0] drain_on;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign ing_on[slot]   = ing_request && ing_slot == slot_t'(slot);
    assign syn_on[slot]   = syn_request && syn_slot == slot_t'(slot);
    assign cmb_on[slot]   = cmb_request && cmb_slot == slot_t'(slot);
    assign drain_on[slot] = drain_request && drain_slot == slot_t'(slot);

    // at most one client per macro and cycle
    a_one_client :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {ing_sel[slot], syn_sel[slot], cmb_sel[slot], drain_sel[slot], corr_sel[slot]}
    ));

    // each port is served exactly when no port above it asks for the macro, as its ready says
    a_ing_served :
    assert property (@(posedge clk) disable iff (!rst_n) ing_sel[slot] == ing_on[slot]);

    a_syn_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        syn_sel[slot] == (syn_on[slot] && !ing_on[slot]));

    a_cmb_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmb_sel[slot] == (cmb_on[slot] && !ing_on[slot] && !syn_on[slot]));

    a_drain_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_sel[slot] == (drain_on[slot] && !ing_on[slot] && !syn_on[slot] && !cmb_on[slot]));

    // the correction engine takes only a macro that no port asks for
    a_corr_yields :
    assert property (@(posedge clk) disable iff (!rst_n) corr_sel[slot] |->
        !ing_on[slot] && !syn_on[slot] && !cmb_on[slot] && !drain_on[slot]);
  end

endmodule

bind sam_buf_bank sam_buf_bank_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ing_request(ing_request),
    .ing_slot(ing_slot),
    .syn_request(syn_request),
    .syn_slot(syn_slot),
    .cmb_request(cmb_request),
    .cmb_slot(cmb_slot),
    .drain_request(drain_request),
    .drain_slot(drain_slot),
    .ing_sel(ing_sel),
    .syn_sel(syn_sel),
    .cmb_sel(cmb_sel),
    .drain_sel(drain_sel),
    .corr_sel(corr_sel)
);
