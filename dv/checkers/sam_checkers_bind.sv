// Checker bindings into sam_top

bind sam_top sam_axis_checker #(
    .DATA_W(128),
    .USER_W(sam_pkg::RD_TUSER_W),
    .SOURCE_IS_DUT(1'b0),
    .ALWAYS_READY(1'b1)
) u_check_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rd_tvalid),
    .ready(rd_tready),
    .data (rd_tdata),
    .keep (rd_tkeep),
    .last (rd_tlast),
    .user (rd_tuser)
);

bind sam_top sam_axis_checker #(
    .DATA_W(128),
    .USER_W(sam_pkg::RD_TUSER_W),
    .SOURCE_IS_DUT(1'b0)
) u_check_vfy (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(vfy_tvalid),
    .ready(vfy_tready),
    .data (vfy_tdata),
    .keep (vfy_tkeep),
    .last (vfy_tlast),
    .user (vfy_tuser)
);

bind sam_top sam_axis_checker #(
    .DATA_W(128),
    .USER_W(sam_pkg::TUSER_W)
) u_check_wr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(wr_tvalid),
    .ready(wr_tready),
    .data (wr_tdata),
    .keep (wr_tkeep),
    .last (wr_tlast),
    .user (wr_tuser)
);

bind sam_top sam_axis_checker #(
    .DATA_W(128),
    .SOURCE_IS_DUT(1'b0)
) u_check_hin (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(hin_tvalid),
    .ready(hin_tready),
    .data (hin_tdata),
    .keep (hin_tkeep),
    .last (hin_tlast),
    .user (1'b0)
);

bind sam_top sam_axis_checker #(
    .DATA_W(128),
    .FRAME_BEATS(sam_pkg::HOST_BEATS)
) u_check_hout (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(hout_tvalid),
    .ready(hout_tready),
    .data (hout_tdata),
    .keep (hout_tkeep),
    .last (hout_tlast),
    .user (1'b0)
);

bind sam_top sam_axis_checker #(
    .DATA_W(64),
    .FRAME_BEATS(sam_pkg::DESC_BEATS)
) u_check_sts (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sts_tvalid),
    .ready(sts_tready),
    .data (sts_tdata),
    .keep (8'hFF),
    .last (sts_tlast),
    .user (1'b0)
);

bind sam_top sam_apb_checker u_check_apb (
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
    .pslverr(pslverr)
);

bind sam_top sam_block_checker u_check_block (
    .clk(clk),
    .rst_n(rst_n),
    .sts_tvalid(sts_tvalid),
    .sts_tready(sts_tready),
    .sts_tdata(sts_tdata),
    .sts_tlast(sts_tlast),
    .cap(cfg.cap),
    .ctx_slot(rowjob.slot),
    .ctx_four_track(ctx.four_track[rowjob.ctx]),
    .ctx_erase_map(ctx.erase_map[rowjob.ctx]),
    .job_valid(rowjob.valid),
    .job_ready(rowjob.ready),
    .job_row(rowjob.row),
    .job_mode(rowjob.mode),
    .job_anchor(rowjob.anchor),
    .job_judged(rowjob.judged),
    .job_stall_num(rowjob.stall_num),
    .job_stall_col0(rowjob.stall_col0),
    .job_stall_col1(rowjob.stall_col1),
    .corr_valid(row_corr_buf.valid),
    .corr_ready(row_corr_buf.ready),
    .corr_slot(row_corr_buf.slot),
    .corr_row(row_corr_buf.row),
    .corr_col(row_corr_buf.col)
);
