// Column syndrome store assertions

module sam_csyn_checker
  import sam_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      buf_valid,
    input logic                      buf_ready,
    input logic                      buf_write,
    input slice_t                    buf_slice,
    input row_t                      buf_row,
    input logic                      start_valid,
    input logic                      start_ready,
    input logic                      req_valid,
    input logic                      req_ready,
    input col_t                      req_col,
    input logic                      job_valid,
    input logic                      job_ready,
    input col_t                      job_col,
    input csyn_vec_t                 job_syn,
    input logic                      verdict_valid,
    input col_t                      verdict_col,
    input logic                      update_valid,
    input logic                      update_ready,
    input col_t                      update_col,
    input logic                      pass_write,
    input bank_t                     pass_bank,
    input bank_t                     job_bank,
    input logic                      job_read,
    input logic                      update_op,
    input bank_t                     update_bank,
    input slot_t                     start_slot,
    input logic                      flag_rd_valid,
    input slot_t                     flag_rd_slot,
    input logic                      flag_wr_valid,
    input slot_t                     flag_wr_slot,
    input logic      [NUM_SLOTS-1:0] flag_wr_busy,
    input logic                      flag_write,
    input logic                      flag_read
);

  localparam int JOB_DEPTH = 4;
  localparam int OPEN_W = $clog2(JOB_DEPTH + 2) + 1;

  logic [OPEN_W-1:0] open_jobs;

  // no port accepts a transfer during reset
  // The update ready is left out, because it comes from the update stages alone and is high in
  // reset, where reset wins over the capture.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !start_ready && !req_ready);

  // buffer requests and column jobs hold until taken
  a_buf_hold :
  assert property (@(posedge clk) disable iff (!rst_n) buf_valid && !buf_ready |=>
      buf_valid && $stable(
      {buf_write, buf_slice, buf_row}
  ));

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=>
      job_valid && $stable(
      {job_col, job_syn}
  ));

  // columns in range
  a_req_col :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_col < col_t'(NUM_COLS));

  a_verdict_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_col < col_t'(NUM_COLS));

  a_update_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> update_col < col_t'(NUM_COLS));

  // sources of the unit hold their requests
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=> start_valid);

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=>
      req_valid && $stable(
      req_col
  ));

  a_update_hold :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid && !update_ready |=>
      update_valid && $stable(
      update_col
  ));

  // one access per macro and cycle
  a_job_alone :
  assert property (@(posedge clk) disable iff (!rst_n) job_read |->
      !(pass_write && pass_bank == job_bank) &&
      !(update_op && update_bank == job_bank));

  // the flag store of a bank is read or written, never both
  a_flag_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flag_read && flag_write |->
      pass_bank != job_bank);

  // no flag access of a slot whose table ingest is still writing
  a_flag_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n) flag_rd_valid |->
      flag_rd_slot < slot_t'(NUM_SLOTS) && !flag_wr_busy[flag_rd_slot]);

  a_flag_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) flag_wr_valid |->
      flag_wr_slot < slot_t'(NUM_SLOTS) && !flag_wr_busy[flag_wr_slot]);

  a_start_slot :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |->
      start_slot < slot_t'(NUM_SLOTS));

  // one column job for each request taken, in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_jobs <= '0;
    end else begin
      open_jobs <= open_jobs + OPEN_W'(req_valid && req_ready) - OPEN_W'(job_valid && job_ready);
    end
  end

  a_job_requested :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> open_jobs != '0);

  a_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) open_jobs <= OPEN_W'(JOB_DEPTH + 1));

  // the pass and the update path use different banks
  a_pass_bank :
  assert property (@(posedge clk) disable iff (!rst_n) pass_write && update_op |->
      pass_bank != update_bank);

endmodule

bind sam_csyn sam_csyn_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .buf_valid(buf_port.req_valid),
    .buf_ready(buf_port.req_ready),
    .buf_write(buf_port.req_write),
    .buf_slice(buf_port.req_slice),
    .buf_row(buf_port.req_row),
    .start_valid(pass.start_valid),
    .start_ready(pass.start_ready),
    .req_valid(req.valid),
    .req_ready(req.ready),
    .req_col(req.col),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_col(job.col),
    .job_syn(job.syn),
    .verdict_valid(verdict.valid),
    .verdict_col(verdict.col),
    .update_valid(row_corr.valid),
    .update_ready(row_corr.ready),
    .update_col(row_corr.col),
    .pass_write(pass_write),
    .pass_bank(pass_bank),
    .job_bank(job_bank),
    .job_read(job_read),
    .update_op(update_op),
    .update_bank(update_bank),
    .start_slot(pass.start_slot),
    .flag_rd_valid(rflag.rd_valid),
    .flag_rd_slot(rflag.rd_slot),
    .flag_wr_valid(rflag.wr_valid),
    .flag_wr_slot(rflag.wr_slot),
    .flag_wr_busy(rflag.wr_busy),
    .flag_write(flag_write),
    .flag_read(flag_read)
);
