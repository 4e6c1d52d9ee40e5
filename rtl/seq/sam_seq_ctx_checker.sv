// Decode context ownership and job accounting

module sam_seq_ctx_checker
  import sam_pkg::*;
#(
    parameter bit IMMEDIATE = 1'b0
) (
    input logic     clk,
    input logic     rst_n,
    // contexts
    input logic     ctx_active    [NUM_CTX],
    input slot_t    ctx_slot      [NUM_CTX],
    input bank_t    ctx_bank      [NUM_CTX],
    input hcount_t  ctx_h         [NUM_CTX],
    // syndrome passes
    input logic     start_valid,
    input logic     start_ready,
    input slot_t    start_slot,
    input bank_t    start_bank,
    input logic     pass_done,
    input bank_t    pass_done_bank,
    // jobs and results
    input logic     colreq_valid,
    input logic     colreq_ready,
    input slot_t    colreq_slot,
    input ctx_t     colreq_ctx,
    input logic     rowjob_valid,
    input logic     rowjob_ready,
    input slot_t    rowjob_slot,
    input ctx_t     rowjob_ctx,
    input logic     verdict_valid,
    input slot_t    verdict_slot,
    input ctx_t     verdict_ctx,
    input logic     rowres_valid,
    input slot_t    rowres_slot,
    input ctx_t     rowres_ctx,
    // row table loads
    input logic     load_start,
    input ctx_t     load_ctx,
    input slot_t    load_slot,
    input logic     load_done
);

  localparam int COUNT_W = 9;

  typedef logic [COUNT_W-1:0] count_t;

  logic   pass_run_q  [NUM_BANKS];
  slot_t  pass_slot_q [NUM_BANKS];
  count_t col_out_q   [NUM_CTX];
  count_t row_out_q   [NUM_CTX];
  count_t col_out_next[NUM_CTX];
  count_t row_out_next[NUM_CTX];
  hcount_t h_q        [NUM_CTX];
  logic   active_q    [NUM_CTX];
  logic   load_busy_q;

  logic   start_fire;
  logic   col_fire    [NUM_CTX];
  logic   row_fire    [NUM_CTX];
  logic   col_back    [NUM_CTX];
  logic   row_back    [NUM_CTX];

  assign start_fire = start_valid && start_ready;

  // count jobs in flight per context
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      col_fire[c] = colreq_valid && colreq_ready && (colreq_ctx == ctx_t'(c));
      row_fire[c] = rowjob_valid && rowjob_ready && (rowjob_ctx == ctx_t'(c));
      col_back[c] = verdict_valid && (verdict_ctx == ctx_t'(c));
      row_back[c] = rowres_valid && (rowres_ctx == ctx_t'(c));
      col_out_next[c] = col_out_q[c] + count_t'(col_fire[c]) - count_t'(col_back[c]);
      row_out_next[c] = row_out_q[c] + count_t'(row_fire[c]) - count_t'(row_back[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        pass_run_q[b] <= 1'b0;
        pass_slot_q[b] <= '0;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        col_out_q[c] <= '0;
        row_out_q[c] <= '0;
        h_q[c] <= '0;
        active_q[c] <= 1'b0;
      end
      load_busy_q <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (start_fire && (start_bank == bank_t'(b))) begin
          pass_run_q[b] <= 1'b1;
          pass_slot_q[b] <= start_slot;
        end else if (pass_done && (pass_done_bank == bank_t'(b))) begin
          pass_run_q[b] <= 1'b0;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        col_out_q[c] <= col_out_next[c];
        row_out_q[c] <= row_out_next[c];
        h_q[c] <= ctx_h[c];
        active_q[c] <= ctx_active[c];
      end
      if (load_start) begin
        load_busy_q <= 1'b1;
      end else if (load_done) begin
        load_busy_q <= 1'b0;
      end
    end
  end

  // A bank serves one block: both contexts never share one, and a running pass shares its
  // bank only with the context that decodes the same slot (a first decode loading during its
  // pass).
  logic ok_ctx_banks;
  logic ok_pass_banks;
  logic ok_pass_start;

  always_comb begin
    ok_ctx_banks = !(ctx_active[0] && ctx_active[1] && (ctx_bank[0] == ctx_bank[1]));
    ok_pass_banks = 1'b1;
    ok_pass_start = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pass_run_q[b] && ctx_active[c] && (ctx_bank[c] == bank_t'(b)) &&
            (ctx_slot[c] != pass_slot_q[b])) begin
          ok_pass_banks = 1'b0;
        end
      end
      if (start_fire && (start_bank == bank_t'(b)) && pass_run_q[b]) begin
        ok_pass_start = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (start_fire && ctx_active[c] && (ctx_bank[c] == start_bank) &&
          (ctx_slot[c] != start_slot)) begin
        ok_pass_start = 1'b0;
      end
    end
  end

  // a slot is in one context at most
  logic ok_ctx_slots;

  assign ok_ctx_slots = !(ctx_active[0] && ctx_active[1] && (ctx_slot[0] == ctx_slot[1]));

  // Jobs leave with their context's slot, and every result comes back to a context that has a
  // job of its kind in flight, with that context's slot. A context holds no job once free.
  logic ok_job_tags;
  logic ok_result_tags;
  logic ok_no_extra;
  logic ok_none_lost;

  always_comb begin
    ok_job_tags = 1'b1;
    ok_result_tags = 1'b1;
    ok_no_extra = 1'b1;
    ok_none_lost = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if ((col_fire[c] || row_fire[c]) && !ctx_active[c]) ok_job_tags = 1'b0;
      if (col_fire[c] && (colreq_slot != ctx_slot[c])) ok_job_tags = 1'b0;
      if (row_fire[c] && (rowjob_slot != ctx_slot[c])) ok_job_tags = 1'b0;
      if (col_back[c] && (verdict_slot != ctx_slot[c])) ok_result_tags = 1'b0;
      if (row_back[c] && (rowres_slot != ctx_slot[c])) ok_result_tags = 1'b0;
      if (col_back[c] && (col_out_q[c] == '0)) ok_no_extra = 1'b0;
      if (row_back[c] && (row_out_q[c] == '0)) ok_no_extra = 1'b0;
      if (!ctx_active[c] && ((col_out_next[c] != '0) || (row_out_next[c] != '0))) begin
        ok_none_lost = 1'b0;
      end
    end
  end

  // A half-iteration ends only with no job of the context in flight.
  logic ok_pass_end;

  always_comb begin
    ok_pass_end = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_active[c] && active_q[c] && (ctx_h[c] == h_q[c] + hcount_t'(1)) &&
          ((col_out_q[c] != '0) || (row_out_q[c] != '0) || col_back[c] || row_back[c])) begin
        ok_pass_end = 1'b0;
      end
    end
  end

  // one row table load in flight, for a context that holds the named slot
  logic ok_one_load;
  logic ok_load_done;
  logic ok_load_ctx;

  assign ok_one_load = !(load_start && load_busy_q);
  assign ok_load_done = !(load_done && !load_busy_q);
  assign ok_load_ctx = !load_start || (ctx_active[load_ctx] && (ctx_slot[load_ctx] == load_slot));

  if (IMMEDIATE) begin : g_immediate
    always @(posedge clk) begin
      if (rst_n) begin
        assert (ok_ctx_banks);
        assert (ok_pass_banks);
        assert (ok_pass_start);
        assert (ok_ctx_slots);
        assert (ok_job_tags);
        assert (ok_result_tags);
        assert (ok_no_extra);
        assert (ok_none_lost);
        assert (ok_pass_end);
        assert (ok_one_load);
        assert (ok_load_done);
        assert (ok_load_ctx);
      end
    end
  end else begin : g_concurrent
    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    a_ctx_banks :
    assert property (ok_ctx_banks);
    a_pass_banks :
    assert property (ok_pass_banks);
    a_pass_start :
    assert property (ok_pass_start);
    a_ctx_slots :
    assert property (ok_ctx_slots);
    a_job_tags :
    assert property (ok_job_tags);
    a_result_tags :
    assert property (ok_result_tags);
    a_no_extra :
    assert property (ok_no_extra);
    a_none_lost :
    assert property (ok_none_lost);
    a_pass_end :
    assert property (ok_pass_end);
    a_one_load :
    assert property (ok_one_load);
    a_load_done :
    assert property (ok_load_done);
    a_load_ctx :
    assert property (ok_load_ctx);
  end

endmodule
