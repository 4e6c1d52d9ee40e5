// Samarinda-ECC top level

module sam_top
  import sam_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // read detector
    input  logic                  rd_tvalid,
    output logic                  rd_tready,
    input  logic [         127:0] rd_tdata,
    input  logic [          15:0] rd_tkeep,
    input  logic                  rd_tlast,
    input  logic [RD_TUSER_W-1:0] rd_tuser,
    // read-while-write verify head
    input  logic                  vfy_tvalid,
    output logic                  vfy_tready,
    input  logic [         127:0] vfy_tdata,
    input  logic [          15:0] vfy_tkeep,
    input  logic                  vfy_tlast,
    input  logic [RD_TUSER_W-1:0] vfy_tuser,
    // write channel
    output logic                  wr_tvalid,
    input  logic                  wr_tready,
    output logic [         127:0] wr_tdata,
    output logic [          15:0] wr_tkeep,
    output logic                  wr_tlast,
    output logic [   TUSER_W-1:0] wr_tuser,
    // host data in
    input  logic                  hin_tvalid,
    output logic                  hin_tready,
    input  logic [         127:0] hin_tdata,
    input  logic [          15:0] hin_tkeep,
    input  logic                  hin_tlast,
    // host data out
    output logic                  hout_tvalid,
    input  logic                  hout_tready,
    output logic [         127:0] hout_tdata,
    output logic [          15:0] hout_tkeep,
    output logic                  hout_tlast,
    // status stream
    output logic                  sts_tvalid,
    input  logic                  sts_tready,
    output logic [          63:0] sts_tdata,
    output logic                  sts_tlast,
    // registers
    input  logic [          11:0] paddr,
    input  logic [           2:0] pprot,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic                  pready,
    output logic [          31:0] prdata,
    output logic                  pslverr,
    output logic                  irq
);

  // buffer ports, each shared by the read and write paths
  sam_bufport_if ing_buf ();
  sam_bufport_if fmt_buf_wr ();
  sam_bufport_if buf_ingest ();
  sam_bufport_if drain_buf ();
  sam_bufport_if fmt_buf_rd ();
  sam_bufport_if buf_drain ();
  sam_bufport_if syn_buf ();
  sam_bufport_if cmb_buf ();

  sam_rstrd_if rst_rd ();
  sam_slot_if slot_bus ();
  sam_dtd_if dtd ();
  sam_cfg_if cfg ();
  sam_stat_if stat ();
  // accumulation events, ingest to the syndrome store
  sam_accin_if acc_in ();
  sam_bufstat_if bufstat ();
  sam_synpass_if synpass ();
  sam_blkctx_if ctx ();
  sam_colreq_if colreq ();
  sam_coljob_if coljob ();
  sam_keyeq_if keyeq ();
  sam_verdict_if verdict ();
  sam_corr_if col_corr_buf ();
  sam_corr_if col_corr_row ();
  sam_corr_if row_corr_buf ();
  sam_corr_if row_corr_syn ();
  sam_rowjob_if rowjob ();
  sam_rowres_if rowres ();
  sam_desc_if desc_bus ();
  sam_desc_if fmt_desc ();
  sam_desc_if desc_drain ();
  sam_wrow_if wrow ();

  // staged rows and row syndrome write-back, ingest to the syndrome store
  sam_stage_if stage ();
  sam_rstwr_if rst_wr ();

  // row flag table, ingest to the syndrome pass
  sam_rflag_if rflag ();

  // read path
  sam_ing u_ing (
      .clk(clk),
      .rst_n(rst_n),
      .rd_tvalid(rd_tvalid),
      .rd_tready(rd_tready),
      .rd_tdata(rd_tdata),
      .rd_tkeep(rd_tkeep),
      .rd_tlast(rd_tlast),
      .rd_tuser(rd_tuser),
      .buf_port(ing_buf.client),
      .rst_rd(rst_rd.server),
      .slot(slot_bus.ingest),
      .dtd(dtd.ingest),
      .cfg(cfg.sink),
      .stat(stat.ingest),
      .stage(stage.server),
      .rflag(rflag.server),
      .rst_wr(rst_wr.server),
      .acc_out(acc_in.ingest)
  );

  sam_dtd u_dtd (
      .clk  (clk),
      .rst_n(rst_n),
      .dtd  (dtd.detector),
      .cfg  (cfg.sink)
  );

  sam_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .ing_port(buf_ingest.buffer),
      .syn_port(syn_buf.buffer),
      .cmb_port(cmb_buf.buffer),
      .drain_port(buf_drain.buffer),
      .col_corr(col_corr_buf.sink),
      .row_corr(row_corr_buf.sink),
      .bufstat(bufstat.buffer),
      .stat(stat.buffer)
  );

  sam_csyn u_csyn (
      .clk(clk),
      .rst_n(rst_n),
      .buf_port(syn_buf.client),
      .cmb_port(cmb_buf.client),
      .pass(synpass.store),
      .ctx(ctx.sink),
      .req(colreq.sink),
      .job(coljob.source),
      .verdict(verdict.sink),
      .row_corr(row_corr_syn.sink),
      .stage(stage.client),
      .rflag(rflag.client),
      .rst_wr(rst_wr.client),
      .acc_in(acc_in.store),
      .stat(stat.store)
  );

  // column decoder
  sam_kes u_kes (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx.sink),
      .job  (coljob.sink),
      .key  (keyeq.source),
      .stat (stat.solver)
  );

  sam_chf u_chf (
      .clk(clk),
      .rst_n(rst_n),
      .key(keyeq.sink),
      .corr_buf(col_corr_buf.source),
      .corr_row(col_corr_row.source),
      .verdict(verdict.source),
      .stat(stat.chien)
  );

  // row unit and sequencer
  sam_row u_row (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx.sink),
      .rst_rd(rst_rd.client),
      .job(rowjob.sink),
      .res(rowres.source),
      .col_corr(col_corr_row.sink),
      .corr_buf(row_corr_buf.source),
      .corr_syn(row_corr_syn.source)
  );

  sam_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot_bus.sequencer),
      .pass(synpass.control),
      .ctx(ctx.source),
      .colreq(colreq.source),
      .verdict(verdict.sink),
      .col_corr(col_corr_row.monitor),
      .row_corr(row_corr_syn.monitor),
      .rowjob(rowjob.source),
      .rowres(rowres.sink),
      .desc(desc_bus.source),
      .bufstat(bufstat.sink),
      .cfg(cfg.sink),
      .stat(stat.sequencer)
  );

  // drain and host side
  sam_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc_drain.sink),
      .buf_port(drain_buf.client),
      .hout_tvalid(hout_tvalid),
      .hout_tready(hout_tready),
      .hout_tdata(hout_tdata),
      .hout_tkeep(hout_tkeep),
      .hout_tlast(hout_tlast),
      .sts_tvalid(sts_tvalid),
      .sts_tready(sts_tready),
      .sts_tdata(sts_tdata),
      .sts_tlast(sts_tlast)
  );

  sam_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .pprot(pprot),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg.source),
      .stat(stat.csr),
      .dtd(dtd.monitor)
  );

  // write path
  sam_enc u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .hin_tvalid(hin_tvalid),
      .hin_tready(hin_tready),
      .hin_tdata(hin_tdata),
      .hin_tkeep(hin_tkeep),
      .hin_tlast(hin_tlast),
      .cfg(cfg.sink),
      .wrow(wrow.source),
      .stat(stat.encoder)
  );

  sam_fmt u_fmt (
      .clk(clk),
      .rst_n(rst_n),
      .wrow(wrow.sink),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tdata(wr_tdata),
      .wr_tkeep(wr_tkeep),
      .wr_tlast(wr_tlast),
      .wr_tuser(wr_tuser),
      .vfy_tvalid(vfy_tvalid),
      .vfy_tready(vfy_tready),
      .vfy_tdata(vfy_tdata),
      .vfy_tkeep(vfy_tkeep),
      .vfy_tlast(vfy_tlast),
      .vfy_tuser(vfy_tuser),
      .buf_wr(fmt_buf_wr.client),
      .buf_rd(fmt_buf_rd.client),
      .desc(fmt_desc.source),
      .cfg(cfg.sink),
      .stat(stat.writer)
  );

  // port owners by the mode in force
  sam_bufport_mux u_ingest_mux (
      .select_write(cfg.mode_write),
      .read_client (ing_buf.buffer),
      .write_client(fmt_buf_wr.buffer),
      .buffer_port (buf_ingest.client)
  );

  sam_bufport_mux u_drain_mux (
      .select_write(cfg.mode_write),
      .read_client (drain_buf.buffer),
      .write_client(fmt_buf_rd.buffer),
      .buffer_port (buf_drain.client)
  );

  sam_desc_mux u_desc_mux (
      .select_write(cfg.mode_write),
      .read_source(desc_bus.sink),
      .write_source(fmt_desc.sink),
      .drain(desc_drain.source)
  );

endmodule
