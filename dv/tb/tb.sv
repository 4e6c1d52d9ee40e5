// Top-level testbench of sam_top

module tb;
  import sam_pkg::*;
  import sam_tb_pkg::*;

  logic clk;
  sam_tb_if bus (.clk(clk));

  // clock and cycle count
  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle_now++;

  sam_top u_dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .rd_tvalid(bus.rd_tvalid),
      .rd_tready(bus.rd_tready),
      .rd_tdata(bus.rd_tdata),
      .rd_tkeep(bus.rd_tkeep),
      .rd_tlast(bus.rd_tlast),
      .rd_tuser(bus.rd_tuser),
      .vfy_tvalid(bus.vfy_tvalid),
      .vfy_tready(bus.vfy_tready),
      .vfy_tdata(bus.vfy_tdata),
      .vfy_tkeep(bus.vfy_tkeep),
      .vfy_tlast(bus.vfy_tlast),
      .vfy_tuser(bus.vfy_tuser),
      .wr_tvalid(bus.wr_tvalid),
      .wr_tready(bus.wr_tready),
      .wr_tdata(bus.wr_tdata),
      .wr_tkeep(bus.wr_tkeep),
      .wr_tlast(bus.wr_tlast),
      .wr_tuser(bus.wr_tuser),
      .hin_tvalid(bus.hin_tvalid),
      .hin_tready(bus.hin_tready),
      .hin_tdata(bus.hin_tdata),
      .hin_tkeep(bus.hin_tkeep),
      .hin_tlast(bus.hin_tlast),
      .hout_tvalid(bus.hout_tvalid),
      .hout_tready(bus.hout_tready),
      .hout_tdata(bus.hout_tdata),
      .hout_tkeep(bus.hout_tkeep),
      .hout_tlast(bus.hout_tlast),
      .sts_tvalid(bus.sts_tvalid),
      .sts_tready(bus.sts_tready),
      .sts_tdata(bus.sts_tdata),
      .sts_tlast(bus.sts_tlast),
      .paddr(bus.paddr),
      .pprot(bus.pprot),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pready(bus.pready),
      .prdata(bus.prdata),
      .pslverr(bus.pslverr),
      .irq(bus.irq)
  );

  // test
  initial begin
    sam_tb_cfg cfg;
    sam_env env;
    cfg = new();
    env = new(cfg, bus);
    env.run();
  end
endmodule
