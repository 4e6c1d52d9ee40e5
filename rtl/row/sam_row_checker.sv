// Row unit assertions

module sam_row_checker
  import sam_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input slot_t           ctx_slot,
    input logic            rd_req_valid,
    input logic            rd_req_ready,
    input logic            rd_rsp_valid,
    input logic            job_valid,
    input logic            job_ready,
    input row_t            job_row,
    input slot_t           job_slot,
    input row_mode_e       job_mode,
    input logic      [1:0] job_stall_num,
    input col_t            job_stall_col0,
    input col_t            job_stall_col1,
    input logic            job_load_start,
    input logic            job_load_done,
    input logic            res_valid,
    input row_t            res_row,
    input slot_t           res_slot,
    input logic            col_valid,
    input logic            col_ready,
    input slot_t           col_slot,
    input col_t            col_col,
    input logic            buf_valid,
    input logic            buf_ready,
    input slot_t           buf_slot,
    input row_t            buf_row,
    input col_t            buf_col,
    input gf_t             buf_value,
    input logic            syn_valid,
    input logic            syn_ready,
    input slot_t           syn_slot,
    input row_t            syn_row,
    input col_t            syn_col,
    input gf_t             syn_value
);

  logic            job_fire;
  logic            col_fire;
  logic            loading;
  logic     [ 1:0] read_delay;
  row_map_t        rows_open;
  logic     [15:0] jobs_open;
  slot_t           job_slots [NUM_ROWS];

  assign job_fire = job_valid && job_ready;
  assign col_fire = col_valid && col_ready;

  // track loads, reads and open jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading    <= 1'b0;
      read_delay <= '0;
      rows_open  <= '0;
      jobs_open  <= '0;
    end else begin
      if (job_load_start) begin
        loading <= 1'b1;
      end else if (job_load_done) begin
        loading <= 1'b0;
      end
      read_delay <= {read_delay[0], rd_req_valid && rd_req_ready};
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (job_fire && job_row == row_t'(r)) begin
          rows_open[r] <= 1'b1;
        end else if (res_valid && res_row == row_t'(r)) begin
          rows_open[r] <= 1'b0;
        end
      end
      jobs_open <= jobs_open + 16'(job_fire) - 16'(res_valid);
    end
  end

  // note the slot each open row job was issued with
  always_ff @(posedge clk) begin
    if (job_fire) begin
      job_slots[job_row] <= job_slot;
    end
  end

  // row status reads answer after exactly RST_RD_LAT cycles
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid == read_delay[1]);

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_load_start |-> !loading);

  a_no_job_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) loading && !job_load_done |-> !job_fire);

  // within a pass no two open jobs touch one row
  a_row_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> !rows_open[job_row]);

  // column updates keep clear of row passes
  a_col_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) col_fire |-> (jobs_open == '0) && !job_fire);

  a_col_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) col_fire |-> !loading || job_load_done);

  a_col_slot :
  assert property (@(posedge clk) disable iff (!rst_n) col_fire |-> col_slot == ctx_slot);

  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) col_fire |-> col_col < col_t'(NUM_COLS));

  a_res_order :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> rows_open[res_row]);

  // results and corrections keep the slot of their job
  a_res_slot :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_slot == job_slots[res_row]);

  a_buf_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_valid |-> rows_open[buf_row] && buf_slot == job_slots[buf_row]);

  a_syn_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid |-> rows_open[syn_row] && syn_slot == job_slots[syn_row]);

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
      job_row
  ) && $stable(
      job_slot
  ) && $stable(
      job_mode
  ));

  a_buf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_valid && !buf_ready |=> buf_valid && $stable(
      buf_slot
  ) && $stable(
      buf_row
  ) && $stable(
      buf_col
  ) && $stable(
      buf_value
  ));

  a_syn_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid && !syn_ready |=> syn_valid && $stable(
      syn_slot
  ) && $stable(
      syn_row
  ) && $stable(
      syn_col
  ) && $stable(
      syn_value
  ));

endmodule
