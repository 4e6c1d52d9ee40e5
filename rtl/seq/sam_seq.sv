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

  // close record, a cycle after ingest
  logic                         close_valid;
  slot_t                        close_slot;
  blk_t                         close_block;
  row_map_t                     close_arrived;
  row_map_t                     close_exact;
  track_map_t                   close_mask;
  logic                         close_erase_off;

  // slots to decoder
  logic                         bank_done         [NUM_BANKS];
  logic                         dec_avail;
  slot_t                        dec_slot;
  bank_t                        dec_bank;
  logic                         dec_take;
  ctx_t                         dec_take_ctx;
  logic                         dec_redo;
  logic                         dec_room;
  slot_t                        pass_head;
  logic                         pass_hold;
  logic                         pass_accum;
  logic                         take_older        [NUM_CTX];
  logic                         preempt_req       [NUM_CTX];

  // decode contexts
  logic                         ctx_take          [NUM_CTX];
  logic                         ctx_busy          [NUM_CTX];
  logic                         first_decode      [NUM_CTX];
  hcount_t                      ctx_h             [NUM_CTX];
  logic                         dec_end           [NUM_CTX];
  logic                         ctx_finish        [NUM_CTX];
  logic                         finishing         [NUM_CTX];
  logic                         desc_free         [NUM_CTX];
  logic                         end_preempt       [NUM_CTX];
  logic                         end_deadline      [NUM_CTX];
  slot_t                        ctx_slot          [NUM_CTX];
  bank_t                        ctx_bank          [NUM_CTX];
  row_map_t                     slot_missing      [NUM_CTX];
  track_map_t                   slot_mask         [NUM_CTX];
  logic                         slot_erase_off    [NUM_CTX];
  blk_t                         slot_block        [NUM_CTX];
  row_map_t                     slot_exact        [NUM_CTX];
  logic                         slot_redecoded    [NUM_CTX];
  logic                         slot_combined     [NUM_CTX];
  logic                         slot_accum        [NUM_CTX];
  logic         [          6:0] slot_replaced     [NUM_CTX];
  desc_t                        block_desc        [NUM_CTX];
  logic                         ctx_failed        [NUM_CTX];
  logic                         ctx_early         [NUM_CTX];
  logic                         bank_expired      [NUM_BANKS];

  // engine requests of each context
  logic                         col_valid         [NUM_CTX];
  col_t                         col_col           [NUM_CTX];
  slot_t                        col_slot          [NUM_CTX];
  logic                         col_ready         [NUM_CTX];
  logic                         row_valid         [NUM_CTX];
  row_t                         row_row           [NUM_CTX];
  slot_t                        row_slot          [NUM_CTX];
  row_mode_e                    row_mode          [NUM_CTX];
  col_map_t                     row_anchor        [NUM_CTX];
  col_map_t                     row_judged        [NUM_CTX];
  logic         [          1:0] row_stall_num     [NUM_CTX];
  col_t                         row_stall_col0    [NUM_CTX];
  col_t                         row_stall_col1    [NUM_CTX];
  logic                         row_ready         [NUM_CTX];
  logic                         load_request      [NUM_CTX];
  logic                         load_done         [NUM_CTX];

  // decode end being written
  logic                         write_active;
  ctx_t                         write_ctx;
  logic                         dec_finish;
  slot_t                        fin_slot;
  bank_t                        fin_bank;
  logic                         fin_failed;
  logic                         fin_early;
  logic                         fin_redecoded;
  desc_t                        write_desc;

  // staging windows and holds
  logic                         window            [NUM_SLOTS];
  logic                         eligible          [NUM_SLOTS];
  logic                         held              [NUM_SLOTS];
  logic                         filling           [NUM_SLOTS];
  logic                         redo_done;
  slot_t                        redo_slot;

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

  // finished descriptors
  logic                         write_done;
  logic                         out_valid;
  logic                         out_drop;
  slot_t                        out_slot;
  desc_t                        out_desc;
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
  logic                         preempt_owed_q;
  logic                         deadline_owed_q;
  logic                         erase_off_q;
  logic                         redecoded_q;
  drop_count_t                  rec_drop_cols_q;
  logic                         retained_q;
  logic                         combined_q;
  logic                         combined_clean_q;
  logic                         retain_released_q;
  logic                         overlap_q;
  logic                         slots_idle;

  sam_seq_close u_close (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(slot.close_valid),
      .in_slot(slot.close_slot),
      .in_block(slot.close_block),
      .in_arrived(slot.close_arrived),
      .in_exact(slot.close_exact),
      .in_mask(slot.close_mask),
      .in_erase_off(slot.close_erase_off),
      .close_valid(close_valid),
      .close_slot(close_slot),
      .close_block(close_block),
      .close_arrived(close_arrived),
      .close_exact(close_exact),
      .close_mask(close_mask),
      .close_erase_off(close_erase_off)
  );

  sam_seq_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .free_ok(slot.free_ok),
      .free_slot(slot.free_slot),
      .alloc(slot.alloc),
      .drop(slot.drop),
      .drop_block(slot.drop_block),
      .flush(cfg.flush),
      .close_valid(close_valid),
      .close_slot(close_slot),
      .close_block(close_block),
      .close_arrived(close_arrived),
      .close_exact(close_exact),
      .close_mask(close_mask),
      .close_erase_off(close_erase_off),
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
      .start_accum(pass.start_accum),
      .pass_head(pass_head),
      .pass_hold(pass_hold),
      .pass_accum(pass_accum),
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
      .take_older(take_older),
      .dec_end(dec_end),
      .dec_finish(dec_finish),
      .fin_slot(fin_slot),
      .fin_bank(fin_bank),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_busy(ctx_busy),
      .ctx_slot(ctx_slot),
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
      .idle(slots_idle)
  );

  // first passes held behind accumulation, and the ACCUMULATED records
  sam_seq_accum u_accum (
      .clk(clk),
      .rst_n(rst_n),
      .accum_pending(pass.accum_pending),
      .accum_ready(pass.accum_ready),
      .pass_head(pass_head),
      .pass_hold(pass_hold),
      .pass_accum(pass_accum),
      .alloc(slot.alloc),
      .alloc_slot(slot.free_slot),
      .start_fire(pass.start_valid && pass.start_ready),
      .start_slot(pass.start_slot),
      .start_redo(pass.start_redo),
      .start_accum(pass.start_accum),
      .ctx_slot(ctx_slot),
      .ctx_accum(slot_accum)
  );

  sam_seq_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_cycles(cfg.hold_cycles),
      .flush(cfg.flush),
      .mode_pending(cfg.mode_pending),
      .newest_valid(slot.newest_valid),
      .newest_block(slot.newest_block),
      .alloc(slot.alloc),
      .alloc_slot(slot.free_slot),
      .alloc_block(slot.alloc_block),
      .closing(slot.closing),
      .stage_open(slot.stage_open),
      .stage_block(slot.stage_block),
      .release_valid(slot.release_valid),
      .release_slot(slot.release_slot),
      .held(held),
      .free_count(stat.free_slots),
      .window(window),
      .eligible(eligible),
      .dec_finish(dec_finish),
      .fin_slot(fin_slot),
      .ctx_slot(ctx_slot),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .fin_redecoded(fin_redecoded),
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
      .ctx_slot(fin_slot),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_redecoded(fin_redecoded),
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

  // Bind the offered block to a free context while fewer contexts than DECODE.CONTEXTS are
  // busy, context 0 first.
  assign dec_room = cfg.two_contexts ? !(ctx_busy[0] && ctx_busy[1]) :
      !(ctx_busy[0] || ctx_busy[1]);
  assign dec_take = dec_avail && dec_room;
  assign dec_take_ctx = ctx_t'(ctx_busy[0]);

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

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    sam_colreq_if ctx_colreq ();
    sam_rowjob_if ctx_rowjob ();

    assign ctx_take[c] = dec_take && (dec_take_ctx == ctx_t'(c));

    sam_seq_dec #(
        .CTX(ctx_t'(c))
    ) u_dec (
        .clk(clk),
        .rst_n(rst_n),
        .take(ctx_take[c]),
        .take_slot(dec_slot),
        .take_bank(dec_bank),
        .take_redo(dec_redo),
        .bank_done(bank_done),
        .preempt_req(preempt_req[c]),
        .desc_free(desc_free[c]),
        .busy(ctx_busy[c]),
        .first_decode(first_decode[c]),
        .dec_end(dec_end[c]),
        .dec_finish(ctx_finish[c]),
        .finishing(finishing[c]),
        .end_preempt(end_preempt[c]),
        .end_deadline(end_deadline[c]),
        .slot_missing(slot_missing[c]),
        .slot_mask(slot_mask[c]),
        .slot_erase_off(slot_erase_off[c]),
        .slot_block(slot_block[c]),
        .slot_exact(slot_exact[c]),
        .slot_redecoded(slot_redecoded[c]),
        .slot_combined(slot_combined[c]),
        .slot_accum(slot_accum[c]),
        .slot_replaced(slot_replaced[c]),
        .taken_count(taken_count),
        .cap(cfg.cap),
        .cfg_flag_limit(cfg.flag_limit),
        .vote_thr(cfg.vote_thr),
        .pass_done(pass.done),
        .pass_done_bank(pass.done_bank),
        .pass_done_flagged(pass.done_flagged),
        .col_nz(pass.col_nz),
        .upd_busy(pass.upd_busy),
        .bank_expired(bank_expired),
        .colreq(ctx_colreq),
        .verdict(verdict),
        .col_corr(col_corr),
        .row_corr(row_corr),
        .rowjob(ctx_rowjob),
        .rowres(rowres),
        .ctx_active(ctx.active[c]),
        .ctx_slot(ctx_slot[c]),
        .ctx_bank(ctx_bank[c]),
        .eps(ctx.eps[c]),
        .erase_row(ctx.erase_row[c]),
        .erase_map(ctx.erase_map[c]),
        .four_track(ctx.four_track[c]),
        .flags_en(ctx.flags_en[c]),
        .flag_limit(ctx.flag_limit[c]),
        .h(ctx_h[c]),
        .block_desc(block_desc[c]),
        .fin_failed(ctx_failed[c]),
        .fin_early(ctx_early[c])
    );

    // requests to the arbiter
    assign col_valid[c] = ctx_colreq.valid;
    assign col_col[c] = ctx_colreq.col;
    assign col_slot[c] = ctx_colreq.slot;
    assign ctx_colreq.ready = col_ready[c];
    assign row_valid[c] = ctx_rowjob.valid;
    assign row_row[c] = ctx_rowjob.row;
    assign row_slot[c] = ctx_rowjob.slot;
    assign row_mode[c] = ctx_rowjob.mode;
    assign row_anchor[c] = ctx_rowjob.anchor;
    assign row_judged[c] = ctx_rowjob.judged;
    assign row_stall_num[c] = ctx_rowjob.stall_num;
    assign row_stall_col0[c] = ctx_rowjob.stall_col0;
    assign row_stall_col1[c] = ctx_rowjob.stall_col1;
    assign ctx_rowjob.ready = row_ready[c];
    assign load_request[c] = ctx_rowjob.load_start;
    assign ctx_rowjob.load_done = load_done[c];

    // The tags are the context number, set again by the arbiter.
    logic unused_tags;
    assign unused_tags = ^{ctx_colreq.ctx, ctx_rowjob.ctx, ctx_rowjob.load_ctx,
                           ctx_rowjob.load_slot};

    // block context
    assign ctx.slot[c] = ctx_slot[c];
    assign ctx.bank[c] = ctx_bank[c];
    assign ctx.missing_map[c] = slot_missing[c];
  end

  sam_seq_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .busy(ctx_busy),
      .first_decode(first_decode),
      .take(dec_take),
      .take_ctx(dec_take_ctx),
      .take_older(take_older),
      .prio(ctx.prio),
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
      .load_slot(ctx_slot),
      .load_done(load_done),
      .colreq(colreq),
      .rowjob(rowjob),
      .finishing(finishing),
      .write_done(write_done),
      .write_active(write_active),
      .write_ctx(write_ctx),
      .desc_free(desc_free)
  );

  // The writing context holds its block still until its last word, so these selects are stable
  // for the whole write.
  assign dec_finish = write_done;
  assign fin_slot = ctx_slot[write_ctx];
  assign fin_bank = ctx_bank[write_ctx];
  assign fin_failed = ctx_failed[write_ctx];
  assign fin_early = ctx_early[write_ctx];
  assign fin_redecoded = slot_redecoded[write_ctx];
  assign write_desc = block_desc[write_ctx];

  // drop record
  always_comb begin
    drop_desc = '0;
    drop_desc[DB_BLOCK_LSB+:16] = head_block;
    drop_desc[DB_REREAD] = 1'b1;
    drop_desc[DB_DROPPED] = 1'b1;
    drop_desc[DB_COUNT_LSB+:16] = head_count;
  end

  sam_seq_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .write_active(write_active),
      .write_slot(fin_slot),
      .write_desc(write_desc),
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
      preempt_owed_q <= 1'b0;
      deadline_owed_q <= 1'b0;
      overlap_q <= 1'b0;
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

      // Two contexts can end early in one cycle. The second event is kept for a cycle, and a
      // context ends at most once in the settle time, so one owed event is enough.
      preempt_q <= end_preempt[0] || end_preempt[1] || preempt_owed_q;
      preempt_owed_q <= (end_preempt[0] && end_preempt[1]) ||
          (preempt_owed_q && (end_preempt[0] || end_preempt[1]));
      deadline_q <= end_deadline[0] || end_deadline[1] || deadline_owed_q;
      deadline_owed_q <= (end_deadline[0] && end_deadline[1]) ||
          (deadline_owed_q && (end_deadline[0] || end_deadline[1]));

      erase_off_q <= close_valid && close_erase_off;
      redecoded_q <= dec_take && dec_redo;
      retained_q <= desc_fire && retain_take;
      combined_q <= desc_fire && !out_drop && out_desc[DB_COMBINED];
      combined_clean_q <= desc_fire && !out_drop && out_desc[DB_COMBINED] && out_desc[DB_CLEAN];
      retain_released_q <= retain_released;
      overlap_q <= dec_take && (ctx_busy[0] || ctx_busy[1]);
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
  // The busy bits are registers of the contexts, set at the take and cleared at the write.
  assign stat.ctx_busy = {ctx_busy[1], ctx_busy[0]};
  assign stat.overlap = overlap_q;
  assign stat.idle = slots_idle && !ctx_busy[0] && !ctx_busy[1];

  // Each context's h is read by the testbench only.
  logic unused_taps;
  assign unused_taps = ^{ctx_h[0], ctx_h[1]};

  // inputs the sequencer does not use
  logic unused;
  assign unused = ^{cfg.mode_write, cfg.wr_block, cfg.wr_block_we,
                    cfg.retry_limit, cfg.vfy_timeout, cfg.dtd_window, cfg.dtd_dead_thr,
                    cfg.dtd_live_thr, cfg.dtd_restart, col_corr.slot, col_corr.col,
                    col_corr.value, row_corr.slot, row_corr.row, row_corr.value, rowres.row,
                    rowres.failing, ctx_finish[0], ctx_finish[1]};

endmodule
