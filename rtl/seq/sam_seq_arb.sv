// Engine arbitration between the decode contexts

module sam_seq_arb
  import sam_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    // priority
    input  logic                 busy          [NUM_CTX],
    input  logic                 first_decode  [NUM_CTX],
    input  logic                 take,
    input  ctx_t                 take_ctx,
    input  logic                 take_older    [NUM_CTX],
    output ctx_t                 prio,
    // column jobs
    input  logic                 col_valid     [NUM_CTX],
    input  col_t                 col_col       [NUM_CTX],
    input  slot_t                col_slot      [NUM_CTX],
    output logic                 col_ready     [NUM_CTX],
    // row jobs
    input  logic                 row_valid     [NUM_CTX],
    input  row_t                 row_row       [NUM_CTX],
    input  slot_t                row_slot      [NUM_CTX],
    input  row_mode_e            row_mode      [NUM_CTX],
    input  col_map_t             row_anchor    [NUM_CTX],
    input  col_map_t             row_judged    [NUM_CTX],
    input  logic       [    1:0] row_stall_num [NUM_CTX],
    input  col_t                 row_stall_col0[NUM_CTX],
    input  col_t                 row_stall_col1[NUM_CTX],
    output logic                 row_ready     [NUM_CTX],
    // row table loads
    input  logic                 load_request  [NUM_CTX],
    input  slot_t                load_slot     [NUM_CTX],
    output logic                 load_done     [NUM_CTX],
    // engines
           sam_colreq_if.source  colreq,
           sam_rowjob_if.source  rowjob,
    // decode-end writes
    input  logic                 finishing     [NUM_CTX],
    input  logic                 write_done,
    output logic                 write_active,
    output ctx_t                 write_ctx,
    output logic                 desc_free     [NUM_CTX]
);

  ctx_t  prio_q;
  ctx_t  elder_q;
  logic  col_lock_q;
  ctx_t  col_owner_q;
  logic  row_lock_q;
  ctx_t  row_owner_q;
  logic  load_pending_q [NUM_CTX];
  logic  load_busy_q;
  ctx_t  load_ctx_q;
  logic  write_lock_q;
  ctx_t  write_owner_q;

  ctx_t  col_pick;
  ctx_t  row_pick;
  ctx_t  load_pick;
  ctx_t  write_pick;
  ctx_t  other;
  logic  load_want      [NUM_CTX];
  logic  load_free;
  logic  load_issue;

  // A job offered and not yet taken keeps its context, so that the engine input holds still.
  // Row jobs of the two contexts interleave, because the row unit keeps each context's pass map.
  always_comb begin
    if (col_lock_q || (!col_valid[0] && !col_valid[1])) begin
      col_pick = col_owner_q;
    end else if (col_valid[0] && col_valid[1]) begin
      col_pick = prio_q;
    end else begin
      col_pick = ctx_t'(col_valid[1]);
    end
    if (row_lock_q || (!row_valid[0] && !row_valid[1])) begin
      row_pick = row_owner_q;
    end else if (row_valid[0] && row_valid[1]) begin
      row_pick = prio_q;
    end else begin
      row_pick = ctx_t'(row_valid[1]);
    end
  end

  // column request
  assign colreq.valid = col_valid[col_pick];
  assign colreq.col = col_col[col_pick];
  assign colreq.slot = col_slot[col_pick];
  assign colreq.ctx = col_pick;

  // row job with its context's pass fields
  assign rowjob.valid = row_valid[row_pick];
  assign rowjob.row = row_row[row_pick];
  assign rowjob.slot = row_slot[row_pick];
  assign rowjob.ctx = row_pick;
  assign rowjob.mode = row_mode[row_pick];
  assign rowjob.anchor = row_anchor[row_pick];
  assign rowjob.judged = row_judged[row_pick];
  assign rowjob.stall_num = row_stall_num[row_pick];
  assign rowjob.stall_col0 = row_stall_col0[row_pick];
  assign rowjob.stall_col1 = row_stall_col1[row_pick];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      col_ready[c] = colreq.ready && (col_pick == ctx_t'(c));
      row_ready[c] = rowjob.ready && (row_pick == ctx_t'(c));
      load_want[c] = load_pending_q[c] || load_request[c];
      load_done[c] = rowjob.load_done && (load_ctx_q == ctx_t'(c));
    end
  end

  // One row table load at a time. The next starts in the cycle after the last done, which keeps
  // the row unit's done off the path to its start.
  assign load_free = !load_busy_q;
  assign load_pick = (load_want[0] && load_want[1]) ? prio_q : ctx_t'(!load_want[0]);
  assign load_issue = load_free && (load_want[0] || load_want[1]);

  // Issue a load in the cycle of its request, so that a free row unit starts it as the context
  // becomes active. The row unit captures the context and slot with the start.
  assign rowjob.load_start = load_issue;
  assign rowjob.load_ctx = load_pick;
  assign rowjob.load_slot = load_slot[load_pick];

  // one descriptor write at a time, context 0 first
  assign write_pick = write_lock_q ? write_owner_q : ctx_t'(!finishing[0]);
  assign write_active = finishing[write_pick];
  assign write_ctx = write_pick;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      desc_free[c] = write_done && (write_pick == ctx_t'(c));
    end
  end

  // Judge the elder when a context takes a block beside a busy one. A re-decode keeps its
  // place in block order, so it can be older or younger than the other block.
  assign other = !take_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prio_q <= '0;
      elder_q <= '0;
      col_lock_q <= 1'b0;
      col_owner_q <= '0;
      row_lock_q <= 1'b0;
      row_owner_q <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        load_pending_q[c] <= 1'b0;
      end
      load_busy_q <= 1'b0;
      load_ctx_q <= '0;
      write_lock_q <= 1'b0;
      write_owner_q <= '0;
    end else begin
      // order the contexts
      if (take) begin
        elder_q <= (busy[other] && !take_older[other]) ? other : take_ctx;
      end

      // register the winner for the next cycle
      if (first_decode[0] != first_decode[1]) begin
        prio_q <= first_decode[0] ? ctx_t'(0) : ctx_t'(1);
      end else begin
        prio_q <= elder_q;
      end

      // hold an offered job
      col_lock_q <= colreq.valid && !colreq.ready;
      col_owner_q <= col_pick;
      row_lock_q <= rowjob.valid && !rowjob.ready;
      row_owner_q <= row_pick;

      // queue and issue loads
      for (int c = 0; c < NUM_CTX; c++) begin
        if (load_issue && (load_pick == ctx_t'(c))) begin
          load_pending_q[c] <= 1'b0;
        end else if (load_request[c]) begin
          load_pending_q[c] <= 1'b1;
        end
      end
      if (load_issue) begin
        load_busy_q <= 1'b1;
        load_ctx_q  <= load_pick;
      end else if (rowjob.load_done) begin
        load_busy_q <= 1'b0;
      end

      // keep the writer to its last word
      write_lock_q <= write_active && !write_done;
      write_owner_q <= write_pick;
    end
  end

  assign prio = prio_q;

endmodule
