// Write-mode encoder

module sam_enc
  import sam_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               hin_tvalid,
    output logic               hin_tready,
    input  word_t              hin_tdata,
    input  logic        [15:0] hin_tkeep,
    input  logic               hin_tlast,
           sam_cfg_if.sink     cfg,
           sam_wrow_if.source  wrow,
           sam_stat_if.encoder stat
);

  assign hin_tready = 1'b0;
  assign wrow.valid = 1'b0;
  assign wrow.data = '0;
  assign wrow.row = '0;
  assign wrow.slice = '0;
  assign wrow.block_first = 1'b0;
  assign wrow.block_last = 1'b0;
  assign wrow.host_flags = '0;
  assign stat.host_err = 1'b0;
  assign stat.enc_idle = 1'b1;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, hin_tvalid, hin_tdata, hin_tkeep, hin_tlast, wrow.ready,
                           cfg.mode_write};

endmodule
