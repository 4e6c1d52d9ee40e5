// APB4 requester and completer rules

module sam_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic [ 2:0] pprot,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr
);
  import sam_check_pkg::*;

  localparam logic [11:0] MAP_END = 12'h0F4;
  localparam logic [31:0] ID_VALUE = 32'h5341_4D01;

  logic setup;
  logic access;
  logic done;
  logic reset_before;

  always_ff @(posedge clk) reset_before <= !rst_n;

  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign done   = access && pready;

  // requester: setup, then access with stable control
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else fail($sformatf("%m: setup phase not followed by access phase"));

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else fail($sformatf("%m: PENABLE without PSEL"));

  a_control_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !done |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ))
  else fail($sformatf("%m: address or control changed inside a transfer"));

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !penable)
  else fail($sformatf("%m: PENABLE held after the transfer ended"));

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
  else fail($sformatf("%m: PSTRB set on a read"));

  // completer: no wait states, low in reset
  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> pready)
  else fail($sformatf("%m: PREADY low out of reset"));

  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n && reset_before |-> !pready)
  else fail($sformatf("%m: PREADY high in reset"));

  // error response for addresses outside the map
  a_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pslverr == (paddr >= MAP_END || paddr[1:0] != 2'b00))
  else fail($sformatf("%m: PSLVERR %0d for address %03h", pslverr, paddr));

  a_id :
  assert property (@(posedge clk) disable iff (!rst_n) done && !pwrite && paddr == 12'h000 |-> prdata == ID_VALUE)
  else fail($sformatf("%m: ID reads %08h", prdata));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(
      {pslverr, pwrite ? 32'h0 : prdata}
  ))
  else fail($sformatf("%m: unknown read data or PSLVERR"));
endmodule
