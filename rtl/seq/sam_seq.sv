// Iteration sequencer

module sam_seq
  import sam_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          sam_slot_if.sequencer  slot,
          sam_synpass_if.control pass,
          sam_blkctx_if.source   ctx,
          sam_colreq_if.source   colreq,
          sam_verdict_if.sink    verdict,
          sam_corr_if.monitor    col_corr,
          sam_corr_if.monitor    row_corr,
          sam_rowjob_if.source   rowjob,
          sam_rowres_if.sink     rowres,
          sam_desc_if.source     desc,
          sam_bufstat_if.sink    bufstat,
          sam_cfg_if.sink        cfg,
          sam_stat_if.sequencer  stat
);

  // slots to decoder
  logic                         bank_done         [NUM_BANKS];
  logic                         dec_avail;
  slot_t                        dec_slot;
  bank_t                        dec_bank;
  logic                         dec_take;
  logic                         dec_end;
  logic                         dec_finish;
  logic                         dec_redo;
  logic                         finishing;
  logic                         preempt_req;
  row_map_t                     slot_missing;
  track_map_t                   slot_mask;
  logic                         slot_erase_off;
  blk_t                         slot_block;
  row_map_t                     slot_exact;
  logic                         slot_redecoded;
  logic                         slot_combined;
  logic         [          6:0] slot_replaced;

  // staging windows and holds
  logic                         window            [NUM_SLOTS];
  logic                         eligible          [NUM_SLOTS];
  logic                         held              [NUM_SLOTS];
  logic                         filling           [NUM_SLOTS];
  logic                         redo_done;
  slot_t                        redo_slot;
  logic                         fin_failed;
  logic                         fin_early;

  // drain head
  logic                         head_valid;
  logic                         head_drop;
  slot_t                        head_slot;
  blk_t                         head_block;
  blk_t                         head_count;
  logic                         head_ended;
  logic                         hand;

  // retained read and combine
  logic                         keep_valid;
  slot_t                        keep_slot;
  logic                         keep_owned;
  logic                         keep_start;
  logic         [NUM_SLOTS-1:0] await_decision;
  logic                         discard;
  logic                         map_done;
  slot_t                        map_slot;
  row_map_t                     keep_arrived;
  row_map_t                     keep_exact;
  row_map_t                     keep_zero;
  track_map_t                   keep_mask;
  logic                         keep_decoded;
  logic                         plain_free;
  logic                         combine_done;
  row_map_t                     out_missing;
  logic                         out_redo;
  row_map_t                     map_take;
  row_map_t                     map_missing;
  track_map_t                   map_mask;
  logic                         map_erase_off;
  logic                         retain_take;
  taken_count_t                 taken_count;
  logic                         retain_armed;
  blk_t                         retain_block;
  logic                         retain_released;
  logic                         out_await;
  desc_t                        hand_desc;

  // erased rows
  logic                         ctx_start;
  logic                         ctx_done;
  logic                         ctx_active;
  slot_t                        ctx_slot;
  bank_t                        ctx_bank;
  row_map_t                     erase_map;
  eps_t                         eps;
  erase_list_t                  erase_row;
  logic                         four_track;
  logic                         undecoded;
  eps_t                         missing_count;

  // byte flags
  logic                         flags_en;
  flag_limit_t                  flag_limit;
  drop_count_t                  drop_count;
  flag_count_t                  flagged_count;

  // post-processing
  logic                         vote_clear;
  logic                         vote_valid;
  col_t                         vote_col;
  logic                         vote_busy;
  logic                         judge;
  logic                         judge_done;
  col_map_t                     judged;
  logic                         any_judged;
  logic         [          1:0] stall_num;
  col_t                         stall_col0;
  col_t                         stall_col1;

  // block result
  hcount_t                      h;
  logic         [      PPW-1:0] pp_rounds;
  logic                         flag_cap;
  logic                         flag_preempt;
  logic                         flag_deadline;
  logic                         flag_undecoded;
  col_map_t                     anchor;
  logic                         end_preempt;
  logic                         end_deadline;
  col_map_t                     bank_col_nz;
  logic                         bank_expired      [NUM_BANKS];
  logic                         deadline_hit;

  // finished descriptors
  logic                         write_done;
  logic                         out_valid;
  logic                         out_drop;
  slot_t                        out_slot;
  desc_t                        out_desc;
  desc_t                        block_desc;
  desc_t                        drop_desc;
  logic                         desc_fire;

  // status
  logic                         rec_valid_q;
  logic         [        127:0] rec_q;
  logic         [          1:0] row_corr_num_q;
  logic         [          5:0] col_corr_num_q;
  logic                         drop_block_q;
  logic                         preempt_q;
  logic                         deadline_q;
  logic                         erase_off_q;
  logic                         redecoded_q;
  drop_count_t                  rec_drop_cols_q;
  logic                         retained_q;
  logic                         combined_q;
  logic                         combined_clean_q;
  logic                         retain_released_q;

  sam_seq_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .free_ok(slot.free_ok),
      .free_slot(slot.free_slot),
      .alloc(slot.alloc),
      .drop(slot.drop),
      .drop_block(slot.drop_block),
      .flush(cfg.flush),
      .close_valid(slot.close_valid),
      .close_slot(slot.close_slot),
      .close_block(slot.close_block),
      .close_arrived(slot.close_arrived),
      .close_exact(slot.close_exact),
      .close_mask(slot.close_mask),
      .close_erase_off(slot.close_erase_off),
      .window(window),
      .eligible(eligible),
      .held(held),
      .filling(filling),
      .redo_done(redo_done),
      .redo_slot(redo_slot),
      .start_valid(pass.start_valid),
      .start_slot(pass.start_slot),
      .start_bank(pass.start_bank),
      .start_missing(pass.start_missing),
      .start_redo(pass.start_redo),
      .start_exact(pass.start_exact),
      .start_ready(pass.start_ready),
      .pass_done(pass.done),
      .pass_done_bank(pass.done_bank),
      .pass_done_redo(pass.done_redo),
      .pass_done_replaced(pass.done_replaced),
      .pass_done_taken(pass.done_taken),
      .bank_done(bank_done),
      .start_combine(pass.start_combine),
      .keep_valid(keep_valid),
      .keep_slot(keep_slot),
      .keep_owned(keep_owned),
      .keep_start(keep_start),
      .keep_exact(keep_exact),
      .await_decision(await_decision),
      .slot_idle(bufstat.slot_idle),
      .map_done(map_done),
      .map_slot(map_slot),
      .map_missing(map_missing),
      .map_mask(map_mask),
      .map_erase_off(map_erase_off),
      .plain_free(plain_free),
      .combine_done(combine_done),
      .sel_slot(out_slot),
      .sel_missing(out_missing),
      .sel_redo(out_redo),
      .dec_avail(dec_avail),
      .dec_slot(dec_slot),
      .dec_bank(dec_bank),
      .dec_redo(dec_redo),
      .dec_take(dec_take),
      .dec_end(dec_end),
      .dec_finish(dec_finish),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_slot(ctx_slot),
      .ctx_bank(ctx_bank),
      .ctx_missing(slot_missing),
      .ctx_mask(slot_mask),
      .ctx_erase_off(slot_erase_off),
      .ctx_block(slot_block),
      .ctx_exact(slot_exact),
      .ctx_redecoded(slot_redecoded),
      .ctx_combined(slot_combined),
      .preempt_req(preempt_req),
      .head_valid(head_valid),
      .head_drop(head_drop),
      .head_slot(head_slot),
      .head_block(head_block),
      .head_count(head_count),
      .head_ended(head_ended),
      .hand(hand),
      .free_valid(desc.free_valid),
      .free_slot_ret(desc.free_slot),
      .free_slots(stat.free_slots),
      .idle(stat.idle)
  );

  sam_seq_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_cycles(cfg.hold_cycles),
      .flush(cfg.flush),
      .mode_pending(cfg.mode_pending),
      .newest_valid(slot.newest_valid),
      .newest_block(slot.newest_block),
      .close_valid(slot.close_valid),
      .close_slot(slot.close_slot),
      .close_block(slot.close_block),
      .stage_open(slot.stage_open),
      .stage_block(slot.stage_block),
      .release_valid(slot.release_valid),
      .release_slot(slot.release_slot),
      .held(held),
      .filling(filling),
      .free_count(stat.free_slots),
      .window(window),
      .eligible(eligible),
      .dec_finish(dec_finish),
      .ctx_slot(ctx_slot),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_redecoded(slot_redecoded),
      .redo_done(redo_done),
      .redo_slot(redo_slot),
      .redo_replaced(pass.done_replaced),
      .ctx_replaced(slot_replaced)
  );

  sam_seq_retain u_retain (
      .clk(clk),
      .rst_n(rst_n),
      .retain_enable(cfg.retain_enable),
      .retain_arm(cfg.retain_arm),
      .retain_release(cfg.retain_release),
      .flush(cfg.flush),
      .mode_pending(cfg.mode_pending),
      .alloc(slot.alloc),
      .alloc_block(slot.alloc_block),
      .drop(slot.drop),
      .drop_block(slot.drop_block),
      .open_jump(slot.open_jump),
      .free_slot(slot.free_slot),
      .out_valid(out_valid),
      .out_drop(out_drop),
      .out_slot(out_slot),
      .out_desc(out_desc),
      .hand(hand),
      .out_missing(out_missing),
      .out_redo(out_redo),
      .dec_finish(dec_finish),
      .ctx_slot(ctx_slot),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_redecoded(slot_redecoded),
      .plain_free(plain_free),
      .combine_done(combine_done),
      .done_taken(pass.done_taken),
      .keep_valid(keep_valid),
      .keep_slot(keep_slot),
      .keep_owned(keep_owned),
      .keep_start(keep_start),
      .await_decision(await_decision),
      .discard(discard),
      .map_done(map_done),
      .map_slot(map_slot),
      .keep_arrived(keep_arrived),
      .keep_exact(keep_exact),
      .keep_zero(keep_zero),
      .keep_mask(keep_mask),
      .keep_decoded(keep_decoded),
      .retain_take(retain_take),
      .taken_count(taken_count),
      .armed(retain_armed),
      .keep_block(retain_block),
      .released(retain_released)
  );

  // The re-read's descriptor sits loaded in the store while the combine is decided, and gives
  // the map its row failing bits and h.
  sam_seq_srcmap u_srcmap (
      .clk(clk),
      .rst_n(rst_n),
      .start(keep_start),
      .arrived1(keep_arrived),
      .exact1(keep_exact),
      .zero1(keep_zero),
      .mask1(keep_mask),
      .decoded1(keep_decoded),
      .missing2(out_missing),
      .exact2(out_desc[DB_ROW_EXACT_LSB+:NUM_ROWS]),
      .fail2(out_desc[DB_ROW_FAIL_LSB+:NUM_ROWS]),
      .mask2(out_desc[DB_MASK_LSB+:NUM_TRACKS]),
      .h2(out_desc[DB_H_LSB+:HW]),
      .take(map_take),
      .missing(map_missing),
      .mask(map_mask),
      .erase_off(map_erase_off)
  );

  assign pass.start_src_slot = keep_slot;
  assign pass.start_take = map_take;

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

  sam_seq_flags u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .start(ctx_start),
      .limit(cfg.flag_limit),
      .erase_off(slot_erase_off),
      .verdict_valid(verdict.valid),
      .verdict_dropped(verdict.dropped),
      .verdict_col(verdict.col),
      .pass_done(pass.done),
      .pass_done_bank(pass.done_bank),
      .pass_done_flagged(pass.done_flagged),
      .ctx_bank(ctx_bank),
      .flags_en(flags_en),
      .flag_limit(flag_limit),
      .drop_count(drop_count),
      .flagged_count(flagged_count)
  );

  // Select the bank by compare, so that no bank number reads past the last bank.
  always_comb begin
    bank_col_nz = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (ctx_bank == bank_t'(b)) bank_col_nz = pass.col_nz[b];
    end
  end

  // select the bank's update path by compare
  logic bank_upd_busy;
  always_comb begin
    bank_upd_busy = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (ctx_bank == bank_t'(b)) bank_upd_busy = pass.upd_busy[b];
    end
  end

  sam_seq_deadline u_deadline (
      .clk(clk),
      .rst_n(rst_n),
      .deadline(cfg.deadline),
      .start_fire(pass.start_valid && pass.start_ready),
      .start_bank(pass.start_bank),
      .pass_done(pass.done),
      .pass_done_bank(pass.done_bank),
      .expired(bank_expired)
  );

  // select the bank's deadline by compare
  always_comb begin
    deadline_hit = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (ctx_bank == bank_t'(b)) deadline_hit = bank_expired[b];
    end
  end

  sam_seq_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .dec_avail(dec_avail),
      .dec_slot(dec_slot),
      .dec_bank(dec_bank),
      .bank_done(bank_done),
      .dec_take(dec_take),
      .dec_end(dec_end),
      .dec_finish(dec_finish),
      .finishing(finishing),
      .desc_free(write_done),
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
      .upd_busy(bank_upd_busy),
      .cap(cfg.cap),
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
      .vote_thr(cfg.vote_thr),
      .judge(judge),
      .col_nz(bank_col_nz),
      .judge_done(judge_done),
      .judged(judged),
      .any_judged(any_judged),
      .stall_num(stall_num),
      .stall_col0(stall_col0),
      .stall_col1(stall_col1)
  );

  // block context
  assign ctx.active[0] = ctx_active;
  assign ctx.slot[0] = ctx_slot;
  assign ctx.bank[0] = ctx_bank;
  assign ctx.eps[0] = eps;
  assign ctx.erase_row[0] = erase_row;
  assign ctx.erase_map[0] = erase_map;
  assign ctx.missing_map[0] = slot_missing;
  assign ctx.four_track[0] = four_track;
  assign ctx.flags_en[0] = flags_en;
  assign ctx.flag_limit[0] = flag_limit;
  assign ctx.active[1] = 1'b0;
  assign ctx.slot[1] = '0;
  assign ctx.bank[1] = '0;
  assign ctx.eps[1] = '0;
  assign ctx.erase_row[1] = '{default: '0};
  assign ctx.erase_map[1] = '0;
  assign ctx.missing_map[1] = '0;
  assign ctx.four_track[1] = 1'b0;
  assign ctx.flags_en[1] = 1'b0;
  assign ctx.flag_limit[1] = '0;
  assign ctx.prio = '0;

  // descriptor of the finished block
  always_comb begin
    logic clean;
    clean = !flag_undecoded && (rowres.row_nz[0] == '0) && (bank_col_nz == '0);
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
    block_desc[DB_H_LSB+:HW] = h;
    block_desc[DB_PP_LSB+:PPW] = pp_rounds;
    block_desc[DB_FLAGGED_LSB+:FLAG_COUNT_W] = flagged_count;
    block_desc[DB_MASK_LSB+:NUM_TRACKS] = slot_mask;
    block_desc[DB_EPS_LSB+:EPS_W] = eps;
    block_desc[DB_MISSING_LSB+:EPS_W] = missing_count;
    block_desc[DB_REPLACED_LSB+:7] = slot_replaced;
    block_desc[DB_ROW_FAIL_LSB+:NUM_ROWS] = rowres.row_nz[0];
    block_desc[DB_COL_FAIL_LSB+:NUM_COLS] = bank_col_nz;
    block_desc[DB_DROP_COLS_LSB+:DROP_COUNT_W] = drop_count;
    block_desc[DB_COL_ANCHOR_LSB+:NUM_COLS] = anchor;
    block_desc[DB_TAKEN_LSB+:TAKEN_W] = slot_combined ? taken_count : '0;
    block_desc[DB_ROW_EXACT_LSB+:NUM_ROWS] = slot_exact;
  end

  // drop record
  always_comb begin
    drop_desc = '0;
    drop_desc[DB_BLOCK_LSB+:16] = head_block;
    drop_desc[DB_REREAD] = 1'b1;
    drop_desc[DB_DROPPED] = 1'b1;
    drop_desc[DB_COUNT_LSB+:16] = head_count;
  end

  assign fin_failed = block_desc[DB_FAILED];
  assign fin_early  = flag_preempt || flag_deadline;

  sam_seq_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .write_active(finishing),
      .write_slot(ctx_slot),
      .write_desc(block_desc),
      .write_done(write_done),
      .load_request(head_valid && (head_drop || head_ended)),
      .load_drop(head_drop),
      .load_slot(head_slot),
      .drop_desc(drop_desc),
      .taken(desc_fire),
      .discard(discard),
      .out_valid(out_valid),
      .out_drop(out_drop),
      .out_slot(out_slot),
      .out_desc(out_desc)
  );

  // Hand entries to the drain in block order, from registers so that the ready of the drain
  // meets no wide select. A re-read waits for its combine decision.
  always_comb begin
    out_await = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!out_drop && (out_slot == slot_t'(s))) begin
        out_await = await_decision[s];
      end
    end
    hand_desc = out_desc;
    hand_desc[DB_RETAINED] = retain_take;
  end

  assign desc.valid = out_valid && !out_await;
  assign desc.is_drop = out_drop;
  assign desc.slot = out_slot;
  assign desc.desc = hand_desc;
  assign desc_fire = desc.valid && desc.ready;
  assign hand = desc_fire;

  // events for the registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_q <= '0;
      row_corr_num_q <= '0;
      col_corr_num_q <= '0;
      drop_block_q <= 1'b0;
      preempt_q <= 1'b0;
      deadline_q <= 1'b0;
      erase_off_q <= 1'b0;
      redecoded_q <= 1'b0;
      rec_drop_cols_q <= '0;
      retained_q <= 1'b0;
      combined_q <= 1'b0;
      combined_clean_q <= 1'b0;
      retain_released_q <= 1'b0;
    end else begin
      // The record follows the head every cycle and counts only with its valid, which keeps
      // the hand-off handshake off 128 enables.
      rec_valid_q <= desc_fire;
      rec_q <= hand_desc[127:0];
      rec_drop_cols_q <= out_desc[DB_DROP_COLS_LSB+:DROP_COUNT_W];
      row_corr_num_q <= 2'(row_corr.valid && row_corr.ready);
      col_corr_num_q <= (verdict.valid && verdict.ok) ? verdict.num_corr : '0;
      drop_block_q <= slot.drop;
      preempt_q <= end_preempt;
      deadline_q <= end_deadline;
      erase_off_q <= slot.close_valid && slot.close_erase_off;
      redecoded_q <= dec_take && dec_redo;
      retained_q <= desc_fire && retain_take;
      combined_q <= desc_fire && !out_drop && out_desc[DB_COMBINED];
      combined_clean_q <= desc_fire && !out_drop && out_desc[DB_COMBINED] && out_desc[DB_CLEAN];
      retain_released_q <= retain_released;
    end
  end

  assign stat.rec_valid = rec_valid_q;
  assign stat.rec = rec_q;
  assign stat.rec_drop_cols = rec_drop_cols_q;
  assign stat.row_corr_num = row_corr_num_q;
  assign stat.col_corr_num = col_corr_num_q;
  assign stat.drop_block = drop_block_q;
  assign stat.preempt = preempt_q;
  assign stat.deadline = deadline_q;
  assign stat.erase_off = erase_off_q;
  assign stat.redecoded = redecoded_q;
  assign stat.retain_valid = keep_valid;
  assign stat.retain_armed = retain_armed;
  assign stat.retain_combining = keep_owned;
  assign stat.retain_block = retain_block;
  assign stat.retained = retained_q;
  assign stat.combined = combined_q;
  assign stat.combined_clean = combined_clean_q;
  assign stat.retain_released = retain_released_q;
  assign stat.ctx_busy = {1'b0, ctx_active};
  assign stat.overlap = 1'b0;

  // inputs the sequencer does not use
  logic unused;
  assign unused = ^{cfg.mode_write, cfg.wr_block, cfg.wr_block_we,
                    cfg.retry_limit, cfg.vfy_timeout, cfg.dtd_window, cfg.dtd_dead_thr,
                    cfg.dtd_live_thr, cfg.dtd_restart, cfg.two_contexts, verdict.ctx, rowres.ctx,
                    col_corr.ctx, row_corr.ctx, rowres.row_nz[1], col_corr.slot, col_corr.col,
                    col_corr.value, row_corr.slot, row_corr.row, row_corr.value, rowres.row,
                    rowres.failing};

endmodule
