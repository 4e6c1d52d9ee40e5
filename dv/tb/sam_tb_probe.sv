// Passive probe inside sam_top

module sam_tb_probe
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode contexts and passes
    input logic ctx_active[NUM_CTX],
    input logic decode_take,
    input ctx_t decode_take_ctx,
    input slot_t ctx_slot[NUM_CTX],
    input eps_t ctx_eps[NUM_CTX],
    input bank_t ctx_bank[NUM_CTX],
    input row_map_t ctx_erase_map[NUM_CTX],
    input logic colreq_valid,
    input logic colreq_ready,
    input ctx_t colreq_ctx,
    input logic coljob_valid,
    input logic coljob_ready,
    input ctx_t coljob_ctx,
    input slot_t coljob_slot,
    input col_t coljob_col,
    input csyn_vec_t coljob_syn,
    input logic rowjob_offer[NUM_CTX],
    input logic colreq_offer[NUM_CTX],
    input row_map_t coljob_flags,
    input logic rowjob_valid,
    input logic rowjob_ready,
    input ctx_t rowjob_ctx,
    input row_mode_e rowjob_mode,
    input col_map_t rowjob_judged,
    input logic [1:0] rowjob_stall_num,
    input logic rowres_valid,
    input ctx_t rowres_ctx,
    input row_map_t rowres_row_nz[NUM_CTX],
    input col_map_t col_nz_banks[NUM_BANKS],
    input hcount_t h[NUM_CTX],

    // syndrome pass control
    input logic synpass_start_valid,
    input logic synpass_start_ready,
    input slot_t synpass_start_slot,
    input logic synpass_start_redo,
    input logic synpass_launch,
    input logic synpass_yield,
    input slot_t synpass_launch_slot,
    input logic synpass_done,
    input logic synpass_done_redo,
    input row_map_t synpass_done_replaced,
    input logic synpass_upd_busy[NUM_BANKS],

    // corrections into the buffer
    input logic [NUM_SLOTS-1:0] buf_slot_idle,
    input logic col_corr_valid,
    input logic col_corr_ready,
    input slot_t col_corr_slot,
    input row_t col_corr_row,
    input col_t col_corr_col,
    input gf_t col_corr_value,
    input logic row_corr_valid,
    input logic row_corr_ready,
    input slot_t row_corr_slot,
    input row_t row_corr_row,
    input col_t row_corr_col,
    input gf_t row_corr_value,

    // row status table reads
    input logic  rstrd_req_valid,
    input logic  rstrd_req_ready,
    input slot_t rstrd_req_slot,
    input row_t  rstrd_req_row,
    input logic  rstrd_rsp_valid,
    input gf_t   rstrd_rsp_s1,
    input gf_t   rstrd_rsp_s2,

    // slots
    input logic slot_alloc,
    input blk_t slot_alloc_block,
    input slot_t slot_alloc_slot,
    input logic slot_drop,
    input blk_t slot_drop_block,
    input logic slot_close_valid,
    input slot_t slot_close_slot,
    input blk_t slot_close_block,
    input row_map_t slot_close_arrived,
    input row_map_t slot_close_exact,
    input track_map_t slot_close_mask,
    input logic slot_close_erase_off,

    // drain hand-off
    input logic  desc_valid,
    input logic  desc_ready,
    input logic  desc_is_drop,
    input slot_t desc_slot,
    input desc_t desc_desc,

    // syndrome pass buffer port
    input logic   syn_req_valid,
    input logic   syn_req_ready,
    input logic   syn_req_write,
    input slot_t  syn_req_slot,
    input slice_t syn_req_slice,
    input row_t   syn_req_row,
    input word_t  syn_req_wdata,
    input logic   syn_rsp_valid,
    input word_t  syn_rsp_rdata,

    // drain buffer port
    input logic   drain_req_valid,
    input logic   drain_req_ready,
    input logic   drain_req_write,
    input slot_t  drain_req_slot,
    input slice_t drain_req_slice,
    input row_t   drain_req_row,
    input logic   drain_rsp_valid,
    input word_t  drain_rsp_rdata,

    // status events to the registers
    input logic         stat_rec_valid,
    input logic [127:0] stat_rec,
    input logic [  1:0] stat_row_corr_num,
    input logic [  5:0] stat_col_corr_num,
    input logic         stat_drop_block,
    input logic         stat_preempt,
    input logic         stat_deadline,
    input logic         stat_erase_off,
    input logic         stat_buf_rd,
    input logic [  2:0] stat_free_slots,
    input logic         stat_staged,
    input logic         stat_redecoded,
    input logic         stat_full_rewrite,
    input logic         stat_host_err,
    input logic         stat_overlap,
    input logic         mode_write,

    // register port
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        irq
);
  import sam_tb_pkg::*;
  import sam_model_pkg::*;

  typedef struct packed {
    slot_t  slot;
    slice_t slice;
    row_t   row;
  } word_addr_t;

  typedef struct packed {
    slot_t slot;
    row_t  row;
  } row_addr_t;

  word_addr_t syn_pending[$];
  word_addr_t drain_pending[$];
  row_addr_t row_pending[$];
  logic active_before[NUM_CTX];
  hcount_t h_before[NUM_CTX];
  slot_t slot_held[NUM_CTX];
  bank_t bank_held[NUM_CTX];
  row_mode_e rowjob_mode_before;
  logic [IRQ_BITS-1:0] regs_events;
  logic regs_stats_clear;

  // syndrome checks waiting for their slot to settle in the buffer
  sam_syn_check checks_open[$];
  bit syn_check_armed[NUM_CTX];
  logic [NUM_SLOTS-1:0] trail_mask;
  longint unsigned trail_begin;

  always_comb begin
    regs_events = '0;
    regs_events[IRQ_DROPPED] = stat_drop_block;
    regs_events[IRQ_PREEMPT] = stat_preempt;
    regs_events[IRQ_DEADLINE] = stat_deadline;
    regs_events[IRQ_ERASE_OFF] = stat_erase_off;
    regs_events[IRQ_FULL_REWRITE] = mode_write && stat_full_rewrite;
    regs_events[IRQ_HOST_ERR] = mode_write && stat_host_err;
    regs_events[IRQ_REDECODED] = stat_redecoded;
    regs_stats_clear = psel && penable && pready && pwrite && paddr == REG_CTRL && pstrb[1] && pwdata[9];
  end

  // cover points of the verification plan
  sam_cover_item cover_item;
  int cover_open_count;
  int cover_columns;

  covergroup cg_block;
    eps: coverpoint cover_item.eps {
      bins zero = {0};
      bins some = {[1 : MAX_ERASURES - 1]};
      bins all = {MAX_ERASURES};
      bins above = {[MAX_ERASURES + 1 : NUM_ROWS]};
    }
    ending: coverpoint cover_item.ending {
      bins converged = {END_CONVERGED};
      bins cap = {END_CAP};
      bins preempt = {END_PREEMPT};
      bins deadline = {END_DEADLINE};
      bins undecoded = {END_UNDECODED};
      bins dropped = {END_DROPPED};
    }
    ext_error: coverpoint cover_item.ext_error {bins hit = {1};}
    ext_erased: coverpoint cover_item.ext_erased {bins hit = {1};}
    redecoded: coverpoint cover_item.redecoded {bins hit = {1};}
  endgroup

  covergroup cg_open;
    open: coverpoint cover_open_count {bins two = {2};}
  endgroup

  covergroup cg_vote;
    columns: coverpoint cover_columns {bins one = {1}; bins two = {2};}
  endgroup

  covergroup cg_stall;
    columns: coverpoint cover_columns {bins one = {1}; bins two = {2};}
  endgroup

  cg_block cover_blocks = new();
  cg_open cover_opens = new();
  cg_vote cover_votes = new();
  cg_stall cover_stalls = new();

  // buffer words of a slot
