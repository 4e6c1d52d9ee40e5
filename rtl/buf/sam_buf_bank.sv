// Buffer slice bank

module sam_buf_bank
  import sam_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  ing_request,
    input  slot_t ing_slot,
    input  row_t  ing_row,
    input  word_t ing_wdata,
    input  logic  syn_request,
    input  logic  syn_write,
    input  slot_t syn_slot,
    input  row_t  syn_row,
    input  word_t syn_wdata,
    input  logic  cmb_request,
    input  slot_t cmb_slot,
    input  row_t  cmb_row,
    input  word_t cmb_wdata,
    input  logic  drain_request,
    input  slot_t drain_slot,
    input  row_t  drain_row,
    input  logic  corr_push,
    input  slot_t corr_slot,
    input  row_t  corr_row,
    input  lane_t corr_lane,
    input  gf_t   corr_value,
    output logic  corr_full,
    output logic  [NUM_SLOTS-1:0] corr_slot_busy,
    output word_t rdata        [NUM_SLOTS]
);

  logic corr_op_valid;
  slot_t corr_op_slot;
  logic op_write;
  row_t op_row;
  word_t op_wdata;
  logic op_grant;

  logic [NUM_SLOTS-1:0] ing_sel;
  logic [NUM_SLOTS-1:0] syn_sel;
  logic [NUM_SLOTS-1:0] cmb_sel;
  logic [NUM_SLOTS-1:0] drain_sel;
  logic [NUM_SLOTS-1:0] corr_sel;

  // correction engine
  sam_buf_corr #(
      .DEPTH(QUEUE_DEPTH)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .push(corr_push),
      .push_slot(corr_slot),
      .push_row(corr_row),
      .push_lane(corr_lane),
      .push_value(corr_value),
      .full(corr_full),
      .slot_busy(corr_slot_busy),
      .op_valid(corr_op_valid),
      .op_write(op_write),
      .op_slot(corr_op_slot),
      .op_row(op_row),
      .op_wdata(op_wdata),
      .op_grant(op_grant),
      .rdata(rdata)
  );

  // The requests of this bank are arbitrated again here, by the same priority as the port
  // readies, so that no macro control waits for a ready. The engine yields to any request on
  // its macro, which the highest port on that macro then takes.
  assign op_grant = rst_n && !(ing_request && ing_slot == corr_op_slot) &&
      !(syn_request && syn_slot == corr_op_slot) && !(cmb_request && cmb_slot == corr_op_slot) &&
      !(drain_request && drain_slot == corr_op_slot);

  // one macro per slot, fixed priority
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic  ing_on;
    logic  syn_on;
    logic  cmb_on;
    logic  drain_on;
    logic  ce;
    logic  we;
    row_t  addr;
    word_t wdata;

    assign ing_on = ing_request && ing_slot == slot_t'(slot);
    assign syn_on = syn_request && syn_slot == slot_t'(slot);
    assign cmb_on = cmb_request && cmb_slot == slot_t'(slot);
    assign drain_on = drain_request && drain_slot == slot_t'(slot);

    assign ing_sel[slot] = ing_on;
    assign syn_sel[slot] = syn_on && !ing_on;
    assign cmb_sel[slot] = cmb_on && !ing_on && !syn_on;
    assign drain_sel[slot] = drain_on && !ing_on && !syn_on && !cmb_on;
    assign corr_sel[slot] = corr_op_valid && op_grant && corr_op_slot == slot_t'(slot);

    assign ce = ing_sel[slot] || syn_sel[slot] || cmb_sel[slot] || drain_sel[slot] ||
        corr_sel[slot];
    assign we = ing_sel[slot] || (syn_sel[slot] && syn_write) || cmb_sel[slot] ||
        (corr_sel[slot] && op_write);

    always_comb begin
      if (ing_sel[slot]) begin
        addr  = ing_row;
        wdata = ing_wdata;
      end else if (syn_sel[slot]) begin
        addr  = syn_row;
        wdata = syn_wdata;
      end else if (cmb_sel[slot]) begin
        addr  = cmb_row;
        wdata = cmb_wdata;
      end else if (drain_sel[slot]) begin
        addr  = drain_row;
        wdata = op_wdata;
      end else begin
        addr  = op_row;
        wdata = op_wdata;
      end
    end

    sam_ram_sp #(
        .DEPTH(NUM_ROWS),
        .WIDTH($bits(word_t))
    ) u_ram (
        .clk(clk),
        .ce(ce),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata[slot])
    );
  end

endmodule
