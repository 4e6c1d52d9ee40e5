// Row unit

module sam_row
  import sam_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          sam_blkctx_if.sink   ctx,
          sam_rstrd_if.client  rst_rd,
          sam_rowjob_if.sink   job,
          sam_rowres_if.source res,
          sam_corr_if.sink     col_corr,
          sam_corr_if.source   corr_buf,
          sam_corr_if.source   corr_syn
);

  localparam int QUEUE_DEPTH = 8;
  localparam int QW = $clog2(QUEUE_DEPTH + 1);

  // load state
  logic                  loading;
  ctx_t                  load_ctx;
  slot_t                 load_slot;
  logic [           8:0] request_count;
  logic [           8:0] response_count;
  logic                  request_fire;
  logic [RST_RD_LAT-1:0] pending_valid;
  row_t                  pending_row     [RST_RD_LAT];
  logic                  load_valid;
  row_t                  load_row;

  // table ports
  gf_t                   table_s1        [NUM_CTX];
  gf_t                   table_s2        [NUM_CTX];
  gf_t                   read_s1;
  gf_t                   read_s2;
  ctx_t                  read_ctx;
  row_t                  read_row;
  logic [   NUM_CTX-1:0] upd_busy;
  logic                  upd_valid;
  ctx_t                  upd_ctx;
  row_t                  upd_row;
  gf_t                   upd_s1;
  gf_t                   upd_s2;

  // solve and fork
  logic                  job_held;
  logic                  job_fire;
  logic [           2:0] in_flight;
  logic [        QW-1:0] queue_count;
  logic                  decided_valid;
  row_t                  decided_row;
  slot_t                 decided_slot;
  ctx_t                  decided_ctx;
  logic                  decided_failing;
  logic                  decided_located;
  col_t                  decided_col;
  logic                  decided_applied;
  logic [           1:0] decided_num;
  col_t                  decided_col0;
  gf_t                   decided_value0;
  col_t                  decided_col1;
  gf_t                   decided_value1;

  // request rows 0 to 255 of the slot
  assign rst_rd.req_valid = loading && !request_count[8];
  assign rst_rd.req_slot = load_slot;
  assign rst_rd.req_row = request_count[7:0];
  assign request_fire = rst_rd.req_valid && rst_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading        <= 1'b0;
      load_ctx       <= '0;
      load_slot      <= '0;
      request_count  <= '0;
      response_count <= '0;
      job.load_done  <= 1'b0;
    end else begin
      job.load_done <= 1'b0;
      if (job.load_start) begin
        loading        <= 1'b1;
        load_ctx       <= job.load_ctx;
        load_slot      <= job.load_slot;
        request_count  <= '0;
        response_count <= '0;
      end else begin
        if (request_fire) begin
          request_count <= request_count + 9'd1;
        end
        if (load_valid) begin
          response_count <= response_count + 9'd1;
          if (response_count == 9'(NUM_ROWS - 1)) begin
            loading       <= 1'b0;
            job.load_done <= 1'b1;
          end
        end
      end
    end
  end

  // track reads in flight, the server answers after exactly RST_RD_LAT cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= {pending_valid[RST_RD_LAT-2:0], request_fire};
    end
  end

  always_ff @(posedge clk) begin
    pending_row[0] <= rst_rd.req_row;
    for (int i = 1; i < RST_RD_LAT; i++) begin
      pending_row[i] <= pending_row[i-1];
    end
  end

  assign load_valid = pending_valid[RST_RD_LAT-1];
  assign load_row = pending_row[RST_RD_LAT-1];

  // column corrections
  assign col_corr.ready = 1'b1;

  sam_row_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(col_corr.valid),
      .in_ctx(col_corr.ctx),
      .in_row(col_corr.row),
      .in_col(col_corr.col),
      .in_value(col_corr.value),
      .busy(upd_busy),
      .upd_valid(upd_valid),
      .upd_ctx(upd_ctx),
      .upd_row(upd_row),
      .upd_s1(upd_s1),
      .upd_s2(upd_s2)
  );

  // working tables, one per context
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_table
    sam_row_table u_table (
        .clk(clk),
        .rst_n(rst_n),
        .load_valid(load_valid && load_ctx == ctx_t'(c)),
        .load_row(load_row),
        .load_s1(rst_rd.rsp_s1),
        .load_s2(rst_rd.rsp_s2),
        .missing_map(ctx.missing_map[c]),
        .clear_valid(decided_valid && decided_applied && decided_ctx == ctx_t'(c)),
        .clear_row(decided_row),
        .upd_valid(upd_valid && upd_ctx == ctx_t'(c)),
        .upd_row(upd_row),
        .upd_s1(upd_s1),
        .upd_s2(upd_s2),
        .read_row(read_row),
        .read_s1(table_s1[c]),
        .read_s2(table_s2[c]),
        .row_nz(res.row_nz[c])
    );
  end

  assign read_s1 = table_s1[read_ctx];
  assign read_s2 = table_s2[read_ctx];

  // A job waits while its own table loads or has a column update in the pipeline, and each
  // job keeps a queue entry reserved so the solve pipeline never stalls. Jobs of the other
  // context pass, so ready depends on job.ctx and the sequencer must not choose the context
  // from ready.
  assign job_held  = (loading && job.ctx == load_ctx) || upd_busy[job.ctx];
  assign job.ready = !job_held && (32'(queue_count) + 32'(in_flight) < QUEUE_DEPTH);
  assign job_fire  = job.valid && job.ready;

  sam_row_solve u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_fire),
      .in_offer(job.valid),
      .in_row(job.row),
      .in_slot(job.slot),
      .in_ctx(job.ctx),
      .in_mode(job.mode),
      .in_stall_num(job.stall_num),
      .in_stall_col0(job.stall_col0),
      .in_stall_col1(job.stall_col1),
      .in_anchor(job.anchor),
      .in_judged(job.judged),
      .erase_map(ctx.erase_map),
      .four_track(ctx.four_track),
      .read_ctx(read_ctx),
      .read_row(read_row),
      .read_s1(read_s1),
      .read_s2(read_s2),
      .in_flight(in_flight),
      .out_valid(decided_valid),
      .out_row(decided_row),
      .out_slot(decided_slot),
      .out_ctx(decided_ctx),
      .out_failing(decided_failing),
      .out_located(decided_located),
      .out_col(decided_col),
      .out_applied(decided_applied),
      .out_num(decided_num),
      .out_col0(decided_col0),
      .out_value0(decided_value0),
      .out_col1(decided_col1),
      .out_value1(decided_value1)
  );

  sam_row_fork #(
      .DEPTH(QUEUE_DEPTH)
  ) u_fork (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(decided_valid),
      .in_row(decided_row),
      .in_slot(decided_slot),
      .in_ctx(decided_ctx),
      .in_failing(decided_failing),
      .in_located(decided_located),
      .in_col(decided_col),
      .in_applied(decided_applied),
      .in_num(decided_num),
      .in_col0(decided_col0),
      .in_value0(decided_value0),
      .in_col1(decided_col1),
      .in_value1(decided_value1),
      .count(queue_count),
      .buf_valid(corr_buf.valid),
      .buf_ready(corr_buf.ready),
      .buf_slot(corr_buf.slot),
      .buf_ctx(corr_buf.ctx),
      .buf_row(corr_buf.row),
      .buf_col(corr_buf.col),
      .buf_value(corr_buf.value),
      .syn_valid(corr_syn.valid),
      .syn_ready(corr_syn.ready),
      .syn_slot(corr_syn.slot),
      .syn_ctx(corr_syn.ctx),
      .syn_row(corr_syn.row),
      .syn_col(corr_syn.col),
      .syn_value(corr_syn.value),
      .res_valid(res.valid),
      .res_row(res.row),
      .res_slot(res.slot),
      .res_ctx(res.ctx),
      .res_failing(res.failing),
      .res_located(res.located),
      .res_col(res.col),
      .res_applied(res.applied)
  );

  logic unused_ctx;
  assign unused_ctx = ^{rst_rd.rsp_valid, col_corr.slot, ctx.prio, ctx.slot[0], ctx.slot[1],
                        ctx.erase_row[0], ctx.erase_row[1], ctx.active[0], ctx.active[1],
                        ctx.bank[0], ctx.bank[1], ctx.eps[0], ctx.eps[1]};

endmodule
