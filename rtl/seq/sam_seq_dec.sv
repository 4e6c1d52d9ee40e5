// Decode context

module sam_seq_dec
  import sam_pkg::*;
#(
    parameter ctx_t CTX = '0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // block binding
    input  logic                        take,
    input  slot_t                       take_slot,
    input  bank_t                       take_bank,
    input  logic                        take_redo,
    input  logic                        bank_done     [NUM_BANKS],
    input  logic                        preempt_req,
    input  logic                        desc_free,
    output logic                        busy,
    output logic                        first_decode,
    output logic                        dec_end,
    output logic                        dec_finish,
    output logic                        finishing,
    output logic                        end_preempt,
    output logic                        end_deadline,
    // slot record of the bound block
    input  row_map_t                    slot_missing,
    input  track_map_t                  slot_mask,
    input  logic                        slot_erase_off,
    input  blk_t                        slot_block,
    input  row_map_t                    slot_exact,
    input  logic                        slot_redecoded,
    input  logic                        slot_combined,
    input  logic                        slot_accum,
    input  logic          [        6:0] slot_replaced,
    input  taken_count_t                taken_count,
    // registers
    input  hcount_t                     cap,
    input  flag_limit_t                 cfg_flag_limit,
    input  logic          [        8:0] vote_thr,
    // syndrome banks
    input  logic                        pass_done,
    input  bank_t                       pass_done_bank,
    input  flag_count_t                 pass_done_flagged,
    input  col_map_t                    col_nz        [NUM_BANKS],
    input  logic                        upd_busy      [NUM_BANKS],
    input  logic                        bank_expired  [NUM_BANKS],
    // engines
           sam_colreq_if.source         colreq,
           sam_verdict_if.sink          verdict,
           sam_corr_if.monitor          col_corr,
           sam_corr_if.monitor          row_corr,
           sam_rowjob_if.source         rowjob,
           sam_rowres_if.sink           rowres,
    // block context
    output logic                        ctx_active,
    output slot_t                       ctx_slot,
    output bank_t                       ctx_bank,
    output eps_t                        eps,
    output erase_list_t                 erase_row,
    output row_map_t                    erase_map,
    output logic                        four_track,
    output logic                        flags_en,
    output flag_limit_t                 flag_limit,
    output hcount_t                     h,
    // decode end
    output desc_t                       block_desc,
    output logic                        fin_failed,
    output logic                        fin_early
);

  logic                 busy_q;
  logic                 redo_q;
  logic                 bank_hot_q    [NUM_BANKS];
  col_map_t             judge_col_nz_q;

  logic                 ctx_start;
  logic                 ctx_done;
  logic                 undecoded;
  eps_t                 missing_count;
  drop_count_t          drop_count;
  flag_count_t          flagged_count;

  logic                 vote_clear;
  logic                 vote_valid;
  col_t                 vote_col;
  logic                 vote_busy;
  logic                 judge;
  logic                 judge_done;
  col_map_t             judged;
  logic                 any_judged;
  logic       [    1:0] stall_num;
  col_t                 stall_col0;
  col_t                 stall_col1;

  logic       [PPW-1:0] pp_rounds;
  logic                 flag_cap;
  logic                 flag_preempt;
  logic                 flag_deadline;
  logic                 flag_undecoded;
  col_map_t             anchor;
  col_map_t             bank_col_nz;
  logic                 bank_upd_busy;
  logic                 bank_upd_busy_q;
  logic                 deadline_hit;
  logic                 dec_take;

  // Track the binding here rather than from the pass state, so that entry sees a register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      redo_q <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_hot_q[b] <= 1'b0;
      end
      judge_col_nz_q <= '0;
      bank_upd_busy_q <= 1'b0;
    end else begin
      if (dec_take) begin
        busy_q <= 1'b1;
        redo_q <= take_redo;
        for (int b = 0; b < NUM_BANKS; b++) begin
          bank_hot_q[b] <= (take_bank == bank_t'(b));
        end
      end else if (dec_finish) begin
        busy_q <= 1'b0;
      end

      // The judge reads the column map a cycle late. It judges only at a pass boundary, after
      // the map has held still through the settle cycles, and the register cuts the bank
      // select from the slice counts of the judge.
      if (busy_q) begin
        judge_col_nz_q <= bank_col_nz;
      end

      // The pass boundary sees the update status a cycle late, which the settle cycles cover
      // because no update starts once the context's own jobs and corrections are quiet. The
      // register keeps the bank select off the boundary's enables.
      bank_upd_busy_q <= bank_upd_busy;
    end
  end

  assign busy = busy_q;
  assign first_decode = busy_q && !redo_q && (h < hcount_t'(2));

  sam_seq_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .start(ctx_start),
      .missing(slot_missing),
      .mask(slot_mask),
      .erase_off(slot_erase_off),
      .done(ctx_done),
      .erase_map(erase_map),
      .eps(eps),
      .erase_row(erase_row),
      .four_track(four_track),
      .undecoded(undecoded),
      .missing_count(missing_count)
  );

  // Dropped verdicts of the other context must not reach the column map.
  sam_seq_flags u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .start(ctx_start),
      .limit(cfg_flag_limit),
      .erase_off(slot_erase_off),
      .verdict_valid(verdict.valid && (verdict.ctx == CTX)),
      .verdict_dropped(verdict.dropped),
      .verdict_col(verdict.col),
      .pass_done(pass_done),
      .pass_done_bank(pass_done_bank),
      .pass_done_flagged(pass_done_flagged),
      .ctx_bank(ctx_bank),
      .flags_en(flags_en),
      .flag_limit(flag_limit),
      .drop_count(drop_count),
      .flagged_count(flagged_count)
  );

  // Select the bank values with a one-hot copy of the bank, decoded at the take. This keeps the
  // compare off the pass boundary, whose path into the vote counters is the longest here.
  always_comb begin
    bank_col_nz = '0;
    bank_upd_busy = 1'b0;
    deadline_hit = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_hot_q[b]) begin
        bank_col_nz = col_nz[b];
        bank_upd_busy = upd_busy[b];
        deadline_hit = bank_expired[b];
      end
    end
  end

  sam_seq_pass #(
      .CTX(CTX)
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .dec_avail(take),
      .dec_slot(take_slot),
      .dec_bank(take_bank),
      .bank_done(bank_done),
      .dec_take(dec_take),
      .dec_end(dec_end),
      .dec_finish(dec_finish),
      .finishing(finishing),
      .desc_free(desc_free),
      .preempt_req(preempt_req),
      .ctx_start(ctx_start),
      .ctx_done(ctx_done),
      .four_track(four_track),
      .undecoded(undecoded),
      .erase_map(erase_map),
      .ctx_active(ctx_active),
      .ctx_slot(ctx_slot),
      .ctx_bank(ctx_bank),
      .colreq(colreq),
      .verdict(verdict),
      .col_corr(col_corr),
      .row_corr(row_corr),
      .rowjob(rowjob),
      .rowres(rowres),
      .col_nz(bank_col_nz),
      .upd_busy(bank_upd_busy_q),
      .cap(cap),
      .deadline_hit(deadline_hit),
      .vote_clear(vote_clear),
      .vote_valid(vote_valid),
      .vote_col(vote_col),
      .vote_busy(vote_busy),
      .judge(judge),
      .judge_done(judge_done),
      .judged(judged),
      .any_judged(any_judged),
      .stall_num(stall_num),
      .stall_col0(stall_col0),
      .stall_col1(stall_col1),
      .h(h),
      .pp_rounds(pp_rounds),
      .flag_cap(flag_cap),
      .flag_preempt(flag_preempt),
      .flag_deadline(flag_deadline),
      .flag_undecoded(flag_undecoded),
      .anchor(anchor),
      .end_preempt(end_preempt),
      .end_deadline(end_deadline)
  );

  sam_seq_post u_post (
      .clk(clk),
      .rst_n(rst_n),
      .vote_clear(vote_clear),
      .vote_valid(vote_valid),
      .vote_col(vote_col),
      .vote_busy(vote_busy),
      .vote_thr(vote_thr),
      .judge(judge),
      .col_nz(judge_col_nz_q),
      .judge_done(judge_done),
      .judged(judged),
      .any_judged(any_judged),
      .stall_num(stall_num),
      .stall_col0(stall_col0),
      .stall_col1(stall_col1)
  );

  // build the block descriptor
  always_comb begin
    logic clean;
    clean = !flag_undecoded && (rowres.row_nz[CTX] == '0) && (bank_col_nz == '0);
    block_desc = '0;
    block_desc[DB_BLOCK_LSB+:16] = slot_block;
    block_desc[DB_CLEAN] = clean;
    block_desc[DB_FAILED] = !clean;
    block_desc[DB_CAP] = flag_cap;
    block_desc[DB_PREEMPT] = flag_preempt;
    block_desc[DB_DEADLINE] = flag_deadline;
    block_desc[DB_REREAD] = flag_preempt || flag_deadline || flag_undecoded;
    block_desc[DB_ERASE_OFF] = slot_erase_off;
    block_desc[DB_UNDECODED] = flag_undecoded;
    block_desc[DB_REDECODED] = slot_redecoded;
    block_desc[DB_COMBINED] = slot_combined;
    block_desc[DB_ACCUMULATED] = slot_accum;
    block_desc[DB_H_LSB+:HW] = h;
    block_desc[DB_PP_LSB+:PPW] = pp_rounds;
    block_desc[DB_FLAGGED_LSB+:FLAG_COUNT_W] = flagged_count;
    block_desc[DB_MASK_LSB+:NUM_TRACKS] = slot_mask;
    block_desc[DB_EPS_LSB+:EPS_W] = eps;
    block_desc[DB_MISSING_LSB+:EPS_W] = missing_count;
    block_desc[DB_REPLACED_LSB+:7] = slot_replaced;
    block_desc[DB_ROW_FAIL_LSB+:NUM_ROWS] = rowres.row_nz[CTX];
    block_desc[DB_COL_FAIL_LSB+:NUM_COLS] = bank_col_nz;
    block_desc[DB_DROP_COLS_LSB+:DROP_COUNT_W] = drop_count;
    block_desc[DB_COL_ANCHOR_LSB+:NUM_COLS] = anchor;
    block_desc[DB_TAKEN_LSB+:TAKEN_W] = slot_combined ? taken_count : '0;
    block_desc[DB_ROW_EXACT_LSB+:NUM_ROWS] = slot_exact;
  end

  assign fin_failed = block_desc[DB_FAILED];
  assign fin_early  = flag_preempt || flag_deadline;

endmodule
