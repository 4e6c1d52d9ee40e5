// Column syndrome store

module sam_csyn
  import sam_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sam_bufport_if.client buf_port,
          sam_bufport_if.client cmb_port,
          sam_synpass_if.store  pass,
          sam_blkctx_if.sink    ctx,
          sam_colreq_if.sink    req,
          sam_coljob_if.source  job,
          sam_verdict_if.sink   verdict,
          sam_corr_if.sink      row_corr,
          sam_stage_if.client   stage,
          sam_rflag_if.client   rflag,
          sam_rstwr_if.client   rst_wr,
          sam_accin_if.store    acc_in,
          sam_stat_if.store     stat
);

  localparam int JOB_DEPTH = 4;

  logic      pass_write;
  bank_t     pass_bank;
  col_t      pass_col;
  csyn_vec_t pass_data;

  logic      update_op;
  logic      update_write;
  bank_t     update_bank;
  col_t      update_col;
  csyn_vec_t update_wdata;
  logic      update_hazard;

  logic      job_read;
  logic      job_macro_free;
  logic      clear;
  logic      update_flag;
  logic      update_nonzero;
  logic      pass_nonzero;
  logic      pass_clear;
  bank_t     pass_clear_bank;

  bank_t     job_bank;
  bank_t     corr_bank;
  bank_t     clear_bank;
  logic      ctx_macro_free  [NUM_CTX];
  logic      bank_upd_busy   [NUM_BANKS];

  csyn_vec_t rdata           [NUM_BANKS];
  col_map_t  col_nz          [NUM_BANKS];

  logic      flag_write;
  col_t      flag_col;
  row_map_t  flag_data;
  logic      flag_read;
  row_map_t  flag_rdata      [NUM_BANKS];
  col_map_t  col_flagged     [NUM_BANKS];

  // select the bank of each source's context by compare
  always_comb begin
    job_bank   = ctx.bank[0];
    corr_bank  = ctx.bank[0];
    clear_bank = ctx.bank[0];
    for (int c = 1; c < NUM_CTX; c++) begin
      if (req.ctx == ctx_t'(c)) job_bank = ctx.bank[c];
      if (row_corr.ctx == ctx_t'(c)) corr_bank = ctx.bank[c];
      if (verdict.ctx == ctx_t'(c)) clear_bank = ctx.bank[c];
    end
  end

  sam_accho_if accho ();

  // accumulators
  sam_csyn_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .acc_in(acc_in),
      .accho(accho.accum),
      .stat(stat)
  );

  assign pass.accum_pending = accho.pending;
  assign pass.accum_ready   = accho.ready;

  // syndrome pass
  sam_csyn_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(pass.start_valid),
      .start_ready(pass.start_ready),
      .start_slot(pass.start_slot),
      .start_bank(pass.start_bank),
      .start_missing(pass.start_missing),
      .start_redo(pass.start_redo),
      .start_exact(pass.start_exact),
      .start_combine(pass.start_combine),
      .start_src_slot(pass.start_src_slot),
      .start_take(pass.start_take),
      .start_accum(pass.start_accum),
      .buf_port(buf_port),
      .cmb_port(cmb_port),
      .stage(stage),
      .rst_wr(rst_wr),
      .rflag(rflag),
      .accho(accho.pass),
      .clear_valid(pass_clear),
      .clear_bank(pass_clear_bank),
      .write_valid(pass_write),
      .write_bank(pass_bank),
      .write_col(pass_col),
      .write_data(pass_data),
      .flag_write_valid(flag_write),
      .flag_write_col(flag_col),
      .flag_write_data(flag_data),
      .done(pass.done),
      .done_bank(pass.done_bank),
      .done_redo(pass.done_redo),
      .done_replaced(pass.done_replaced),
      .done_taken(pass.done_taken),
      .done_flagged(pass.done_flagged)
  );

  // row-correction updates
  assign clear = verdict.valid && verdict.ok;

  sam_csyn_upd u_upd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_corr.valid),
      .in_ready(row_corr.ready),
      .in_bank(corr_bank),
      .in_col(row_corr.col),
      .in_row(row_corr.row),
      .in_value(row_corr.value),
      .kill_valid(clear),
      .kill_bank(clear_bank),
      .kill_col(verdict.col),
      .col_nz(col_nz),
      .op_valid(update_op),
      .op_write(update_write),
      .op_bank(update_bank),
      .op_col(update_col),
      .op_wdata(update_wdata),
      .rdata(rdata),
      .query_bank(job_bank),
      .query_col(req.col),
      .query_hit(update_hazard),
      .bank_busy(bank_upd_busy)
  );

  // column jobs
  sam_csyn_job #(
      .DEPTH(JOB_DEPTH)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req.valid),
      .req_ready(req.ready),
      .req_col(req.col),
      .req_slot(req.slot),
      .req_ctx(req.ctx),
      .bank(job_bank),
      .col_nz(col_nz),
      .macro_free(job_macro_free),
      .hazard(update_hazard),
      .read_valid(job_read),
      .rdata(rdata),
      .col_flagged(col_flagged),
      .flag_read_valid(flag_read),
      .flag_rdata(flag_rdata),
      .job_valid(job.valid),
      .job_ready(job.ready),
      .job_col(job.col),
      .job_syn(job.syn),
      .job_flags(job.flags),
      .job_slot(job.slot),
      .job_ctx(job.ctx)
  );

  // pass writes first, then updates, then job reads, which take both macros of the bank
  // Compare each context's bank ahead of the request's context, so that req.ctx only drives the
  // last 2:1 select of job_macro_free.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_free
    assign ctx_macro_free[c] = !((flag_write || pass_write) && pass_bank == ctx.bank[c]) &&
        !(update_op && update_bank == ctx.bank[c]);
  end

  always_comb begin
    job_macro_free = ctx_macro_free[0];
    for (int c = 1; c < NUM_CTX; c++) begin
      if (req.ctx == ctx_t'(c)) job_macro_free = ctx_macro_free[c];
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic pass_sel;
    logic update_sel;
    logic job_sel;
    logic ce;
    logic we;
    col_t addr;
    csyn_vec_t wdata;

    assign pass_sel = pass_write && pass_bank == bank_t'(bank);
    assign update_sel = update_op && update_bank == bank_t'(bank) && !pass_sel;
    assign job_sel = job_read && job_bank == bank_t'(bank);

    assign ce = pass_sel || update_sel || job_sel;
    assign we = pass_sel || (update_sel && update_write);

    always_comb begin
      if (pass_sel) begin
        addr  = pass_col;
        wdata = pass_data;
      end else if (update_sel) begin
        addr  = update_col;
        wdata = update_wdata;
      end else begin
        addr  = req.col;
        wdata = update_wdata;
      end
    end

    sam_ram_sp #(
        .DEPTH(NUM_ROWS),
        .WIDTH($bits(csyn_vec_t))
    ) u_ram (
        .clk(clk),
        .ce(ce),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata[bank])
    );
  end

  // nonzero flags, a clear flag reads as all-zero syndromes
  // Later rules win within a cycle, so a verdict clear overrides an update write of that column.
  assign update_flag = update_op && update_write;
  assign update_nonzero = update_wdata != '0;
  assign pass_nonzero = pass_data != '0;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_flags
    logic start_clear;
    col_map_t update_mask;
    col_map_t pass_mask;
    col_map_t clear_mask;
    col_map_t flags_next;

    assign start_clear = pass_clear && pass_clear_bank == bank_t'(bank);
    assign update_mask = (update_flag && update_bank == bank_t'(bank)) ?
        col_map_t'(1) << update_col : '0;
    assign pass_mask = (pass_write && pass_bank == bank_t'(bank)) ? col_map_t'(1) << pass_col : '0;
    assign clear_mask = (clear && clear_bank == bank_t'(bank)) ? col_map_t'(1) << verdict.col : '0;

    always_comb begin
      flags_next = col_nz[bank];
      flags_next = (flags_next & ~update_mask) | (update_nonzero ? update_mask : '0);
      flags_next = (flags_next & ~pass_mask) | (pass_nonzero ? pass_mask : '0);
      flags_next = flags_next & ~clear_mask;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || start_clear) begin
        col_nz[bank] <= '0;
      end else begin
        col_nz[bank] <= flags_next;
      end
    end
  end

  assign pass.col_nz = col_nz;

  assign pass.upd_busy = bank_upd_busy;

  logic unused_inputs;
  assign unused_inputs = ^{row_corr.slot, verdict.num_corr, verdict.dropped, verdict.slot,
                           ctx.active[0], ctx.active[1], ctx.prio};

  // Keep the column flag maps, written only by the pass and read only by jobs. A job reads them
  // only for a column whose map has a flag, so a bank that no pass has filled since reset reads
  // as unflagged.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_flag_bank
    logic write_sel;
    logic read_sel;
    col_map_t write_mask;

    assign write_sel = flag_write && pass_bank == bank_t'(bank);
    assign read_sel  = flag_read && job_bank == bank_t'(bank);

    sam_ram_sp #(
        .DEPTH(NUM_ROWS),
        .WIDTH($bits(row_map_t))
    ) u_ram (
        .clk(clk),
        .ce(write_sel || read_sel),
        .we(write_sel),
        .addr(write_sel ? flag_col : req.col),
        .wdata(flag_data),
        .rdata(flag_rdata[bank])
    );

    assign write_mask = (write_sel && flag_data != '0) ? col_map_t'(1) << flag_col : '0;

    always_ff @(posedge clk) begin
      if (!rst_n || (pass_clear && pass_clear_bank == bank_t'(bank))) begin
        col_flagged[bank] <= '0;
      end else begin
        col_flagged[bank] <= col_flagged[bank] | write_mask;
      end
    end
  end

endmodule
