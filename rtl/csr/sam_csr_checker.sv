// Register block assertions

module sam_csr_checker (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic [31:0] prdata,
    input logic pslverr,
    input logic flush,
    input logic retain_arm,
    input logic retain_release,
    input logic retain_valid,
    input logic dtd_restart,
    input logic wr_block_we,
    input logic rec_valid,
    input logic wrec_valid,
    input logic mode_write,
    input logic mode_pending,
    input logic idle,
    input logic rd_idle,
    input logic wr_idle,
    input logic enc_idle
);

  logic setup;

  assign setup = psel && !penable;

  // APB completer rules
  a_pready :
  assert property (@(posedge clk) pready == rst_n);

  // read data and error change only after a setup phase
  // The unit test abandons setup phases on purpose, and the error still follows each of them, so
  // it is checked against the setup phase. The top-level protocol checker holds the requester to
  // an access phase after every setup phase.
  a_slverr_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> $past(setup));

  a_read_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(setup) |-> $stable(prdata));

  // command pulses last one cycle
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);

  a_retain_arm_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) retain_arm |=> !retain_arm);

  a_retain_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) retain_release |=> !retain_release);

  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_restart |=> !dtd_restart);

  a_wr_block_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wr_block_we |=> !wr_block_we);

  // only one mode is in force, so read and write records never meet
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_valid && wrec_valid));

  // the mode changes only while pending and once the path it leaves is idle
  // The sampled rst_n of this edge and the last is compared, because the disable condition
  // is off at the edge that ends reset, and a one-cycle reset leaves an earlier sample.
  a_mode_change_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $changed(mode_write) |-> $past(mode_pending));

  a_to_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $rose(mode_write) |-> $past(idle && rd_idle && !retain_valid));

  a_to_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $fell(mode_write) |-> $past(wr_idle && enc_idle));

endmodule

bind sam_csr sam_csr_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .flush(cfg.flush),
    .retain_arm(cfg.retain_arm),
    .retain_release(cfg.retain_release),
    .retain_valid(stat.retain_valid),
    .dtd_restart(cfg.dtd_restart),
    .wr_block_we(cfg.wr_block_we),
    .rec_valid(stat.rec_valid),
    .wrec_valid(stat.wrec_valid),
    .mode_write(cfg.mode_write),
    .mode_pending(cfg.mode_pending),
    .idle(stat.idle),
    .rd_idle(stat.rd_idle),
    .wr_idle(stat.wr_idle),
    .enc_idle(stat.enc_idle)
);
