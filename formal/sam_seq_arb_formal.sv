// Engine arbitration between two decode contexts, proof harness

module sam_seq_arb_formal
  import sam_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       busy          [NUM_CTX],
    input logic       first_decode  [NUM_CTX],
    input logic       take,
    input ctx_t       take_ctx,
    input logic       take_older    [NUM_CTX],
    input logic       col_valid     [NUM_CTX],
    input col_t       col_col       [NUM_CTX],
    input slot_t      col_slot      [NUM_CTX],
    input logic       row_valid     [NUM_CTX],
    input row_t       row_row       [NUM_CTX],
    input slot_t      row_slot      [NUM_CTX],
    input row_mode_e  row_mode      [NUM_CTX],
    input col_map_t   row_anchor    [NUM_CTX],
    input col_map_t   row_judged    [NUM_CTX],
    input logic [1:0] row_stall_num [NUM_CTX],
    input col_t       row_stall_col0[NUM_CTX],
    input col_t       row_stall_col1[NUM_CTX],
    input logic       load_request  [NUM_CTX],
    input slot_t      load_slot     [NUM_CTX],
    input logic       finishing     [NUM_CTX],
    input logic       write_done,
    input logic       col_ready_in,
    input logic       row_ready_in,
    input logic       load_done_in
);

  sam_colreq_if colreq ();
  sam_rowjob_if rowjob ();

  ctx_t prio;
  logic col_ready [NUM_CTX];
  logic row_ready [NUM_CTX];
  logic load_done [NUM_CTX];
  logic write_active;
  ctx_t write_ctx;
  logic desc_free [NUM_CTX];

  sam_seq_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .busy(busy),
      .first_decode(first_decode),
      .take(take),
      .take_ctx(take_ctx),
      .take_older(take_older),
      .prio(prio),
      .col_valid(col_valid),
      .col_col(col_col),
      .col_slot(col_slot),
      .col_ready(col_ready),
      .row_valid(row_valid),
      .row_row(row_row),
      .row_slot(row_slot),
      .row_mode(row_mode),
      .row_anchor(row_anchor),
      .row_judged(row_judged),
      .row_stall_num(row_stall_num),
      .row_stall_col0(row_stall_col0),
      .row_stall_col1(row_stall_col1),
      .row_ready(row_ready),
      .load_request(load_request),
      .load_slot(load_slot),
      .load_done(load_done),
      .colreq(colreq),
      .rowjob(rowjob),
      .finishing(finishing),
      .write_done(write_done),
      .write_active(write_active),
      .write_ctx(write_ctx),
      .desc_free(desc_free)
  );

  assign colreq.ready = col_ready_in;
  assign rowjob.ready = row_ready_in;
  assign rowjob.load_done = load_done_in;

  logic [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
  end

  // partner state: jobs offered, loads asked for and the load in flight
  logic   col_wait_q [NUM_CTX];
  col_t   col_col_q  [NUM_CTX];
  slot_t  col_slot_q [NUM_CTX];
  logic   row_wait_q [NUM_CTX];
  row_t   row_row_q  [NUM_CTX];
  logic   asked_q    [NUM_CTX];
  logic   started_q  [NUM_CTX];
  slot_t  asked_slot_q [NUM_CTX];
  logic   flight_q;
  ctx_t   flight_ctx_q;
  logic   offered_q;
  ctx_t   offered_ctx_q;
  col_t   offered_col_q;
  logic   row_offered_q;
  ctx_t   row_offered_ctx_q;
  row_t   row_offered_row_q;
  logic   row_taken_q;
  ctx_t   row_taken_ctx_q;
  logic   write_wait_q;
  ctx_t   write_ctx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        col_wait_q[c] <= 1'b0;
        col_col_q[c] <= '0;
        col_slot_q[c] <= '0;
        row_wait_q[c] <= 1'b0;
        row_row_q[c] <= '0;
        asked_q[c] <= 1'b0;
        started_q[c] <= 1'b0;
        asked_slot_q[c] <= '0;
      end
      flight_q <= 1'b0;
      flight_ctx_q <= '0;
      offered_q <= 1'b0;
      offered_ctx_q <= '0;
      offered_col_q <= '0;
      row_offered_q <= 1'b0;
      row_offered_ctx_q <= '0;
      row_offered_row_q <= '0;
      row_taken_q <= 1'b0;
      row_taken_ctx_q <= '0;
      write_wait_q <= 1'b0;
      write_ctx_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        col_wait_q[c] <= col_valid[c] && !col_ready[c];
        col_col_q[c] <= col_col[c];
        col_slot_q[c] <= col_slot[c];
        row_wait_q[c] <= row_valid[c] && !row_ready[c];
        row_row_q[c] <= row_row[c];
        if (load_done[c]) begin
          asked_q[c] <= 1'b0;
          started_q[c] <= 1'b0;
        end else if (load_request[c]) begin
          asked_q[c] <= 1'b1;
          asked_slot_q[c] <= load_slot[c];
        end
        if (rowjob.load_start && (rowjob.load_ctx == ctx_t'(c))) begin
          started_q[c] <= 1'b1;
        end
      end
      if (rowjob.load_start) begin
        flight_q <= 1'b1;
        flight_ctx_q <= rowjob.load_ctx;
      end else if (load_done_in) begin
        flight_q <= 1'b0;
      end
      offered_q <= colreq.valid && !colreq.ready;
      offered_ctx_q <= colreq.ctx;
      offered_col_q <= colreq.col;
      row_offered_q <= rowjob.valid && !rowjob.ready;
      row_offered_ctx_q <= rowjob.ctx;
      row_offered_row_q <= rowjob.row;
      row_taken_q <= rowjob.valid && rowjob.ready;
      row_taken_ctx_q <= rowjob.ctx;
      write_wait_q <= write_active && !write_done;
      write_ctx_q <= write_ctx;
    end
  end

  // Reset first, then contexts that hold an offered job until taken, ask for one load at a
  // time and keep its slot, and a row unit that finishes only the load in flight.
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (col_wait_q[c]) begin
        assume (col_valid[c] && col_col[c] == col_col_q[c] && col_slot[c] == col_slot_q[c]);
      end
      if (row_wait_q[c]) begin
        assume (row_valid[c] && row_row[c] == row_row_q[c]);
      end
      assume (!(load_request[c] && asked_q[c]));
      if (asked_q[c]) begin
        assume (load_slot[c] == asked_slot_q[c]);
      end
    end
    assume (!load_done_in || flight_q);
    assume (!write_done || write_active);
  end

  always_comb begin
    if (cycle != 2'd0) begin
      // one table load in flight, started once per request with the asking context's slot,
      // and its done returned to that context alone
      assert (!(rowjob.load_start && flight_q));
      assert (!rowjob.load_start || ((asked_q[rowjob.load_ctx] || load_request[rowjob.load_ctx]) &&
                                     !started_q[rowjob.load_ctx]));
      assert (!rowjob.load_start || (rowjob.load_slot == load_slot[rowjob.load_ctx]));
      for (int c = 0; c < NUM_CTX; c++) begin
        assert (!load_done[c] || (flight_q && flight_ctx_q == ctx_t'(c)));
        assert (!started_q[c] || asked_q[c]);
        assert (u_arb.load_pending_q[c] == (asked_q[c] && !started_q[c]));
        assert (!started_q[c] || (flight_q && flight_ctx_q == ctx_t'(c)));
      end
      assert (load_done[0] + load_done[1] == 2'(load_done_in));
      assert (flight_q == (started_q[0] || started_q[1]));
      assert (!(started_q[0] && started_q[1]));

      // each job reaches the engine with its own context's fields, and a handshake there is a
      // handshake of that context alone
      assert (!colreq.valid || (col_valid[colreq.ctx] && colreq.col == col_col[colreq.ctx] &&
                                colreq.slot == col_slot[colreq.ctx]));
      assert (!rowjob.valid || (row_valid[rowjob.ctx] && rowjob.row == row_row[rowjob.ctx] &&
                                rowjob.slot == row_slot[rowjob.ctx] &&
                                rowjob.mode == row_mode[rowjob.ctx] &&
                                rowjob.anchor == row_anchor[rowjob.ctx] &&
                                rowjob.judged == row_judged[rowjob.ctx] &&
                                rowjob.stall_num == row_stall_num[rowjob.ctx] &&
                                rowjob.stall_col0 == row_stall_col0[rowjob.ctx] &&
                                rowjob.stall_col1 == row_stall_col1[rowjob.ctx]));
      for (int c = 0; c < NUM_CTX; c++) begin
        assert ((col_valid[c] && col_ready[c]) ==
                (colreq.valid && colreq.ready && colreq.ctx == ctx_t'(c)));
        assert ((row_valid[c] && row_ready[c]) ==
                (rowjob.valid && rowjob.ready && rowjob.ctx == ctx_t'(c)));
      end

      // an offered column request holds, and contention goes to the priority context
      assert (!offered_q || (colreq.valid && colreq.ctx == offered_ctx_q &&
                             colreq.col == offered_col_q));
      assert (!(col_valid[0] && col_valid[1] && !offered_q) || (colreq.ctx == prio));
      // An offered row job holds, the input serves any context with a job, and contention goes
      // to the priority context whatever either context has in flight.
      assert (!row_offered_q || (rowjob.valid && rowjob.ctx == row_offered_ctx_q &&
                                 rowjob.row == row_offered_row_q));
      assert (rowjob.valid == (row_valid[0] || row_valid[1]));
      assert (!(row_valid[0] && row_valid[1] && !row_offered_q) || (rowjob.ctx == prio));

      // descriptor writes one at a time, each for a finishing context
      assert (!(desc_free[0] && desc_free[1]));
      for (int c = 0; c < NUM_CTX; c++) begin
        assert (!desc_free[c] || finishing[c]);
      end
      assert (!write_wait_q || (write_ctx == write_ctx_q));
      assert (flight_q == u_arb.load_busy_q);
      assert (!flight_q || (flight_ctx_q == u_arb.load_ctx_q));
    end
  end

  // reach contention on both engine inputs, row jobs that switch context while the other
  // context still offers one, and a load that waited for another
  always_comb begin
    if (cycle != 2'd0) begin
      cover (col_valid[0] && col_valid[1] && colreq.ready && colreq.ctx == ctx_t'(1));
      cover (row_valid[0] && row_valid[1] && rowjob.ready && rowjob.ctx == ctx_t'(1));
      cover (row_taken_q && row_taken_ctx_q == ctx_t'(1) && row_valid[1] && rowjob.ready &&
             rowjob.ctx == ctx_t'(0));
      cover (rowjob.load_start && asked_q[rowjob.load_ctx]);
    end
  end

endmodule
