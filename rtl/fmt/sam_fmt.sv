// Track distributor and read-while-write verifier

module sam_fmt
  import sam_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
           sam_wrow_if.sink      wrow,
    output logic                 wr_tvalid,
    input  logic                 wr_tready,
    output word_t                wr_tdata,
    output logic [         15:0] wr_tkeep,
    output logic                 wr_tlast,
    output logic [  TUSER_W-1:0] wr_tuser,
    input  logic                 vfy_tvalid,
    output logic                 vfy_tready,
    input  word_t                vfy_tdata,
    input  logic [         15:0] vfy_tkeep,
    input  logic                 vfy_tlast,
    input  logic [  TUSER_W-1:0] vfy_tuser,
           sam_bufport_if.client buf_wr,
           sam_bufport_if.client buf_rd,
           sam_desc_if.source    desc,
           sam_cfg_if.sink       cfg,
           sam_stat_if.writer    stat
);

  assign wrow.ready = 1'b0;
  assign wr_tvalid = 1'b0;
  assign wr_tdata = '0;
  assign wr_tkeep = '0;
  assign wr_tlast = 1'b0;
  assign wr_tuser = '0;
  assign vfy_tready = 1'b0;
  assign buf_wr.req_valid = 1'b0;
  assign buf_wr.req_write = 1'b0;
  assign buf_wr.req_slot = '0;
  assign buf_wr.req_slice = '0;
  assign buf_wr.req_row = '0;
  assign buf_wr.req_wdata = '0;
  assign buf_rd.req_valid = 1'b0;
  assign buf_rd.req_write = 1'b0;
  assign buf_rd.req_slot = '0;
  assign buf_rd.req_slice = '0;
  assign buf_rd.req_row = '0;
  assign buf_rd.req_wdata = '0;
  assign desc.valid = 1'b0;
  assign desc.is_drop = 1'b0;
  assign desc.slot = '0;
  assign desc.desc = '0;
  assign stat.wrec_valid = 1'b0;
  assign stat.wrec = '0;
  assign stat.rewrite_sent = 1'b0;
  assign stat.vfy_bad = 1'b0;
  assign stat.rwq_ovf = 1'b0;
  assign stat.full_rewrite = 1'b0;
  assign stat.vfy_discard = 1'b0;
  assign stat.wr_free_slots = 3'(NUM_SLOTS);
  assign stat.wr_idle = 1'b1;
  assign stat.wr_next_block = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, wrow.valid, wrow.data, wrow.row, wrow.slice,
                           wrow.block_first, wrow.block_last, wrow.host_flags, wr_tready,
                           vfy_tvalid, vfy_tdata, vfy_tkeep, vfy_tlast, vfy_tuser,
                           buf_wr.req_ready, buf_wr.rsp_valid, buf_wr.rsp_rdata,
                           buf_rd.req_ready, buf_rd.rsp_valid, buf_rd.rsp_rdata, desc.ready,
                           desc.free_valid, desc.free_slot, cfg.mode_write};

endmodule
