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
  logic [           8:0] request_count;
  logic [           8:0] response_count;
  logic                  request_fire;
  logic [RST_RD_LAT-1:0] pending_valid;
  row_t                  pending_row     [RST_RD_LAT];
  logic                  load_valid;
  row_t                  load_row;

  // table ports
  gf_t                   read_s1;
  gf_t                   read_s2;
  row_t                  read_row;
  logic                  upd_busy;
  logic                  upd_valid;
  row_t                  upd_row;
  gf_t                   upd_s1;
  gf_t                   upd_s2;

  // solve and fork
  logic                  job_fire;
  logic [           2:0] in_flight;
  logic [        QW-1:0] queue_count;
  logic                  decided_valid;
  row_t                  decided_row;
  slot_t                 decided_slot;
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
  assign rst_rd.req_slot = job.load_slot;
  assign rst_rd.req_row = request_count[7:0];
  assign request_fire = rst_rd.req_valid && rst_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading        <= 1'b0;
      request_count  <= '0;
      response_count <= '0;
      job.load_done  <= 1'b0;
    end else begin
      job.load_done <= 1'b0;
      if (job.load_start) begin
        loading        <= 1'b1;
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
      .in_row(col_corr.row),
      .in_col(col_corr.col),
      .in_value(col_corr.value),
      .busy(upd_busy),
      .upd_valid(upd_valid),
      .upd_row(upd_row),
      .upd_s1(upd_s1),
      .upd_s2(upd_s2)
  );

  // working table
  sam_row_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_row(load_row),
      .load_s1(rst_rd.rsp_s1),
      .load_s2(rst_rd.rsp_s2),
      .missing_map(ctx.missing_map[0]),
      .clear_valid(decided_valid && decided_applied),
      .clear_row(decided_row),
      .upd_valid(upd_valid),
      .upd_row(upd_row),
      .upd_s1(upd_s1),
      .upd_s2(upd_s2),
      .read_row(read_row),
      .read_s1(read_s1),
      .read_s2(read_s2),
      .row_nz(res.row_nz[0])
  );

  // Jobs wait for column updates still in the pipeline, and each job keeps a
  // queue entry reserved so the solve pipeline never stalls.
  assign job.ready = !loading && !upd_busy && (32'(queue_count) + 32'(in_flight) < QUEUE_DEPTH);
  assign job_fire  = job.valid && job.ready;

  sam_row_solve u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_fire),
      .in_row(job.row),
      .in_slot(job.slot),
      .in_mode(job.mode),
      .in_stall_num(job.stall_num),
      .in_stall_col0(job.stall_col0),
      .in_stall_col1(job.stall_col1),
      .erase_map(ctx.erase_map[0]),
      .four_track(ctx.four_track[0]),
      .anchor(job.anchor),
      .judged(job.judged),
      .read_row(read_row),
      .read_s1(read_s1),
      .read_s2(read_s2),
      .in_flight(in_flight),
      .out_valid(decided_valid),
      .out_row(decided_row),
      .out_slot(decided_slot),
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
      .buf_row(corr_buf.row),
      .buf_col(corr_buf.col),
      .buf_value(corr_buf.value),
      .syn_valid(corr_syn.valid),
      .syn_ready(corr_syn.ready),
      .syn_slot(corr_syn.slot),
      .syn_row(corr_syn.row),
      .syn_col(corr_syn.col),
      .syn_value(corr_syn.value),
      .res_valid(res.valid),
      .res_row(res.row),
      .res_slot(res.slot),
      .res_failing(res.failing),
      .res_located(res.located),
      .res_col(res.col),
      .res_applied(res.applied)
  );

  logic unused_ctx;
  assign unused_ctx = ^{rst_rd.rsp_valid, col_corr.slot, col_corr.ctx, job.ctx, job.load_ctx,
                        ctx.prio, ctx.slot[0], ctx.slot[1], ctx.erase_row[0], ctx.erase_row[1],
                        ctx.active[0], ctx.active[1], ctx.bank[0], ctx.bank[1], ctx.eps[0],
                        ctx.eps[1], ctx.missing_map[1], ctx.erase_map[1], ctx.four_track[1]};
  assign res.row_nz[1] = '0;
  assign res.ctx = '0;
  assign corr_buf.ctx = '0;
  assign corr_syn.ctx = '0;

endmodule
