// Sequencer progress proof harness

module sam_seq_progress_formal
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // slots
    input logic                  dec_avail,
    input slot_t                 dec_slot,
    input bank_t                 dec_bank,
    input logic                  dec_redo,
    input logic                  bank_done_in [NUM_BANKS],
    input logic                  desc_free,
    input logic                  preempt_req,
    input row_map_t              missing,
    input track_map_t            mask,
    input logic                  erase_off,
    // partners
    input logic                  col_ready_in,
    input logic                  verdict_in,
    input col_t                  verdict_col,
    input logic                  verdict_ok,
    input logic                  verdict_dropped,
    input logic        [5:0]     verdict_num,
    input logic                  col_corr_in,
    input logic                  col_corr_ready,
    input row_t                  col_corr_row,
    input logic                  row_corr_in,
    input logic                  row_corr_ready,
    input col_t                  row_corr_col,
    input logic                  row_ready_in,
    input logic                  load_done_in,
    input logic                  rowres_in,
    input logic                  rowres_located,
    input col_t                  rowres_col,
    input logic                  rowres_applied,
    input row_map_t              row_nz,
    input col_map_t              col_nz,
    input logic                  upd_busy_in,
    // registers
    input logic                  deadline_hit,
    input logic        [8:0]     vote_thr
);

  // Small sizes: a cap of 3, which reaches post-processing, partners that answer within
  // LATENCY cycles, two settle cycles, and nonzero syndromes and erased rows in two columns and
  // two rows, each pair in one scanner group.
  localparam hcount_t CAP = hcount_t'(3);
  localparam int LATENCY = 2;
  localparam int SETTLE = 2;
  localparam col_map_t SMALL_COLS = col_map_t'(1) | (col_map_t'(1) << SLICE_COLS);
  localparam row_map_t SMALL_ROWS = row_map_t'(3);

  // Cycles of one step of a block (context, load, pass or judge), and of a whole block
  localparam int STEP_BOUND = 14;
  localparam int STEPS = 9;
  localparam int BOUND = STEPS * STEP_BOUND;

  typedef logic [3:0] wait_t;

  sam_colreq_if colreq ();
  sam_verdict_if verdict ();
  sam_corr_if col_corr ();
  sam_corr_if row_corr ();
  sam_rowjob_if rowjob ();
  sam_rowres_if rowres ();

  logic        bank_done     [NUM_BANKS];
  col_map_t    bank_col_nz   [NUM_BANKS];
  logic        bank_upd_busy [NUM_BANKS];
  logic        bank_expired  [NUM_BANKS];
  logic        busy;
  logic        first_decode;
  logic        dec_take;
  logic        dec_end;
  logic        dec_finish;
  logic        finishing;
  logic        end_preempt;
  logic        end_deadline;
  logic        ctx_active;
  slot_t       ctx_slot;
  bank_t       ctx_bank;
  eps_t        eps;
  erase_list_t erase_row;
  row_map_t    erase_map;
  logic        four_track;
  logic        flags_en;
  flag_limit_t flag_limit;
  hcount_t     h;
  desc_t       block_desc;
  logic        fin_failed;
  logic        fin_early;

  // Every bank shows the same column map, update status and deadline, so the context's bank
  // select passes them through whatever bank it holds.
  sam_seq_dec u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .take(dec_avail),
      .take_slot(dec_slot),
      .take_bank(dec_bank),
      .take_redo(dec_redo),
      .bank_done(bank_done),
      .preempt_req(preempt_req),
      .desc_free(desc_free),
      .busy(busy),
      .first_decode(first_decode),
      .dec_end(dec_end),
      .dec_finish(dec_finish),
      .finishing(finishing),
      .end_preempt(end_preempt),
      .end_deadline(end_deadline),
      .slot_missing(missing),
      .slot_mask(mask),
      .slot_erase_off(erase_off),
      .slot_block('0),
      .slot_exact('0),
      .slot_redecoded(1'b0),
      .slot_combined(1'b0),
      .slot_replaced('0),
      .taken_count('0),
      .cap(CAP),
      .cfg_flag_limit('0),
      .vote_thr(vote_thr),
      .pass_done(1'b0),
      .pass_done_bank('0),
      .pass_done_flagged('0),
      .col_nz(bank_col_nz),
      .upd_busy(bank_upd_busy),
      .bank_expired(bank_expired),
      .colreq(colreq),
      .verdict(verdict),
      .col_corr(col_corr),
      .row_corr(row_corr),
      .rowjob(rowjob),
      .rowres(rowres),
      .ctx_active(ctx_active),
      .ctx_slot(ctx_slot),
      .ctx_bank(ctx_bank),
      .eps(eps),
      .erase_row(erase_row),
      .erase_map(erase_map),
      .four_track(four_track),
      .flags_en(flags_en),
      .flag_limit(flag_limit),
      .h(h),
      .block_desc(block_desc),
      .fin_failed(fin_failed),
      .fin_early(fin_early)
  );

  // The context keeps the design's settle count, so shorten it here with a defparam.
  defparam u_dec.u_pass.SETTLE_CYCLES = SETTLE;

  assign dec_take = u_dec.dec_take;

  // connect the partners
  assign colreq.ready = col_ready_in;
  assign verdict.valid = verdict_in;
  assign verdict.col = verdict_col;
  assign verdict.ok = verdict_ok;
  assign verdict.num_corr = verdict_num;
  assign verdict.dropped = verdict_dropped;
  assign verdict.slot = ctx_slot;
  assign col_corr.valid = col_corr_in;
  assign col_corr.ready = col_corr_ready;
  assign col_corr.slot = '0;
  assign col_corr.row = col_corr_row;
  assign col_corr.col = '0;
  assign col_corr.value = '0;
  assign row_corr.valid = row_corr_in;
  assign row_corr.ready = row_corr_ready;
  assign row_corr.slot = '0;
  assign row_corr.row = '0;
  assign row_corr.col = row_corr_col;
  assign row_corr.value = '0;
  assign rowjob.ready = row_ready_in;
  assign rowjob.load_done = load_done_in;
  assign rowres.valid = rowres_in;
  assign rowres.row = '0;
  assign rowres.slot = ctx_slot;
  assign rowres.ctx = '0;
  assign row_corr.ctx = '0;
  assign col_corr.ctx = '0;
  assign verdict.ctx = '0;
  assign rowres.failing = 1'b0;
  assign rowres.located = rowres_located;
  assign rowres.col = rowres_col;
  assign rowres.applied = rowres_applied;
  assign rowres.row_nz[0] = row_nz;
  assign rowres.row_nz[1] = '0;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_done[b] = bank_done_in[b];
      bank_col_nz[b] = col_nz;
      bank_upd_busy[b] = upd_busy_in;
      bank_expired[b] = deadline_hit;
    end
  end

  logic [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
  end

  // Track jobs in flight and how long each partner has kept the sequencer waiting
  logic [8:0] cols_out;
  logic [8:0] rows_out;
  wait_t      col_wait;
  wait_t      row_wait;
  wait_t      verdict_wait;
  wait_t      rowres_wait;
  wait_t      load_wait;
  wait_t      bank_wait;
  wait_t      quiet_age;
  logic       load_pending;
  logic       col_fire;
  logic       row_fire;
  logic       active;

  assign col_fire = colreq.valid && colreq.ready;
  assign row_fire = rowjob.valid && rowjob.ready;
  assign active = (cols_out != '0) || (rows_out != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cols_out <= '0;
      rows_out <= '0;
      col_wait <= '0;
      row_wait <= '0;
      verdict_wait <= '0;
      rowres_wait <= '0;
      load_wait <= '0;
      bank_wait <= '0;
      quiet_age <= '0;
      load_pending <= 1'b0;
    end else begin
      cols_out <= cols_out + 9'(col_fire) - 9'(verdict_in);
      rows_out <= rows_out + 9'(row_fire) - 9'(rowres_in);
      col_wait <= (colreq.valid && !colreq.ready) ? col_wait + wait_t'(1) : '0;
      row_wait <= (rowjob.valid && !rowjob.ready) ? row_wait + wait_t'(1) : '0;
      verdict_wait <= ((cols_out != '0) && !verdict_in) ? verdict_wait + wait_t'(1) : '0;
      rowres_wait <= ((rows_out != '0) && !rowres_in) ? rowres_wait + wait_t'(1) : '0;
      if (rowjob.load_start) begin
        load_pending <= 1'b1;
      end else if (load_done_in) begin
        load_pending <= 1'b0;
      end
      load_wait <= (load_pending && !load_done_in) ? load_wait + wait_t'(1) : '0;
      bank_wait <= ((u_dec.u_pass.state_q == DEC_LOAD) && !bank_done[ctx_bank]) ?
          bank_wait + wait_t'(1) : '0;
      if (active) begin
        quiet_age <= '0;
      end else if (quiet_age != '1) begin
        quiet_age <= quiet_age + wait_t'(1);
      end
    end
  end

  // Reset first, then partners that keep the interface rules and answer within LATENCY cycles
  logic [8:0] vote_thr_q;

  always_ff @(posedge clk) begin
    if (cycle == 2'd0) begin
      vote_thr_q <= vote_thr;
    end
  end

  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (vote_thr == vote_thr_q);
    end
    assume (dec_slot < slot_t'(NUM_SLOTS));
    assume (dec_bank < bank_t'(NUM_BANKS));
    assume (mask == '0);
    assume ((missing & ~SMALL_ROWS) == '0);
    assume ((col_nz & ~SMALL_COLS) == '0);
    assume ((row_nz & ~SMALL_ROWS) == '0);
    assume (verdict_col < col_t'(NUM_COLS));
    assume (rowres_col < col_t'(NUM_COLS));

    // every result answers a job, within LATENCY cycles
    assume (!verdict_in || (cols_out != '0));
    assume (!rowres_in || (rows_out != '0));
    assume (verdict_wait < wait_t'(LATENCY));
    assume (rowres_wait < wait_t'(LATENCY));
    assume (col_wait < wait_t'(LATENCY));
    assume (row_wait < wait_t'(LATENCY));
    assume (!load_done_in || load_pending);
    assume (load_wait < wait_t'(LATENCY));
    assume (bank_wait < wait_t'(LATENCY));

    // corrections, syndrome updates and buffer writes trail the jobs by at most LATENCY cycles
    assume (!col_corr_in || (cols_out != '0) || (quiet_age < wait_t'(LATENCY)));
    assume (!row_corr_in || (rows_out != '0) || (quiet_age < wait_t'(LATENCY)));
    assume (!upd_busy_in || (quiet_age < wait_t'(LATENCY)));
  end

  // Count the steps and cycles of the block in the decoder, from its take to its end
  logic       open;
  logic [7:0] open_cycles;
  logic [4:0] step_cycles;
  logic [3:0] steps;
  logic       step;

  assign step = (u_dec.u_pass.action != ACT_NONE) ||
      ((u_dec.u_pass.state_q == DEC_CTX) && u_dec.ctx_done && !u_dec.u_pass.ctx_start_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_cycles <= '0;
      step_cycles <= '0;
      steps <= '0;
    end else if (dec_take) begin
      open <= 1'b1;
      open_cycles <= 8'd1;
      step_cycles <= 5'd1;
      steps <= '0;
    end else if (dec_end) begin
      open <= 1'b0;
      open_cycles <= '0;
      step_cycles <= '0;
      steps <= '0;
    end else if (open) begin
      open_cycles <= open_cycles + 8'd1;
      step_cycles <= step ? 5'd1 : step_cycles + 5'd1;
      steps <= steps + 4'(step);
    end
  end

  // Each step of the block follows from the decoder state, h and the post-processing rounds
  logic [3:0] expected_steps;

  always_comb begin
    case (u_dec.u_pass.state_q)
      DEC_CTX: expected_steps = 4'd0;
      DEC_LOAD: expected_steps = 4'd1;
      DEC_JUDGE: expected_steps = 4'd4 + 4'(u_dec.u_pass.h_q) + 4'd3 * 4'(u_dec.u_pass.pp_q);
      default: begin
        case (u_dec.u_pass.kind_q)
          PASS_NONE: expected_steps = 4'd2;
          PASS_FORCE, PASS_STALL:
          expected_steps = 4'd5 + 4'(u_dec.u_pass.h_q) + 4'd3 * 4'(u_dec.u_pass.pp_q);
          default: expected_steps = 4'd3 + 4'(u_dec.u_pass.h_q) + 4'd3 * 4'(u_dec.u_pass.pp_q);
        endcase
      end
    endcase
  end

  // Scanner bits and jobs in flight. Every nonzero column, row and erasure lies in bits 0 and
  // 1 of scanner group 0, so the rest of each scanner stays empty.
  logic [8:0] col_left;
  logic [8:0] row_left;
  logic [8:0] list_left;
  logic       col_rest;
  logic       row_rest;
  logic       list_rest;

  always_comb begin
    col_left = 9'(u_dec.u_pass.u_col_ffs.pending_q[0][0]) +
        9'(u_dec.u_pass.u_col_ffs.pending_q[0][1]) +
        9'(u_dec.u_pass.u_col_ffs.word_q[0]) + 9'(u_dec.u_pass.u_col_ffs.word_q[1]) +
        9'(u_dec.u_pass.u_col_ffs.out_valid_q) + cols_out;
    row_left = 9'(u_dec.u_pass.u_row_ffs.pending_q[0][0]) +
        9'(u_dec.u_pass.u_row_ffs.pending_q[0][1]) +
        9'(u_dec.u_pass.u_row_ffs.word_q[0]) + 9'(u_dec.u_pass.u_row_ffs.word_q[1]) +
        9'(u_dec.u_pass.u_row_ffs.out_valid_q) + rows_out;
    list_left = 9'(u_dec.u_ctx.u_list_ffs.pending_q[0][0]) +
        9'(u_dec.u_ctx.u_list_ffs.pending_q[0][1]) +
        9'(u_dec.u_ctx.u_list_ffs.word_q[0]) + 9'(u_dec.u_ctx.u_list_ffs.word_q[1]) +
        9'(u_dec.u_ctx.u_list_ffs.out_valid_q);
    col_rest = (u_dec.u_pass.u_col_ffs.pending_q[0] >> 2) != '0 ||
        (u_dec.u_pass.u_col_ffs.word_q >> 2) != '0;
    row_rest = (u_dec.u_pass.u_row_ffs.pending_q[0] >> 2) != '0 ||
        (u_dec.u_pass.u_row_ffs.word_q >> 2) != '0;
    list_rest = (u_dec.u_ctx.u_list_ffs.pending_q[0] >> 2) != '0 ||
        (u_dec.u_ctx.u_list_ffs.word_q >> 2) != '0 || (u_dec.u_ctx.erase_map_q & ~SMALL_ROWS) != '0;
    for (int g = 1; g < 16; g++) begin
      col_rest = col_rest || (u_dec.u_pass.u_col_ffs.pending_q[g] != '0);
      row_rest = row_rest || (u_dec.u_pass.u_row_ffs.pending_q[g] != '0);
      list_rest = list_rest || (u_dec.u_ctx.u_list_ffs.pending_q[g] != '0);
    end
  end

  // A block ends within BOUND cycles of its take, one step at most every STEP_BOUND cycles
  always_comb begin
    if (cycle != 2'd0 && rst_n) begin
      assert (open_cycles <= 8'(BOUND));
      assert (!open || (step_cycles <= 5'(STEP_BOUND)));
      assert (!open || (open_cycles <= 8'(STEP_BOUND) * 8'(steps) + 8'(step_cycles)));
      assert (!open || (steps == expected_steps));
      assert (!open || (steps < 4'(STEPS)));
      assert ((u_dec.u_pass.pp_q == '0) || (u_dec.u_pass.pp_q < PPW'(u_dec.u_pass.h_q)));
      assert (!open || (u_dec.u_pass.h_q < CAP));
      assert (open == u_dec.u_pass.in_block);
      // A bank number past the last bank reads the last bank's done, which need not follow
      // that bank number's pass. Induction needs the bank number stated in range.
      assert (u_dec.u_pass.ctx_bank_q < bank_t'(NUM_BANKS));

      // invariants the induction needs
      assert (cols_out == 9'(u_dec.u_pass.cols_out_q));
      assert (rows_out == u_dec.u_pass.rows_out_q);
      assert (col_left <= 9'd2);
      assert (row_left <= 9'd2);
      assert (list_left <= 9'd2);
      assert (!col_rest && !row_rest && !list_rest);
      assert ((u_dec.judge_col_nz_q & ~SMALL_COLS) == '0);
      assert (u_dec.u_pass.state_q <= DEC_HAND);
      assert (u_dec.u_pass.settle_q < 2'(SETTLE));
      assert (u_dec.u_pass.kind_q <= PASS_STALL);
      if (open && ((u_dec.u_pass.state_q != DEC_PASS) && (u_dec.u_pass.state_q != DEC_JUDGE) ||
                   (u_dec.u_pass.kind_q == PASS_NONE))) begin
        assert ((u_dec.u_pass.h_q == '0) && (u_dec.u_pass.pp_q == '0));
      end
      if (open && ((u_dec.u_pass.state_q == DEC_CTX) || (u_dec.u_pass.state_q == DEC_LOAD))) begin
        assert (u_dec.u_pass.kind_q == PASS_NONE);
      end
      if (open && (u_dec.u_pass.state_q == DEC_JUDGE)) begin
        assert (u_dec.u_pass.kind_q == PASS_VOTE);
      end
      if (open && (u_dec.u_pass.kind_q >= PASS_VOTE)) begin
        assert (u_dec.u_pass.h_q >= hcount_t'(2));
      end
      assert (!u_dec.u_pass.ctx_start_q || (u_dec.u_pass.state_q == DEC_CTX));
      assert ((3'(u_dec.u_ctx.state_q) == 3'd0) || (u_dec.u_pass.state_q == DEC_CTX));
      if (u_dec.u_pass.state_q == DEC_CTX) begin
        assert ((u_dec.u_pass.ctx_start_q && (3'(u_dec.u_ctx.state_q) == 3'd0)) ||
                (!u_dec.u_pass.ctx_start_q &&
                 ((3'(u_dec.u_ctx.state_q) != 3'd0) || u_dec.u_ctx.done_q)));
        assert (!u_dec.u_ctx.done_q || (3'(u_dec.u_ctx.state_q) == 3'd0));
      end
      assert (!u_dec.u_pass.load_start_q || (u_dec.u_pass.state_q == DEC_LOAD));
      if (u_dec.u_pass.state_q == DEC_LOAD) begin
        assert (u_dec.u_pass.load_start_q || load_pending || u_dec.u_pass.load_seen_q);
      end
      if (u_dec.u_pass.state_q == DEC_JUDGE) begin
        assert (u_dec.u_post.judge_q || u_dec.u_post.sum_q);
      end
      assert (!(u_dec.u_post.judge_q || u_dec.u_post.sum_q) ||
              (u_dec.u_pass.state_q == DEC_JUDGE));
      if ((u_dec.u_pass.cols_out_q != '0) || (u_dec.u_pass.rows_out_q != '0) ||
          u_dec.u_pass.col_busy || u_dec.u_pass.row_busy) begin
        assert (u_dec.u_pass.state_q == DEC_PASS);
      end
    end
  end

  // reach a long step, the vote pass and a block end
  always_comb begin
    if (cycle != 2'd0 && rst_n) begin
      cover (open && (step_cycles == 5'(STEP_BOUND - 2)));
      cover (u_dec.vote_clear);
      cover (dec_end);
    end
  end

endmodule
