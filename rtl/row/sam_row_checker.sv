// Row unit assertions

module sam_row_checker
  import sam_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input slot_t           ctx_slot      [NUM_CTX],
    input logic            rd_req_valid,
    input logic            rd_req_ready,
    input slot_t           rd_req_slot,
    input logic            rd_rsp_valid,
    input logic            job_valid,
    input logic            job_ready,
    input row_t            job_row,
    input slot_t           job_slot,
    input ctx_t            job_ctx,
    input row_mode_e       job_mode,
    input logic      [1:0] job_stall_num,
    input col_t            job_stall_col0,
    input col_t            job_stall_col1,
    input col_map_t        job_anchor,
    input col_map_t        job_judged,
    input logic            job_load_start,
    input logic            job_load_done,
    input ctx_t            job_load_ctx,
    input slot_t           job_load_slot,
    input logic            res_valid,
    input row_t            res_row,
    input slot_t           res_slot,
    input ctx_t            res_ctx,
    input logic            col_valid,
    input logic            col_ready,
    input slot_t           col_slot,
    input ctx_t            col_ctx,
    input col_t            col_col,
    input logic            buf_valid,
    input logic            buf_ready,
    input slot_t           buf_slot,
    input ctx_t            buf_ctx,
    input row_t            buf_row,
    input col_t            buf_col,
    input gf_t             buf_value,
    input logic            syn_valid,
    input logic            syn_ready,
    input slot_t           syn_slot,
    input ctx_t            syn_ctx,
    input row_t            syn_row,
    input col_t            syn_col,
    input gf_t             syn_value
);

  localparam int TagDepth = 16;
  localparam int TagW = $clog2(TagDepth);
  localparam int MaxOpen = 9;

  typedef struct packed {
    row_t  row;
    slot_t slot;
    ctx_t  ctx;
  } tag_t;

  logic                job_fire;
  logic                col_fire;
  logic                loading;
  ctx_t                loading_ctx;
  slot_t               loading_slot;
  logic     [     1:0] read_delay;
  row_map_t            rows_open     [NUM_CTX];
  logic     [    15:0] jobs_open     [NUM_CTX];
  logic     [    15:0] jobs_total;
  col_map_t            job_map;
  col_map_t            pass_map      [NUM_CTX];

  // open jobs in issue order
  tag_t                tags          [TagDepth];
  logic     [TagW-1:0] tag_head;
  logic     [TagW-1:0] tag_tail;
  tag_t                tag_first;
  tag_t                tag_second;
  tag_t                corr_expect;
  logic                corr_known;

  assign job_fire = job_valid && job_ready;
  assign col_fire = col_valid && col_ready;
  assign job_map  = (job_mode == ROW_FORCE) ? job_judged : job_anchor;

  // track loads, reads and open jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading      <= 1'b0;
      loading_ctx  <= '0;
      loading_slot <= '0;
      read_delay   <= '0;
      jobs_total   <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        rows_open[c] <= '0;
        jobs_open[c] <= '0;
      end
    end else begin
      if (job_load_start) begin
        loading      <= 1'b1;
        loading_ctx  <= job_load_ctx;
        loading_slot <= job_load_slot;
      end else if (job_load_done) begin
        loading <= 1'b0;
      end
      read_delay <= {read_delay[0], rd_req_valid && rd_req_ready};
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int r = 0; r < NUM_ROWS; r++) begin
          if (job_fire && job_ctx == ctx_t'(c) && job_row == row_t'(r)) begin
            rows_open[c][r] <= 1'b1;
          end else if (res_valid && res_ctx == ctx_t'(c) && res_row == row_t'(r)) begin
            rows_open[c][r] <= 1'b0;
          end
        end
        jobs_open[c] <= jobs_open[c] + 16'(job_fire && job_ctx == ctx_t'(c))
            - 16'(res_valid && res_ctx == ctx_t'(c));
      end
      jobs_total <= jobs_total + 16'(job_fire) - 16'(res_valid);
    end
  end

  // note the column map that each context's last job used
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (job_fire && job_ctx == ctx_t'(c)) begin
        pass_map[c] <= job_map;
      end
    end
  end

  // note the tag of every job taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_head <= '0;
      tag_tail <= '0;
    end else begin
      if (job_fire) begin
        tag_tail <= tag_tail + 1'b1;
      end
      if (res_valid) begin
        tag_head <= tag_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_fire) begin
      tags[tag_tail] <= '{row: job_row, slot: job_slot, ctx: job_ctx};
    end
  end

  // Corrections belong to the oldest open job, or to the next one in the cycle in which the
  // oldest reports, because the result is registered after its corrections have left.
  assign tag_first   = tags[tag_head];
  assign tag_second  = tags[tag_head+1'b1];
  assign corr_expect = res_valid ? tag_second : tag_first;
  assign corr_known  = jobs_total > 16'(res_valid);

  // row status reads answer after exactly RST_RD_LAT cycles
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid == read_delay[1]);

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> rd_req_slot == loading_slot);

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_load_start |-> !loading);

  // no job of the context being loaded arrives, while the other context runs on
  a_no_job_in_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && !job_load_done && job_valid |-> job_ctx != loading_ctx);

  // The solve pipeline keeps one column map per context, so a job taken while jobs of its
  // context are open must bring the map that they used.
  a_pass_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fire && (jobs_open[job_ctx] != '0) |-> job_map == pass_map[job_ctx]);

  // within a pass no two open jobs of one context touch one row
  a_row_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> !rows_open[job_ctx][job_row]);

  // column updates keep clear of their own context's row passes and load
  a_col_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_fire |-> (jobs_open[col_ctx] == '0) && !(job_fire && job_ctx == col_ctx));

  a_col_in_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_fire && loading && col_ctx == loading_ctx |-> job_load_done);

  a_col_slot :
  assert property (@(posedge clk) disable iff (!rst_n) col_fire |-> col_slot == ctx_slot[col_ctx]);

  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) col_fire |-> col_col < col_t'(NUM_COLS));

  // results leave in issue order with the row, slot and context of their job
  a_res_open :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> rows_open[res_ctx][res_row]);

  a_res_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> jobs_total != '0 && {res_row, res_slot, res_ctx} == tag_first);

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_total <= 16'(MaxOpen));

  a_buf_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_valid |-> corr_known && {buf_row, buf_slot, buf_ctx} == corr_expect);

  a_syn_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid |-> corr_known && {syn_row, syn_slot, syn_ctx} == corr_expect);

  a_stall_cols :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fire && job_mode == ROW_STALL && job_stall_num == 2'd2
      |-> job_stall_col0 != job_stall_col1 && job_stall_col1 < col_t'(NUM_COLS));

  a_stall_col0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fire && job_mode == ROW_STALL |-> job_stall_col0 < col_t'(NUM_COLS));

  // valid and payload held until ready on every stream
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      {job_row, job_slot, job_ctx, job_mode}
  ));

  a_buf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_valid && !buf_ready |=> buf_valid && $stable(
      {buf_slot, buf_ctx, buf_row, buf_col, buf_value}
  ));

  a_syn_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && !syn_ready |=> syn_valid && $stable(
      {syn_slot, syn_ctx, syn_row, syn_col, syn_value}
  ));

endmodule
