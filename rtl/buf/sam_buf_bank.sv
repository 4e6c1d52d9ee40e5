// Buffer slice bank

module sam_buf_bank
  import sam_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  ing_fire,
    input  slot_t ing_slot,
    input  row_t  ing_row,
    input  word_t ing_wdata,
    input  logic  syn_fire,
    input  logic  syn_write,
    input  slot_t syn_slot,
    input  row_t  syn_row,
    input  word_t syn_wdata,
    input  logic  cmb_fire,
    input  slot_t cmb_slot,
    input  row_t  cmb_row,
    input  word_t cmb_wdata,
    input  logic  drain_fire,
    input  slot_t drain_slot,
    input  row_t  drain_row,
    input  logic  corr_push,
    input  slot_t corr_slot,
    input  row_t  corr_row,
    input  lane_t corr_lane,
    input  gf_t   corr_value,
    output logic  corr_full,
    output logic  corr_idle,
    output word_t rdata     [NUM_SLOTS]
);

  logic  corr_op_valid;
  slot_t corr_op_slot;
  logic  op_write;
  row_t  op_row;
  word_t op_wdata;
  logic  op_grant;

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
      .idle(corr_idle),
      .op_valid(corr_op_valid),
      .op_write(op_write),
      .op_slot(corr_op_slot),
      .op_row(op_row),
      .op_wdata(op_wdata),
      .op_grant(op_grant),
      .rdata(rdata)
  );

  // the engine yields its macro to every port
  assign op_grant = rst_n && !(ing_fire && ing_slot == corr_op_slot) &&
      !(syn_fire && syn_slot == corr_op_slot) && !(cmb_fire && cmb_slot == corr_op_slot) &&
      !(drain_fire && drain_slot == corr_op_slot);

  // one macro per slot, fixed priority
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic  ing_sel;
    logic  syn_sel;
    logic  cmb_sel;
    logic  corr_sel;
    logic  drain_sel;
    logic  ce;
    logic  we;
    row_t  addr;
    word_t wdata;

    assign ing_sel = ing_fire && ing_slot == slot_t'(slot);
    assign syn_sel = syn_fire && syn_slot == slot_t'(slot);
    assign cmb_sel = cmb_fire && cmb_slot == slot_t'(slot);
    assign drain_sel = drain_fire && drain_slot == slot_t'(slot);
    assign corr_sel = corr_op_valid && op_grant && corr_op_slot == slot_t'(slot);

    assign ce = ing_sel || syn_sel || cmb_sel || corr_sel || drain_sel;
    assign we = ing_sel || (syn_sel && syn_write) || cmb_sel || (corr_sel && op_write);

    always_comb begin
      if (ing_sel) begin
        addr  = ing_row;
        wdata = ing_wdata;
      end else if (syn_sel) begin
        addr  = syn_row;
        wdata = syn_wdata;
      end else if (cmb_sel) begin
        addr  = cmb_row;
        wdata = cmb_wdata;
      end else if (drain_sel) begin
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
