// Block buffer assertions

module sam_buf_checker
  import sam_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ing_valid,
    input logic                    ing_ready,
    input logic                    ing_write,
    input slot_t                   ing_slot,
    input slice_t                  ing_slice,
    input logic                    syn_valid,
    input logic                    syn_ready,
    input logic                    syn_write,
    input slot_t                   syn_slot,
    input slice_t                  syn_slice,
    input logic                    syn_rsp_valid,
    input logic                    cmb_valid,
    input logic                    cmb_ready,
    input logic                    cmb_write,
    input slot_t                   cmb_slot,
    input slice_t                  cmb_slice,
    input logic                    cmb_rsp_valid,
    input logic                    drain_valid,
    input logic                    drain_ready,
    input logic                    drain_write,
    input slot_t                   drain_slot,
    input slice_t                  drain_slice,
    input logic                    drain_rsp_valid,
    input logic                    col_valid,
    input logic                    col_ready,
    input slot_t                   col_slot,
    input col_t                    col_col,
    input logic   [          26:0] col_payload,
    input logic                    row_valid,
    input logic                    row_ready,
    input slot_t                   row_slot,
    input col_t                    row_col,
    input logic   [          26:0] row_payload,
    input logic                    col_skid_valid,
    input logic                    row_skid_valid,
    input logic                    col_fire,
    input logic                    row_fire,
    input logic   [ NUM_SLOTS-1:0] slot_idle,
    input logic   [ NUM_SLOTS-1:0] slot_busy,
    input logic   [ NUM_SLOTS-1:0] bank_slot_busy [NUM_SLICES],
    input logic                    col_head_valid,
    input slot_t                   col_head_slot,
    input logic                    row_head_valid,
    input slot_t                   row_head_slot,
    input slot_t                   col_skid_slot,
    input slot_t                   row_skid_slot
);

  logic syn_read_fire;
  logic drain_read_fire;

  assign syn_read_fire   = syn_valid && syn_ready && !syn_write;
  assign drain_read_fire = drain_valid && drain_ready;

  // ingest is never refused
  a_ing_ready :
  assert property (@(posedge clk) rst_n |-> ing_ready);

  // no port accepts a request during reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !ing_ready && !syn_ready && !cmb_ready && !drain_ready && !col_ready && !row_ready);

  // port usage
  a_ing_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid |-> ing_write);

  a_cmb_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) cmb_valid |-> cmb_write);

  a_cmb_no_response :
  assert property (@(posedge clk) disable iff (!rst_n) !cmb_rsp_valid);

  a_drain_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> !drain_write);

  // addresses in range
  a_ing_address :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid |->
      ing_slot < slot_t'(NUM_SLOTS) && ing_slice < slice_t'(NUM_SLICES));

  a_syn_address :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |->
      syn_slot < slot_t'(NUM_SLOTS) && syn_slice < slice_t'(NUM_SLICES));

  a_cmb_address :
  assert property (@(posedge clk) disable iff (!rst_n) cmb_valid |->
      cmb_slot < slot_t'(NUM_SLOTS) && cmb_slice < slice_t'(NUM_SLICES));

  a_drain_address :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |->
      drain_slot < slot_t'(NUM_SLOTS) && drain_slice < slice_t'(NUM_SLICES));

  a_col_corr_address :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |->
      col_slot < slot_t'(NUM_SLOTS) && col_col < col_t'(NUM_COLS));

  a_row_corr_address :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |->
      row_slot < slot_t'(NUM_SLOTS) && row_col < col_t'(NUM_COLS));

  // correction sources hold their transfer until accepted
  a_col_corr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid && !col_ready |=>
      col_valid && $stable(
      col_payload
  ));

  a_row_corr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !row_ready |=>
      row_valid && $stable(
      row_payload
  ));

  // a correction port refuses exactly while its skid register is full or in reset
  // The sampled rst_n is compared, because the disable condition sees the new
  // value at the edge that ends reset while the ports are sampled before it.
  a_col_skid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) col_ready == (rst_n && !col_skid_valid));

  a_row_skid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_ready == (rst_n && !row_skid_valid));

  // a refused correction stays held until its bank takes it
  a_col_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) col_skid_valid && !col_fire |=>
      col_skid_valid);

  a_row_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) row_skid_valid && !row_fire |=>
      row_skid_valid);

  // read data returns exactly two cycles after the request
  a_syn_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_read_fire |-> ##BUF_RD_LAT syn_rsp_valid);

  a_syn_response :
  assert property (@(posedge clk) disable iff (!rst_n) syn_rsp_valid |-> $past(
      syn_read_fire, BUF_RD_LAT
  ));

  a_drain_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read_fire |-> ##BUF_RD_LAT drain_rsp_valid);

  a_drain_response :
  assert property (@(posedge clk) disable iff (!rst_n) drain_rsp_valid |-> $past(
      drain_read_fire, BUF_RD_LAT
  ));

  // A slot reported idle holds nothing past the ports, because whatever it holds now was
  // already inside or at a port in the cycle that was sampled.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic banks_busy;

    always_comb begin
      banks_busy = 1'b0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        banks_busy = banks_busy || bank_slot_busy[slice][slot];
      end
    end

    a_slot_idle_empty :
    assert property (@(posedge clk) disable iff (!rst_n) slot_idle[slot] |->
        !banks_busy && !(col_head_valid && col_head_slot == slot_t'(slot)) &&
        !(row_head_valid && row_head_slot == slot_t'(slot)) &&
        !(col_skid_valid && col_skid_slot == slot_t'(slot)) &&
        !(row_skid_valid && row_skid_slot == slot_t'(slot)));

    // The sampled rst_n is part of the antecedent, because the register takes its reset value
    // at the edge that ends a one-cycle reset.
    a_slot_idle_late :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && slot_busy[slot] |=> !slot_idle[slot]);
  end

endmodule

bind sam_buf sam_buf_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ing_valid(ing_port.req_valid),
    .ing_ready(ing_port.req_ready),
    .ing_write(ing_port.req_write),
    .ing_slot(ing_port.req_slot),
    .ing_slice(ing_port.req_slice),
    .syn_valid(syn_port.req_valid),
    .syn_ready(syn_port.req_ready),
    .syn_write(syn_port.req_write),
    .syn_slot(syn_port.req_slot),
    .syn_slice(syn_port.req_slice),
    .syn_rsp_valid(syn_port.rsp_valid),
    .cmb_valid(cmb_port.req_valid),
    .cmb_ready(cmb_port.req_ready),
    .cmb_write(cmb_port.req_write),
    .cmb_slot(cmb_port.req_slot),
    .cmb_slice(cmb_port.req_slice),
    .cmb_rsp_valid(cmb_port.rsp_valid),
    .drain_valid(drain_port.req_valid),
    .drain_ready(drain_port.req_ready),
    .drain_write(drain_port.req_write),
    .drain_slot(drain_port.req_slot),
    .drain_slice(drain_port.req_slice),
    .drain_rsp_valid(drain_port.rsp_valid),
    .col_valid(col_corr.valid),
    .col_ready(col_corr.ready),
    .col_slot(col_corr.slot),
    .col_col(col_corr.col),
    .col_payload({col_corr.slot, col_corr.row, col_corr.col, col_corr.value}),
    .row_valid(row_corr.valid),
    .row_ready(row_corr.ready),
    .row_slot(row_corr.slot),
    .row_col(row_corr.col),
    .row_payload({row_corr.slot, row_corr.row, row_corr.col, row_corr.value}),
    .col_skid_valid(u_col_skid.skid_valid),
    .row_skid_valid(u_row_skid.skid_valid),
    .col_fire(col_fire),
    .row_fire(row_fire),
    .slot_idle(bufstat.slot_idle),
    .slot_busy(slot_busy),
    .bank_slot_busy(bank_slot_busy),
    .col_head_valid(col_in_valid),
    .col_head_slot(col_in.slot),
    .row_head_valid(row_in_valid),
    .row_head_slot(row_in.slot),
    .col_skid_slot(col_skid.slot),
    .row_skid_slot(row_skid.slot)
);
