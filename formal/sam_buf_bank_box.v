// Port list of the buffer slice bank, read as a black box by the mutant equivalence check
// It must follow the ports of rtl/buf/sam_buf_bank.sv with the package widths.

module sam_buf_bank (
    input          clk,
    input          rst_n,
    input          ing_request,
    input  [  2:0] ing_slot,
    input  [  7:0] ing_row,
    input  [127:0] ing_wdata,
    input          syn_request,
    input          syn_write,
    input  [  2:0] syn_slot,
    input  [  7:0] syn_row,
    input  [127:0] syn_wdata,
    input          cmb_request,
    input  [  2:0] cmb_slot,
    input  [  7:0] cmb_row,
    input  [127:0] cmb_wdata,
    input          drain_request,
    input  [  2:0] drain_slot,
    input  [  7:0] drain_row,
    input          corr_push,
    input  [  2:0] corr_slot,
    input  [  7:0] corr_row,
    input  [  3:0] corr_lane,
    input  [  7:0] corr_value,
    output         corr_full,
    output [  5:0] corr_slot_busy,
    output [767:0] rdata
);
endmodule