`define SAM_BUF_INST u_buf
`include "sam_buf_words.svh"
`undef SAM_BUF_INST

  // column syndromes of a bank
  function automatic csyn_vec_t bank_entry(bank_t bank, int col);
    case (bank)
      0: return u_csyn.g_bank[0].u_ram.g_256x256.u_macro.u_model.mem[col];
      1: return u_csyn.g_bank[1].u_ram.g_256x256.u_macro.u_model.mem[col];
      default: return u_csyn.g_bank[2].u_ram.g_256x256.u_macro.u_model.mem[col];
    endcase
  endfunction

  // working row table of a context
  function automatic gf_t row_s1(int ctx, int row);
    return ctx == 0 ? u_row.g_table[0].u_table.s1[row] : u_row.g_table[NUM_CTX-1].u_table.s1[row];
  endfunction

  function automatic gf_t row_s2(int ctx, int row);
    return ctx == 0 ? u_row.g_table[0].u_table.s2[row] : u_row.g_table[NUM_CTX-1].u_table.s2[row];
  endfunction

  // Held syndromes: a column bank entry counts only while its nonzero flag is set, because the
  // flag alone may carry a clear.
  function automatic sam_syn_check held_syndromes(int ctx, int kind, int types);
    sam_syn_check check;
    csyn_vec_t entry;
    col_map_t flags;
    check = new();
    check.kind = kind;
    check.types = types;
    check.ctx = ctx;
    check.slot = int'(slot_held[ctx]);
    check.bank = int'(bank_held[ctx]);
    check.number = hub.slot_known[check.slot] ? hub.slot_block[check.slot] : 32'hFFFF_FFFF;
    check.h = int'(h[ctx]);
    check.t_snap = cycle_now;
    check.decode = hub.ctx_decode[ctx];
    flags = col_nz_banks[bank_held[ctx]];
    for (int col = 0; col < NUM_COLS; col++) begin
      entry = bank_entry(bank_held[ctx], col);
      for (int j = 0; j < NUM_CSYN; j++) check.col_syn[col*NUM_CSYN+j] = flags[col] ? entry[j] : 8'h00;
    end
    for (int row = 0; row < NUM_ROWS; row++) begin
      check.row_syn[2*row] = row_s1(ctx, row);
      check.row_syn[2*row+1] = row_s2(ctx, row);
    end
    return check;
  endfunction

  // The missing rows of a slot must read as zero once its first decode begins its first column pass,
  // whether a syndrome pass, the sparse pass of an accumulated block or a combine pass wrote them.
  function automatic void check_missing_zero(int slot);
    int rows;
    int bad;
    int first_row;
    rows = 0;
    bad = 0;
    first_row = -1;
    for (int row = 0; row < NUM_ROWS; row++) begin
      bit zero;
      if (hub.close_arrived[slot][row]) continue;
      rows++;
      zero = 1'b1;
      for (int slice = 0; slice < NUM_SLICES; slice++) if (buffer_word(slot, slice, row) != '0) zero = 1'b0;
      if (!zero) begin
        bad++;
        if (first_row < 0) first_row = row;
      end
    end
    hub.on_zero_check(slot, rows, bad, first_row);
  endfunction

  // Buffer image of the slot, with the corrections that the held syndromes do not include taken out
  function automatic void finish_check(sam_syn_check check);
    byte unsigned content[NUM_ROWS*NUM_COLS];
    word_t word;
    int first_col;
    int first_row;
    int nonzero;
    int mismatches;
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        word = buffer_word(check.slot, slice, row);
        for (int k = 0; k < SLICE_COLS; k++) begin
          if (slice * SLICE_COLS + k < NUM_COLS) content[row*NUM_COLS+slice*SLICE_COLS+k] = word[8*k+:8];
        end
      end
    end
    foreach (check.corr_row[i]) begin
      content[check.corr_row[i]*NUM_COLS+check.corr_col[i]] ^= check.corr_value[i];
    end
    mismatches = sm_syn_compare(content, check.col_syn, check.row_syn, first_col, first_row, nonzero);
    hub.on_syn_check(check, mismatches, first_col, first_row, nonzero);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      syn_pending.delete();
      drain_pending.delete();
      row_pending.delete();
      foreach (active_before[c]) begin
        active_before[c] <= 1'b0;
        syn_check_armed[c] = 1'b0;
      end
      checks_open.delete();
      trail_mask = '0;
    end else begin
      h_before <= h;
      hub.mode_active = mode_write;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_active[c]) begin
          slot_held[c] = ctx_slot[c];
          bank_held[c] = ctx_bank[c];
        end
      end

      // syndrome pass starts and ends
      if (synpass_start_valid && synpass_start_ready)
        hub.on_pass_start(int'(synpass_start_slot), synpass_start_redo);
      if (synpass_launch) hub.on_pass_launch(int'(synpass_launch_slot), synpass_yield);
      if (synpass_done) hub.on_pass_done(synpass_done_redo, synpass_done_replaced);
      hub.on_free_slots(int'(stat_free_slots));
      if (stat_staged) hub.staged_events++;
      if (stat_preempt || stat_deadline) hub.on_early();

      // slot events
      if (slot_alloc) hub.on_alloc(int'(slot_alloc_block), int'(slot_alloc_slot));
      if (slot_drop) hub.on_drop(int'(slot_drop_block));
      if (slot_close_valid) begin
        hub.on_close(int'(slot_close_slot), int'(slot_close_block), slot_close_arrived,
                     slot_close_exact, slot_close_mask, slot_close_erase_off);
      end

      // decode start of each context
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_active[c] && !active_before[c]) begin
          if (hub.ctx_ended_slot[c] >= 0 && hub.ctx_ended_slot[c] != int'(ctx_slot[c])
              && u_buf.slot_busy[hub.ctx_ended_slot[c]])
            hub.reused_trailing++;
          hub.on_decode_start(c, int'(ctx_slot[c]), int'(ctx_eps[c]), ctx_erase_map[c][EXT_ROW]);
        end
        if (ctx_active[c]) hub.on_h(c, int'(h[c]));
      end
      if (ctx_active[0] && ctx_active[NUM_CTX-1] && NUM_CTX > 1) hub.both_decoding_cycles++;
      if (stat_overlap) hub.overlap_pulses++;

      // time the corrections still in the buffer when the decoder takes the next block
      if (trail_mask != '0 && (u_buf.slot_busy & trail_mask) == '0) begin
        if (cycle_now - trail_begin > hub.trail_longest) hub.trail_longest = cycle_now - trail_begin;
        hub.trail_total += cycle_now - trail_begin;
        trail_mask = '0;
      end
      if (decode_take && trail_mask == '0) begin
        trail_mask = u_buf.slot_busy;
        trail_begin = cycle_now;
        if (trail_mask != '0) hub.trail_starts++;
      end
      if (colreq_valid && colreq_ready) hub.on_colreq(int'(colreq_ctx));
      foreach (colreq_offer[c]) if (colreq_offer[c]) hub.on_col_offer(c);
      if (coljob_valid && coljob_ready)
        hub.on_coljob(int'(coljob_ctx), int'(coljob_slot), int'(coljob_col), coljob_syn, coljob_flags);
      if (rowjob_valid && rowjob_ready) hub.on_rowjob(int'(rowjob_ctx), rowjob_mode);
      begin
        bit offer[NUM_CTX];
        int pass_h[NUM_CTX];
        foreach (offer[c]) begin
          offer[c] = rowjob_offer[c];
          pass_h[c] = int'(h[c]);
        end
        hub.on_row_cycle(offer, rowjob_valid, rowjob_ready, int'(rowjob_ctx), pass_h, rowres_valid,
                         int'(rowres_ctx));
      end
      if (col_corr_valid && col_corr_ready) hub.on_buffer_correction(int'(col_corr_slot), 1'b0);
      if (row_corr_valid && row_corr_ready) hub.on_buffer_correction(int'(row_corr_slot), 1'b1);

      // extension row written from the S0 residual of a column
      if (col_corr_valid && col_corr_ready && col_corr_row == row_t'(EXT_ROW) && col_corr_value != '0)
        hub.on_ext_correction(int'(col_corr_slot));

      // vote releases and stall solves, once per post-processing step
      if (rowjob_valid && rowjob_ready && rowjob_mode != rowjob_mode_before) begin
        if (rowjob_mode == ROW_FORCE) begin
          cover_columns = $countones(rowjob_judged);
          cover_votes.sample();
          if (cover_columns < 3) hub.hits_vote[cover_columns]++;
        end
        if (rowjob_mode == ROW_STALL) begin
          cover_columns = int'(rowjob_stall_num);
          cover_stalls.sample();
          if (cover_columns < 3) hub.hits_stall[cover_columns]++;
        end
      end
      if (rowjob_valid && rowjob_ready) rowjob_mode_before <= rowjob_mode;
      while (hub.cover_items.size() > 0) begin
        cover_item = hub.cover_items.pop_front();
        cover_blocks.sample();
      end
      while (hub.cover_open.size() > 0) begin
        cover_open_count = hub.cover_open.pop_front();
        cover_opens.sample();
      end
      // Syndrome invariant: held syndromes of a context at each of its pass starts and at its
      // decode end. A check is taken at the first job of the pass, where the pass has begun.
      for (int c = 0; c < NUM_CTX; c++) begin
        bit col_first;
        bit row_first;
        if (!hub.syn_check_on) break;
        col_first = colreq_valid && colreq_ctx == ctx_t'(c);
        row_first = rowjob_valid && rowjob_ctx == ctx_t'(c);
        if (ctx_active[c] && (!active_before[c] || h[c] != h_before[c])) begin
          syn_check_armed[c] = 1'b1;
          foreach (checks_open[i]) if (checks_open[i].ctx == c) checks_open[i].later_boundary = 1'b1;
        end
        if (ctx_active[c] && syn_check_armed[c] && (col_first || row_first) && hub.zero_check_due[slot_held[c]]) begin
          check_missing_zero(int'(slot_held[c]));
          hub.zero_check_due[slot_held[c]] = 1'b0;
        end
        if (ctx_active[c] && syn_check_armed[c] && (col_first || row_first)) begin
          foreach (checks_open[i]) begin
            if (checks_open[i].ctx == c && checks_open[i].later_boundary) checks_open[i].types |= col_first ? 1 : 2;
          end
          checks_open.push_back(held_syndromes(c, col_first ? SYN_CHECK_COLUMN : SYN_CHECK_ROW, col_first ? 1 : 2));
          syn_check_armed[c] = 1'b0;
        end
        if (!ctx_active[c] && active_before[c]) begin
          checks_open.push_back(held_syndromes(c, SYN_CHECK_END, 0));
          syn_check_armed[c] = 1'b0;
        end
      end

      // Take a block into a context after the decode ends of this cycle, because a context is
      // free from the cycle in which its end is seen.
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!ctx_active[c] && active_before[c]) hub.on_decode_end(c, col_nz_banks[bank_held[c]], rowres_row_nz[c]);
        active_before[c] <= ctx_active[c];
      end
      if (decode_take) hub.on_take(int'(decode_take_ctx));

      if (hub.syn_check_on) begin

        // corrections the held syndromes of an open check do not yet include
        foreach (checks_open[i]) begin
          if (col_corr_valid && col_corr_ready && col_corr_slot == slot_t'(checks_open[i].slot)
              && checks_open[i].types[0])
            checks_open[i].add(int'(col_corr_row), int'(col_corr_col), col_corr_value);
          if (row_corr_valid && row_corr_ready && row_corr_slot == slot_t'(checks_open[i].slot)
              && checks_open[i].types[1])
            checks_open[i].add(int'(row_corr_row), int'(row_corr_col), row_corr_value);
        end

        // A slot has settled once the buffer held no correction for it and its bank no update for a
        // few cycles. The other context's corrections may go on meanwhile.
        for (int i = checks_open.size() - 1; i >= 0; i--) begin
          sam_syn_check check;
          check = checks_open[i];
          if (buf_slot_idle[check.slot] && !(col_corr_valid && col_corr_slot == slot_t'(check.slot))
              && !(row_corr_valid && row_corr_slot == slot_t'(check.slot)) && !synpass_upd_busy[check.bank])
            check.idle_cycles++;
          else check.idle_cycles = 0;
          if (check.idle_cycles >= 3) begin
            finish_check(check);
            checks_open.delete(i);
          end
        end
      end

      // row syndromes loaded from the row status table
      if (rstrd_rsp_valid && row_pending.size() > 0) begin
        hub.on_row_status(int'(row_pending[0].slot), int'(row_pending[0].row), rstrd_rsp_s1,
                          rstrd_rsp_s2);
        void'(row_pending.pop_front());
      end
      if (rstrd_req_valid && rstrd_req_ready) begin
        row_pending.push_back('{rstrd_req_slot, rstrd_req_row});
        hub.on_row_status_req(int'(rstrd_req_slot));
      end
      hub.acc_cycle();

      // descriptor to the drain
      if (desc_valid && desc_ready) hub.on_handoff(desc_is_drop, int'(desc_slot), desc_desc);

      // syndrome pass words, responses in request order
      if (syn_rsp_valid) begin
        if (syn_pending.size() > 0) begin
          hub.on_syn_read(int'(syn_pending[0].slot), int'(syn_pending[0].slice),
                          int'(syn_pending[0].row), syn_rsp_rdata);
          void'(syn_pending.pop_front());
        end
      end
      if (syn_req_valid && syn_req_ready) begin
        if (syn_req_write) begin
          hub.on_syn_write(int'(syn_req_slot), int'(syn_req_slice), int'(syn_req_row),
                           syn_req_wdata);
        end else begin
          syn_pending.push_back('{syn_req_slot, syn_req_slice, syn_req_row});
        end
      end

      if (stat_buf_rd) hub.on_buf_rd();

      // corrections counted and the register shadow
      if (stat_row_corr_num != 0 || stat_col_corr_num != 0)
        hub.on_corr_counts(int'(stat_row_corr_num), int'(stat_col_corr_num));
      hub.on_regs_cycle(psel && penable && pready, pwrite, paddr, pwdata, pstrb, prdata, irq,
                        stat_rec_valid, stat_rec, regs_events, regs_stats_clear);

      // drain words
      if (drain_rsp_valid) begin
        if (drain_pending.size() > 0) begin
          hub.on_drain_read(int'(drain_pending[0].slot), int'(drain_pending[0].slice),
                            int'(drain_pending[0].row), drain_rsp_rdata);
          void'(drain_pending.pop_front());
        end
      end
      if (drain_req_valid && drain_req_ready && !drain_req_write) begin
        drain_pending.push_back('{drain_req_slot, drain_req_slice, drain_req_row});
      end
    end
  end
endmodule
