// Decode entry with two decode contexts, proof harness

module sam_seq_entry_formal
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_alloc,
    input blk_t slot_alloc_block,
    input logic slot_drop,
    input blk_t slot_drop_block,
    input logic slot_open_jump,
    input logic [NUM_SLOTS-1:0] slot_closing,
    input logic slot_close_valid,
    input slot_t slot_close_slot,
    input blk_t slot_close_block,
    input row_map_t slot_close_arrived,
    input row_map_t slot_close_exact,
    input track_map_t slot_close_mask,
    input logic slot_close_erase_off,
    input logic slot_newest_valid,
    input blk_t slot_newest_block,
    input logic pass_start_ready,
    input logic pass_done,
    input bank_t pass_done_bank,
    input logic pass_done_redo,
    input row_map_t pass_done_replaced,
    input row_map_t pass_done_taken,
    input flag_count_t pass_done_flagged,
    input col_map_t pass_col_nz[NUM_BANKS],
    input logic pass_upd_busy[NUM_BANKS],
    input logic pass_accum_pending[NUM_SLOTS],
    input logic pass_accum_ready[NUM_SLOTS],
    input logic colreq_ready,
    input logic verdict_valid,
    input col_t verdict_col,
    input logic verdict_ok,
    input logic [5:0] verdict_num_corr,
    input logic verdict_dropped,
    input slot_t verdict_slot,
    input ctx_t verdict_ctx,
    input logic col_corr_valid,
    input slot_t col_corr_slot,
    input ctx_t col_corr_ctx,
    input row_t col_corr_row,
    input col_t col_corr_col,
    input gf_t col_corr_value,
    input logic col_corr_ready,
    input logic row_corr_valid,
    input slot_t row_corr_slot,
    input ctx_t row_corr_ctx,
    input row_t row_corr_row,
    input col_t row_corr_col,
    input gf_t row_corr_value,
    input logic row_corr_ready,
    input logic rowjob_ready,
    input logic rowjob_load_done,
    input logic rowres_valid,
    input row_t rowres_row,
    input slot_t rowres_slot,
    input ctx_t rowres_ctx,
    input logic rowres_failing,
    input logic rowres_located,
    input col_t rowres_col,
    input logic rowres_applied,
    input row_map_t rowres_row_nz[NUM_CTX],
    input logic desc_ready,
    input logic desc_free_valid,
    input slot_t desc_free_slot,
    input logic [NUM_SLOTS-1:0] bufstat_slot_idle,
    input logic cfg_mode_write,
    input hcount_t cfg_cap,
    input logic [DEADLINE_W-1:0] cfg_deadline,
    input logic [8:0] cfg_vote_thr,
    input logic [DTD_W-1:0] cfg_dtd_window,
    input logic [DTD_W-1:0] cfg_dtd_dead_thr,
    input logic [DTD_W-1:0] cfg_dtd_live_thr,
    input logic cfg_flush,
    input logic cfg_dtd_restart,
    input logic cfg_mode_pending,
    input blk_t cfg_wr_block,
    input logic cfg_wr_block_we,
    input retry_t cfg_retry_limit,
    input logic [DEADLINE_W-1:0] cfg_vfy_timeout,
    input logic [DEADLINE_W-1:0] cfg_hold_cycles,
    input flag_limit_t cfg_flag_limit,
    input logic cfg_retain_enable,
    input logic cfg_retain_arm,
    input logic cfg_retain_release,
    input logic cfg_two_contexts,
    input logic cfg_accum_enable
);

  sam_slot_if slot ();
  sam_synpass_if pass ();
  sam_blkctx_if ctx ();
  sam_colreq_if colreq ();
  sam_verdict_if verdict ();
  sam_corr_if col_corr ();
  sam_corr_if row_corr ();
  sam_rowjob_if rowjob ();
  sam_rowres_if rowres ();
  sam_desc_if desc ();
  sam_bufstat_if bufstat ();
  sam_cfg_if cfg ();
  sam_stat_if stat ();

  sam_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .pass(pass),
      .ctx(ctx),
      .colreq(colreq),
      .verdict(verdict),
      .col_corr(col_corr),
      .row_corr(row_corr),
      .rowjob(rowjob),
      .rowres(rowres),
      .desc(desc),
      .bufstat(bufstat),
      .cfg(cfg),
      .stat(stat)
  );

  // Drive every input of the sequencer from a free input of the harness. An undriven
  // interface signal would be read as a constant, not as a free value.
  assign slot.alloc = slot_alloc;
  assign slot.alloc_block = slot_alloc_block;
  assign slot.drop = slot_drop;
  assign slot.drop_block = slot_drop_block;
  assign slot.open_jump = slot_open_jump;
  assign slot.closing = slot_closing;
  assign slot.close_valid = slot_close_valid;
  assign slot.close_slot = slot_close_slot;
  assign slot.close_block = slot_close_block;
  assign slot.close_arrived = slot_close_arrived;
  assign slot.close_exact = slot_close_exact;
  assign slot.close_mask = slot_close_mask;
  assign slot.close_erase_off = slot_close_erase_off;
  assign slot.newest_valid = slot_newest_valid;
  assign slot.newest_block = slot_newest_block;
  assign pass.start_ready = pass_start_ready;
  assign pass.done = pass_done;
  assign pass.done_bank = pass_done_bank;
  assign pass.done_redo = pass_done_redo;
  assign pass.done_replaced = pass_done_replaced;
  assign pass.done_taken = pass_done_taken;
  assign pass.done_flagged = pass_done_flagged;
  assign colreq.ready = colreq_ready;
  assign verdict.valid = verdict_valid;
  assign verdict.col = verdict_col;
  assign verdict.ok = verdict_ok;
  assign verdict.num_corr = verdict_num_corr;
  assign verdict.dropped = verdict_dropped;
  assign verdict.slot = verdict_slot;
  assign verdict.ctx = verdict_ctx;
  assign col_corr.valid = col_corr_valid;
  assign col_corr.slot = col_corr_slot;
  assign col_corr.ctx = col_corr_ctx;
  assign col_corr.row = col_corr_row;
  assign col_corr.col = col_corr_col;
  assign col_corr.value = col_corr_value;
  assign col_corr.ready = col_corr_ready;
  assign row_corr.valid = row_corr_valid;
  assign row_corr.slot = row_corr_slot;
  assign row_corr.ctx = row_corr_ctx;
  assign row_corr.row = row_corr_row;
  assign row_corr.col = row_corr_col;
  assign row_corr.value = row_corr_value;
  assign row_corr.ready = row_corr_ready;
  assign rowjob.ready = rowjob_ready;
  assign rowjob.load_done = rowjob_load_done;
  assign rowres.valid = rowres_valid;
  assign rowres.row = rowres_row;
  assign rowres.slot = rowres_slot;
  assign rowres.ctx = rowres_ctx;
  assign rowres.failing = rowres_failing;
  assign rowres.located = rowres_located;
  assign rowres.col = rowres_col;
  assign rowres.applied = rowres_applied;
  assign desc.ready = desc_ready;
  assign desc.free_valid = desc_free_valid;
  assign desc.free_slot = desc_free_slot;
  assign bufstat.slot_idle = bufstat_slot_idle;
  assign cfg.mode_write = cfg_mode_write;
  assign cfg.cap = cfg_cap;
  assign cfg.deadline = cfg_deadline;
  assign cfg.vote_thr = cfg_vote_thr;
  assign cfg.dtd_window = cfg_dtd_window;
  assign cfg.dtd_dead_thr = cfg_dtd_dead_thr;
  assign cfg.dtd_live_thr = cfg_dtd_live_thr;
  assign cfg.flush = cfg_flush;
  assign cfg.dtd_restart = cfg_dtd_restart;
  assign cfg.mode_pending = cfg_mode_pending;
  assign cfg.wr_block = cfg_wr_block;
  assign cfg.wr_block_we = cfg_wr_block_we;
  assign cfg.retry_limit = cfg_retry_limit;
  assign cfg.vfy_timeout = cfg_vfy_timeout;
  assign cfg.hold_cycles = cfg_hold_cycles;
  assign cfg.flag_limit = cfg_flag_limit;
  assign cfg.retain_enable = cfg_retain_enable;
  assign cfg.retain_arm = cfg_retain_arm;
  assign cfg.retain_release = cfg_retain_release;
  assign cfg.two_contexts = cfg_two_contexts;
  assign cfg.accum_enable = cfg_accum_enable;

  always_comb begin
    for (int i = 0; i < NUM_BANKS; i++) begin
      pass.col_nz[i] = pass_col_nz[i];
      pass.upd_busy[i] = pass_upd_busy[i];
    end
    for (int i = 0; i < NUM_SLOTS; i++) begin
      pass.accum_pending[i] = pass_accum_pending[i];
      pass.accum_ready[i] = pass_accum_ready[i];
    end
    for (int i = 0; i < NUM_CTX; i++) begin
      rowres.row_nz[i] = rowres_row_nz[i];
    end
  end

  logic [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
  end

  // reset first, then no reset
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // The slot module is cut out, so the offer is free in every cycle. Block order is proved
  // with the real slot module in the retention proof.
  slot_state_e       no_state[NUM_SLOTS];
  logic        [4:0] no_pos  [NUM_SLOTS];

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      no_state[s] = SLOT_FREE;
      no_pos[s]   = '0;
    end
  end

  sam_seq_entry_checker #(
      .IMMEDIATE(1'b1),
      .OFFER(1'b0)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .two_contexts(cfg.two_contexts),
      .dec_avail(u_seq.dec_avail),
      .dec_slot(u_seq.dec_slot),
      .dec_redo(u_seq.dec_redo),
      .take(u_seq.ctx_take),
      .ctx_busy(u_seq.ctx_busy),
      .slot_state(no_state),
      .slot_pos(no_pos),
      .head('0)
  );

  // Each context is busy exactly while its pass control holds a block. Induction needs this
  // stated.
  always_comb begin
    if (cycle != 2'd0 && rst_n) begin
      assert (u_seq.g_ctx[0].u_dec.busy_q == (u_seq.g_ctx[0].u_dec.u_pass.state_q != DEC_IDLE));
      assert (u_seq.g_ctx[1].u_dec.busy_q == (u_seq.g_ctx[1].u_dec.u_pass.state_q != DEC_IDLE));
    end
  end

  // reach a take into context 1 beside a busy context 0, an offer held back at one context
  // while context 1 alone is busy, and a second take into context 0 beside a busy context 1
  logic finished_q[NUM_CTX];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        finished_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (u_seq.ctx_finish[c]) begin
          finished_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (cycle != 2'd0) begin
      cover (u_seq.ctx_take[1]);
      cover (u_seq.ctx_take[1] && cfg.two_contexts && u_seq.ctx_busy[0]);
      cover (u_seq.dec_avail && !cfg.two_contexts && u_seq.ctx_busy[1] && !u_seq.ctx_busy[0]);
      cover (u_seq.ctx_take[0] && finished_q[0] && u_seq.ctx_busy[1]);
    end
  end

endmodule
