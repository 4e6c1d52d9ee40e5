// Testbench bundle of the sam_top ports

interface sam_tb_if (
    input logic clk
);
  import sam_pkg::*;

  logic rst_n;

  // read detector
  logic rd_tvalid;
  logic rd_tready;
  logic [127:0] rd_tdata;
  logic [15:0] rd_tkeep;
  logic rd_tlast;
  logic [RD_TUSER_W-1:0] rd_tuser;

  // verify head
  logic vfy_tvalid;
  logic vfy_tready;
  logic [127:0] vfy_tdata;
  logic [15:0] vfy_tkeep;
  logic vfy_tlast;
  logic [RD_TUSER_W-1:0] vfy_tuser;

  // write channel
  logic wr_tvalid;
  logic wr_tready;
  logic [127:0] wr_tdata;
  logic [15:0] wr_tkeep;
  logic wr_tlast;
  logic [TUSER_W-1:0] wr_tuser;

  // host data in
  logic hin_tvalid;
  logic hin_tready;
  logic [127:0] hin_tdata;
  logic [15:0] hin_tkeep;
  logic hin_tlast;

  // host data out
  logic hout_tvalid;
  logic hout_tready;
  logic [127:0] hout_tdata;
  logic [15:0] hout_tkeep;
  logic hout_tlast;

  // status stream
  logic sts_tvalid;
  logic sts_tready;
  logic [63:0] sts_tdata;
  logic sts_tlast;

  // registers
  logic [11:0] paddr;
  logic [2:0] pprot;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
endinterface
