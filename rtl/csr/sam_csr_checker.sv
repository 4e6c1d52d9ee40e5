// Register block assertions

module sam_csr_checker (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic flush,
    input logic dtd_restart
);

  // APB completer rules
  a_pready :
  assert property (@(posedge clk) pready == rst_n);

  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  // command pulses last one cycle
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);

  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dtd_restart |=> !dtd_restart);

endmodule
