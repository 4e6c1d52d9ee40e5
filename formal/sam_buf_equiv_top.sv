// Buffer with flat ports for equivalence checks

module sam_buf_equiv_top
  import sam_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   ing_valid,
    input  slot_t  ing_slot,
    input  slice_t ing_slice,
    input  row_t   ing_row,
    input  word_t  ing_wdata,
    input  logic   syn_valid,
    input  logic   syn_write,
    input  slot_t  syn_slot,
    input  slice_t syn_slice,
    input  row_t   syn_row,
    input  word_t  syn_wdata,
    input  logic   cmb_valid,
    input  slot_t  cmb_slot,
    input  slice_t cmb_slice,
    input  row_t   cmb_row,
    input  word_t  cmb_wdata,
    input  logic   drain_valid,
    input  slot_t  drain_slot,
    input  slice_t drain_slice,
    input  row_t   drain_row,
    input  logic   col_valid,
    input  slot_t  col_slot,
    input  row_t   col_row,
    input  col_t   col_col,
    input  gf_t    col_value,
    input  logic   row_valid,
    input  slot_t  row_slot,
    input  row_t   row_row,
    input  col_t   row_col,
    input  gf_t    row_value,
    output logic   ing_ready,
    output logic   syn_ready,
    output logic   cmb_ready,
    output logic   drain_ready,
    output logic   syn_rsp_valid,
    output word_t  syn_rsp_rdata,
    output logic   drain_rsp_valid,
    output word_t  drain_rsp_rdata,
    output logic   col_ready,
    output logic   row_ready,
    output logic [NUM_SLOTS-1:0] slot_idle,
    output logic [1:0] buf_rd
);

  sam_bufport_if ing ();
  sam_bufport_if syn ();
  sam_bufport_if cmb ();
  sam_bufport_if drain ();
  sam_corr_if col ();
  sam_corr_if row ();
  sam_bufstat_if bufstat ();
  sam_stat_if stat ();

  // requests outside the port rules are dropped, identically on both sides
  always_comb begin
    ing.req_valid = ing_valid && int'(ing_slot) < NUM_SLOTS && int'(ing_slice) < NUM_SLICES;
    ing.req_write = 1'b1;
    ing.req_slot = ing_slot;
    ing.req_slice = ing_slice;
    ing.req_row = ing_row;
    ing.req_wdata = ing_wdata;
    syn.req_valid = syn_valid && int'(syn_slot) < NUM_SLOTS && int'(syn_slice) < NUM_SLICES;
    syn.req_write = syn_write;
    syn.req_slot = syn_slot;
    syn.req_slice = syn_slice;
    syn.req_row = syn_row;
    syn.req_wdata = syn_wdata;
    cmb.req_valid = cmb_valid && int'(cmb_slot) < NUM_SLOTS && int'(cmb_slice) < NUM_SLICES;
    cmb.req_write = 1'b1;
    cmb.req_slot = cmb_slot;
    cmb.req_slice = cmb_slice;
    cmb.req_row = cmb_row;
    cmb.req_wdata = cmb_wdata;
    drain.req_valid = drain_valid && int'(drain_slot) < NUM_SLOTS && int'(drain_slice) < NUM_SLICES;
    drain.req_write = 1'b0;
    drain.req_slot = drain_slot;
    drain.req_slice = drain_slice;
    drain.req_row = drain_row;
    drain.req_wdata = '0;
    col.valid = col_valid && int'(col_slot) < NUM_SLOTS && int'(col_col) < NUM_COLS;
    col.slot = col_slot;
    col.row = col_row;
    col.col = col_col;
    col.value = col_value;
    row.valid = row_valid && int'(row_slot) < NUM_SLOTS && int'(row_col) < NUM_COLS;
    row.slot = row_slot;
    row.row = row_row;
    row.col = row_col;
    row.value = row_value;
  end

  sam_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .ing_port(ing.buffer),
      .syn_port(syn.buffer),
      .cmb_port(cmb.buffer),
      .drain_port(drain.buffer),
      .col_corr(col.sink),
      .row_corr(row.sink),
      .bufstat(bufstat.buffer),
      .stat(stat.buffer)
  );

  // read data only where it is valid
  assign ing_ready       = ing.req_ready;
  assign syn_ready       = syn.req_ready;
  assign cmb_ready       = cmb.req_ready;
  assign drain_ready     = drain.req_ready;
  assign syn_rsp_valid   = syn.rsp_valid;
  assign syn_rsp_rdata   = syn.rsp_valid ? syn.rsp_rdata : '0;
  assign drain_rsp_valid = drain.rsp_valid;
  assign drain_rsp_rdata = drain.rsp_valid ? drain.rsp_rdata : '0;
  assign col_ready       = col.ready;
  assign row_ready       = row.ready;
  assign slot_idle       = bufstat.slot_idle;
  assign buf_rd          = stat.buf_rd;

endmodule
