// Sequencer unit testbench

module tb;
  import sam_pkg::*;
  import seq_tb_pkg::*;
  import sam_unit_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int QUEUE_ENTRIES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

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

  sam_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot.sequencer),
      .pass(pass.control),
      .ctx(ctx.source),
      .colreq(colreq.source),
      .verdict(verdict.sink),
      .col_corr(col_corr.monitor),
      .row_corr(row_corr.monitor),
      .rowjob(rowjob.source),
      .rowres(rowres.sink),
      .desc(desc.source),
      .bufstat(bufstat.sink),
      .cfg(cfg.sink),
      .stat(stat.sequencer)
  );

  // ------------------------------------------------------------------ knobs

  int p_start = 100;
  int p_colreq = 100;
  int p_rowjob = 100;
  int p_desc = 100;
  int p_col_corr = 100;
  int p_row_corr = 100;
  int pass_lat = 200;
  int load_lat = 40;
  int col_lat = 4;
  int col_jitter = 0;
  int row_lat = 4;
  int upd_lat = 3;
  int buf_lat = 10;
  int free_lat = 20;
  bit reorder = 0;
  bit host_hold = 0;
  int desc_allow = -1;
  int p_drop = 70;
  int flag_density = 20;
  bit drop_when_off = 0;
  bit repass_junk = 0;
  int verbose = 0;
  // accumulation: share of blocks that accumulate, their wait after the close, hand-over length
  int p_accum = 0;
  int p_accum_fallback = 10;
  int accum_wait_max = 400;
  int handover_lat = 176;
  int contexts = 1;
  int contexts_default = 1;
  // cycles from the close notice at the closing beat to the close record of the walk
  int close_lag = 7;
  string case_suffix = "";

  // ------------------------------------------------------------------ blocks

  tblock slot_blk[NUM_SLOTS];
  tblock dec_blk[NUM_CTX];
  exp_entry exp_q[$];

  // event totals, testbench side and register side
  longint tb_row_corr = 0;
  longint tb_col_corr = 0;
  longint tb_drops = 0;
  longint tb_preempt = 0;
  longint tb_deadline = 0;
  longint tb_erase_off = 0;
  longint st_row_corr = 0;
  longint st_col_corr = 0;
  longint st_drops = 0;
  longint st_preempt = 0;
  longint st_deadline = 0;
  longint st_erase_off = 0;

  // ------------------------------------------------------------------ block patterns

  // ------------------------------------------------------------------ accumulation

  // Per slot, the pending and ready bits of the syndrome store. They change at the falling
  // edge, and a hand-over start seen at the rising edge clears ready at the next falling edge.
  bit acc_pending[NUM_SLOTS];
  bit acc_ready[NUM_SLOTS];
  bit acc_fallback[NUM_SLOTS];
  bit acc_started[NUM_SLOTS];
  longint acc_release[NUM_SLOTS];
  int handovers = 0;
  int accum_fallbacks = 0;
  longint accum_held_cycles = 0;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_accum
    assign pass.accum_pending[s] = acc_pending[s];
    assign pass.accum_ready[s] = acc_ready[s];
  end

  // Draw the accumulation choices from a generator of their own, so that the stimulus of every
  // other choice stays as it was.
  int unsigned acc_rng = 32'h2545_f491;

  function automatic int acc_range(int high, int low = 0);
    acc_rng = acc_rng * 32'd1664525 + 32'd1013904223;
    return low + int'((acc_rng >> 8) % (high - low + 1));
  endfunction

  function automatic bit acc_chance(int percent);
    return acc_range(99) < percent;
  endfunction

  function automatic void accum_clear();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      acc_pending[s] = 0;
      acc_ready[s] = 0;
      acc_fallback[s] = 0;
      acc_started[s] = 0;
      acc_release[s] = -1;
    end
  endfunction

  // a slot's block takes an accumulator at its open, or does not
  function automatic void accum_open(int s, bit accumulate);
    acc_pending[s] = accumulate;
    acc_ready[s] = 0;
    acc_fallback[s] = accumulate && acc_chance(p_accum_fallback);
    acc_started[s] = 0;
    acc_release[s] = -1;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (acc_started[s]) begin
          acc_ready[s] = 0;
          acc_started[s] = 0;
        end
        if (acc_pending[s] && acc_release[s] >= 0 && cycle >= acc_release[s]) begin
          acc_pending[s] = 0;
          acc_ready[s] = !acc_fallback[s];
          if (acc_fallback[s]) accum_fallbacks++;
        end
      end
      if (dut.u_slots.pass_ptr_q != dut.u_slots.tail_q && dut.u_slots.pass_closed &&
          dut.pass_hold)
        accum_held_cycles++;
    end
  end

  // a first pass starts only once its block has left pending, and as a hand-over when ready
  function automatic int accum_start(tblock b);
    int s = int'(pass.start_slot);
    if (pass.start_redo) begin
      check(!pass.start_accum, "re-pass started as a hand-over");
      return pass_lat;
    end
    check(!acc_pending[s], $sformatf("first pass of slot %0d while its block accumulates", s));
    check(pass.start_accum == acc_ready[s], $sformatf(
          "first pass of slot %0d with start_accum %0d, ready %0d", s, pass.start_accum,
          acc_ready[s]));
    if (b != null) begin
      b.accumulated = pass.start_accum;
      b.pass_start_cycle = cycle;
    end
    if (!pass.start_accum) return pass_lat;
    acc_started[s] = 1;
    handovers++;
    return handover_lat;
  endfunction

  // Draw the close lags from a generator of their own too.
  int unsigned lag_rng = 32'h6c07_8965;

  function automatic int lag_range(int high, int low = 0);
    lag_rng = lag_rng * 32'd1664525 + 32'd1013904223;
    return low + int'((lag_rng >> 8) % (high - low + 1));
  endfunction

  // ------------------------------------------------------------------ ingest side

  // free slots as the sequencer should show them
  bit vis_free[NUM_SLOTS];

  // retained block as the testbench expects it, and the retention events
  bit tb_keep = 0;
  int tb_keep_slot = -1;
  tblock tb_keep_blk;
  int kept_prev = -1;
  bit owned_prev = 0;
  longint ev_retained = 0;
  longint ev_combined = 0;
  longint ev_combined_clean = 0;
  longint ev_released = 0;

  // A slot counts as free unless a combine owns it. The retained slot is offered last.
  function automatic bit owned_slot(int s);
    return stat.retain_combining && s == tb_keep_slot;
  endfunction

  always @(posedge clk) begin
    int lowest;
    int count;
    int kept_now;
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) vis_free[s] = 1;
      kept_prev  = -1;
      owned_prev = 0;
    end else begin
      lowest = -1;
      count  = 0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (vis_free[s] && !owned_slot(s)) begin
          count++;
          if (lowest < 0 && s != kept_prev) lowest = s;
        end
      end
      if (lowest < 0 && kept_prev >= 0 && vis_free[kept_prev] && !owned_prev) lowest = kept_prev;
      kept_now = stat.retain_valid ? tb_keep_slot : -1;
      if (count == 0 && !stat.retain_combining) check(!slot.free_ok, "free_ok with no free slot");
      // The offer follows the retained slot one cycle late, so a cycle of change is not judged.
      if (count != 0 && lowest >= 0 && kept_now == kept_prev &&
          owned_prev == stat.retain_combining) begin
        check(int'(slot.free_slot) == lowest, "free_slot is not the lowest free");
      end
      check(int'(stat.free_slots) == count, "stat free_slots");
      if (slot.alloc) vis_free[slot.free_slot] = 0;
      if (desc.free_valid) vis_free[desc.free_slot] = 1;
      kept_prev  = kept_now;
      owned_prev = stat.retain_combining;
      ev_retained += stat.retained;
      ev_combined += stat.combined;
      ev_combined_clean += stat.combined_clean;
      ev_released += stat.retain_released;
    end
  end

  // a free slot is offered only while the order queue has room, checked after each edge
  always @(negedge clk) begin
    int count;
    if (rst_n) begin
      count = 0;
      for (int s = 0; s < NUM_SLOTS; s++) count += vis_free[s] && !owned_slot(s);
      check(slot.free_ok == ((count != 0) && (exp_q.size() < QUEUE_ENTRIES)), $sformatf(
            "free_ok %0d with %0d free slots and %0d queued entries", slot.free_ok, count,
            exp_q.size()));
      // The model pops a handed entry one edge late, so one queued entry is not judged.
      if ((count == NUM_SLOTS) && (exp_q.size() == 0)) check(stat.idle, "stat idle low");
      if ((count != NUM_SLOTS) || (exp_q.size() > 1)) check(!stat.idle, $sformatf(
          "stat idle with %0d free slots and %0d queued entries", count, exp_q.size()));
    end
  end

  function automatic int free_count();
    int count = 0;
    for (int s = 0; s < NUM_SLOTS; s++) count += vis_free[s];
    return count;
  endfunction

  int open_count = 0;
  bit next_jump = 0;
  bit drop_open = 0;
  bit spill_pending = 0;
  bit spill_open = 0;

  // flush: every open block closes, and so does an open drop record
  task automatic do_flush();
    @(negedge clk);
    cfg.flush = 1'b1;
    drop_open = 0;
    spill_open = 0;
    slot.newest_valid = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_blk[s] != null && !slot_blk[s].closed) slot_blk[s].flushed = 1;
    end
    @(negedge clk);
    cfg.flush = 1'b0;
  endtask

  task automatic open_blk(tblock b);
    exp_entry e;
    @(negedge clk);
    b.open_seq = open_count++;
    if (slot.free_ok) begin
      b.slot = slot.free_slot;
      check(slot_blk[b.slot] == null, "allocated slot still holds a block");
      slot_blk[b.slot] = b;
      accum_open(b.slot, p_accum > 0 && acc_chance(p_accum));
      e = new();
      e.drop = 0;
      e.b = b;
      exp_q.push_back(e);
      drop_open = 0;
      slot.alloc = 1'b1;
      slot.alloc_block = 16'(b.number);
      slot.newest_valid = 1'b1;
      slot.newest_block = 16'(b.number);
      if (verbose > 0) $display("[%0d] open block %0d slot %0d", cycle, b.number, b.slot);
    end else begin
      b.dropped = 1;
      tb_drops++;
      // A drop joins the open record, or the spill record while the queue is full.
      if (!spill_pending && exp_q.size() != 0 && exp_q[$].drop && drop_open &&
          exp_q[$].numbers.size() < 65535) begin
        exp_q[$].numbers.push_back(b.number);
      end else if (spill_pending) begin
        if (exp_q[$].numbers.size() < 65535) exp_q[$].numbers.push_back(b.number);
        spill_open = 1;
      end else if (exp_q.size() >= QUEUE_ENTRIES) begin
        e = new();
        e.drop = 1;
        e.numbers.push_back(b.number);
        exp_q.push_back(e);
        spill_pending = 1;
        spill_open = 1;
        if (verbose > 0) $display("[%0d] spill record from block %0d", cycle, b.number);
      end else begin
        e = new();
        e.drop = 1;
        e.numbers.push_back(b.number);
        exp_q.push_back(e);
        drop_open = 1;
      end
      slot.drop = 1'b1;
      slot.drop_block = 16'(b.number);
      slot.newest_valid = 1'b1;
      slot.newest_block = 16'(b.number);
      if (verbose > 0) $display("[%0d] drop block %0d", cycle, b.number);
    end
    slot.open_jump = next_jump;
    @(negedge clk);
    slot.alloc = 1'b0;
    slot.drop  = 1'b0;
    slot.open_jump = 1'b0;
    next_jump = 0;
  endtask

  // A block closes at its closing beat, when ingest names its slot, and its window opens in
  // the next cycle. A flush names no slot. The close record follows from the walk.
  task automatic notice_blk(tblock b);
    @(negedge clk);
    b.closed = 1;
    b.eligible = (cfg.hold_cycles != 0) && !b.flushed && !cfg.mode_pending && !cfg.flush;
    if (b.flushed) return;
    if (verbose > 0) $display("[%0d] closing beat of block %0d", cycle, b.number);
    slot.closing = NUM_SLOTS'(1) << b.slot;
    @(negedge clk);
    slot.closing = '0;
  endtask

  task automatic report_blk(tblock b);
    @(negedge clk);
    b.cap = int'(cfg.cap);
    b.vote_thr = int'(cfg.vote_thr);
    b.expect_run();
    if (!b.flags_preset) begin
      b.flagged = flag_rng::flagged();
      b.flag_cols = flag_rng::columns(flag_density);
    end
    b.close_cycle = cycle;
    if (acc_pending[b.slot] && acc_release[b.slot] < 0) begin
      acc_release[b.slot] = cycle + acc_range(accum_wait_max);
    end
    if (b.erase_off) tb_erase_off++;
    if (verbose > 0) $display("[%0d] close %s", cycle, b.summary());
    slot.close_valid = 1'b1;
    slot.close_slot = slot_t'(b.slot);
    slot.close_block = 16'(b.number);
    slot.close_arrived = b.arrived;
    slot.close_exact = b.exact;
    slot.close_mask = b.mask;
    slot.close_erase_off = b.erase_off;
    @(negedge clk);
    slot.close_valid = 1'b0;
  endtask

  task automatic close_blk(tblock b);
    if (b.dropped) return;
    notice_blk(b);
    if (!b.flushed) begin
      check(slot.stage_open[b.slot] == b.eligible ||
            int'($signed(slot.newest_block - 16'(b.number))) >= LATE_WINDOW, $sformatf("window of block %0d in the cycle after its closing beat: %0d",
                                   b.number, slot.stage_open[b.slot]));
      repeat (close_lag - 2) @(negedge clk);
    end
    report_blk(b);
  endtask

  // ------------------------------------------------------------------ job monitor

  function automatic void check_job(int c, int kind, int value, int mode);
    tblock b = dec_blk[c];
    int j;
    if (b == null || !ctx.active[c]) begin
      check(0, $sformatf("job with no block in context %0d", c));
      return;
    end
    check(b.loaded, "job before the row table load finished");
    check(b.pass_done, "job before the syndrome pass finished");
    j = b.jobs_seen;
    if (j >= b.exp_kind.size()) begin
      check(0, $sformatf(
            "block %0d: extra job kind %0d value %0d mode %0d", b.number, kind, value, mode));
    end else begin
      check(b.exp_kind[j] == kind && b.exp_val[j] == value && (kind == 0 || b.exp_mode[j] == mode),
            $sformatf(
            "block %0d job %0d: got kind %0d value %0d mode %0d, expected %0d %0d %0d",
            b.number,
            j,
            kind,
            value,
            mode,
            b.exp_kind[j],
            b.exp_val[j],
            b.exp_mode[j]
            ));
      check(b.results_seen >= b.pass_first[b.exp_pass[j]], $sformatf(
            "block %0d job %0d of pass %0d issued before the previous pass ended",
            b.number,
            j,
            b.exp_pass[j]
            ));
      b.last_pass = b.exp_pass[j];
    end
    b.jobs_seen++;
  endfunction

  function automatic void note_result(int c);
    tblock b = dec_blk[c];
    if (b == null) begin
      check(0, $sformatf("result with no block in context %0d", c));
      return;
    end
    check(b.results_seen < b.jobs_seen, $sformatf(
          "block %0d: result in context %0d with no job in flight", b.number, c));
    b.results_seen++;
    if (b.pass_first.size() > 2 && b.results_seen == b.pass_first[2] && b.row2_end_cycle < 0) begin
      b.row2_end_cycle = cycle;
    end
  endfunction

  // ------------------------------------------------------------------ syndrome store

  cmap_t nz_tb[NUM_BANKS];
  bit pass_busy;
  bit pass_redo;
  int redo_passes = 0;
  int redecodes = 0;
  int pass_count;
  int pass_bank;
  tblock pass_blk;
  bit pass_combine;
  // a first pass taken while a re-pass runs, which the re-pass waits for
  bit yield_busy;
  int yield_count;
  int yield_bank;
  tblock yield_blk;
  int yields = 0;
  int bank_waits = 0;
  rmap_t comb_take;

  // A pass never takes a bank that a block still holds: its pass runs, or it waits for the
  // decoder or decodes.
  function automatic void check_bank_free(tblock b, int bank);
    tblock other;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      other = slot_blk[s];
      if (other == null || other == b) continue;
      if (other.bank == bank && !other.ended &&
          (other.pass_done || other == pass_blk && pass_busy || other == yield_blk && yield_busy))
        check(0, $sformatf("block %0d: pass into bank %0d, held by block %0d", b.number, bank,
              other.number));
    end
  endfunction
  rmap_t comb_missing;
  int combines = 0;
  bit upd_force = 0;
  bit upd_hold[NUM_BANKS] = '{default: 0};

  // rank of one copy of a row by the rule of the algorithm specification
  function automatic int row_rank(tblock b, int r, bit extra_mask);
    desc_t d;
    bit zero;
    bit decoded;
    d = maker::expected_desc(b);
    zero = !d[DB_ROW_FAIL_LSB+r];
    decoded = (d[DB_H_LSB+:HW] != 0);
    if (!b.arrived[r]) return 0;
    if (b.mask[r%32] || extra_mask) return 1;
    if (b.exact[r] && zero) return 4;
    if (zero && decoded) return 3;
    return 2;
  endfunction

  // take and missing maps of a combine of the retained copy with a re-read
  function automatic void source_map(tblock first, tblock second, output rmap_t take,
                                     output rmap_t missing);
    int rank1;
    int rank2;
    for (int r = 0; r < ROWS; r++) begin
      rank1 = row_rank(first, r, 0);
      rank2 = row_rank(second, r, 0);
      take[r] = rank1 > rank2 && rank1 >= 2;
      missing[r] = rank1 <= 1 && rank2 <= 1;
    end
  endfunction

  int upd_col[$];
  int upd_bank[$];
  tblock upd_blk[$];
  longint upd_due[$];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_nz
    assign pass.col_nz[bank] = nz_tb[bank];
  end

  // a bank that a context decodes from
  function automatic bit bank_in_decode(int bank);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx.active[c] && int'(ctx.bank[c]) == bank) return 1;
    end
    return 0;
  endfunction

  function automatic bit bank_updating(int bank);
    foreach (upd_bank[i]) if (upd_bank[i] == bank) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    tblock b;
    if (!rst_n) begin
      pass.start_ready <= 1'b0;
      pass.done <= 1'b0;
      pass.done_bank <= '0;
      pass.done_redo <= 1'b0;
      pass.done_replaced <= '0;
      pass.done_taken <= '0;
      pass.done_flagged <= '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) pass.upd_busy[bank] <= 1'b0;
      row_corr.ready <= 1'b0;
      yield_busy = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) nz_tb[bank] <= '0;
      pass_busy = 0;
      upd_col.delete();
      upd_bank.delete();
      upd_blk.delete();
      upd_due.delete();
    end else begin
      pass.done <= 1'b0;
      pass.done_redo <= 1'b0;
      pass.done_replaced <= '0;
      pass.done_taken <= '0;
      pass.done_flagged <= '0;
      if (pass.start_valid && pass.start_ready && pass_busy) begin
        b = slot_blk[pass.start_slot];
        check(pass_redo && !yield_busy, "second pass taken beside a first pass");
        check(!pass.start_redo, "second re-pass requested while one runs");
        check(b != null && b.closed && !b.pass_done, "yield to a slot without a closed block");
        check(int'(pass.start_bank) != pass_bank, "first pass into the bank of the re-pass");
        if (b != null) begin
          check(pass.start_missing == ~b.arrived, "syndrome pass missing map");
          check(!bank_in_decode(int'(pass.start_bank)), "syndrome pass into a decode bank");
          b.bank = pass.start_bank;
        end
        if (b != null) check_bank_free(b, int'(pass.start_bank));
        yield_blk = b;
        yield_busy = 1;
        yield_count = accum_start(b);
        yield_bank = pass.start_bank;
        yields++;
        if (verbose > 0) $display("[%0d] first pass slot %0d in a yield", cycle, pass.start_slot);
      end else if (yield_busy) begin
        yield_count--;
        if (yield_count <= 0) begin
          pass.done <= 1'b1;
          pass.done_bank <= bank_t'(yield_bank);
          if (yield_blk != null) begin
            pass.done_flagged <= flag_count_t'(yield_blk.flagged);
            nz_tb[yield_bank] <= yield_blk.w.col_nz_map();
            yield_blk.pass_done = 1;
            yield_blk.pass_end_cycle = cycle;
          end
          yield_busy = 0;
        end
      end else if (pass.start_valid && pass.start_ready) begin
        b = slot_blk[pass.start_slot];
        check(b != null && b.closed, "syndrome pass for a slot without a closed block");
        pass_combine = pass.start_redo && pass.start_combine;
        if (b != null && pass_combine) begin
          check(tb_keep && tb_keep_blk != null && int'(pass.start_src_slot) == tb_keep_slot,
                "combine source slot");
          check(b.ended && b.holdable() && !b.received, $sformatf(
                "block %0d: combine of a block that may not be combined", b.number));
          if (tb_keep_blk != null) source_map(tb_keep_blk, b, comb_take, comb_missing);
          check(pass.start_take == comb_take, $sformatf(
                "block %0d: take map %h expected %h", b.number, pass.start_take, comb_take));
          check(pass.start_missing == comb_missing, "combine missing map");
          check(pass.start_exact == b.exact, "combine exact map");
        end else if (b != null && pass.start_redo) begin
          check(b.ended && b.eligible && b.holdable() && !b.received, $sformatf(
                "block %0d: re-pass of a block that may not be held", b.number));
          check(pass.start_exact == b.exact, "re-pass exact map");
        end
        if (b != null && pass.start_redo) begin
          check(cycle >= b.buf_done_cycle, $sformatf(
                "block %0d: re-pass before its corrections drained", b.number));
        end
        if (b != null && !pass_combine) begin
          check(pass.start_missing == ~b.arrived, "syndrome pass missing map");
        end
        if (b != null) begin
          check(!bank_in_decode(int'(pass.start_bank)), "syndrome pass into a decode bank");
          check_bank_free(b, int'(pass.start_bank));
          b.bank   = pass.start_bank;
          pass_blk = b;
        end
        pass_busy  = 1;
        pass_redo  = pass.start_redo;
        pass_count = accum_start(b);
        pass_bank  = pass.start_bank;
        if (verbose > 1) $display("[%0d] pass slot %0d bank %0d", cycle, pass.start_slot,
                                  pass.start_bank);
        if (verbose > 0 && pass_redo) $display("[%0d] re-pass slot %0d", cycle, pass.start_slot);
      end else if (pass_busy) begin
        pass_count--;
        if (pass_count <= 0) begin
          pass.done <= 1'b1;
          pass.done_bank <= bank_t'(pass_bank);
          if (pass_blk != null) pass_blk.pass_end_cycle = cycle;
          if (pass_blk != null && pass_combine) begin
            pass.done_redo <= 1'b1;
            pass.done_replaced <= '0;
            pass.done_taken <= comb_take;
            pass_blk.flagged = flag_rng::flagged();
            pass.done_flagged <= flag_count_t'(pass_blk.flagged);
            pass_blk.combine(tb_keep_blk, comb_take, comb_missing,
                             pass_blk.mask & tb_keep_blk.mask);
            nz_tb[pass_bank] <= pass_blk.w.col_nz_map();
            pass_blk.pass_done = 1;
            combines++;
            tb_keep = 0;
            if (verbose > 0) $display("[%0d] combine done: %s", cycle, pass_blk.summary());
          end else if (pass_blk != null && pass_redo) begin
            rmap_t replaced;
            replaced = pass_blk.staged & ~pass_blk.exact;
            pass.done_redo <= 1'b1;
            pass.done_replaced <= replaced;
            redo_passes++;
            // A re-pass that replaces no row may report any count, because the block keeps
            // the descriptor of its first decode.
            if (replaced != '0) begin
              pass_blk.flagged = flag_rng::flagged();
              pass.done_flagged <= flag_count_t'(pass_blk.flagged);
              pass_blk.redecode(replaced);
              if (verbose > 0) $display("[%0d] re-decode of block %0d", cycle, pass_blk.number);
              nz_tb[pass_bank] <= pass_blk.w.col_nz_map();
              redecodes++;
            end else begin
              pass.done_flagged <= repass_junk ? flag_count_t'(~pass_blk.flagged) :
                  flag_count_t'(pass_blk.flagged);
            end
            pass_blk.pass_done = 1;
          end else if (pass_blk != null) begin
            pass.done_flagged <= flag_count_t'(pass_blk.flagged);
            nz_tb[pass_bank] <= pass_blk.w.col_nz_map();
            pass_blk.pass_done = 1;
          end
          pass_busy = 0;
        end
      end

      // clear a column that decoded, in the bank of the verdict's context
      if (verdict.valid && verdict.ok) nz_tb[ctx.bank[verdict.ctx]][verdict.col] <= 1'b0;

      // row corrections update the column syndromes of their own context's bank
      if (row_corr.valid && row_corr.ready) begin
        b = dec_blk[row_corr.ctx];
        check(ctx.active[row_corr.ctx], "row correction for an idle context");
        check(b != null && int'(row_corr.slot) == b.slot, "row correction slot");
        if (b != null) begin
          b.w.apply(row_corr.row, row_corr.col, row_corr.value);
          b.buf_done_cycle = cycle + buf_lat;
        end
        tb_row_corr++;
        upd_col.push_back(row_corr.col);
        upd_bank.push_back(ctx.bank[row_corr.ctx]);
        upd_blk.push_back(b);
        upd_due.push_back(cycle + upd_lat);
      end
      while (upd_due.size() > 0 && upd_due[0] <= cycle) begin
        if (upd_blk[0] != null) nz_tb[upd_bank[0]][upd_col[0]] <= upd_blk[0].w.col_nz(upd_col[0]);
        void'(upd_col.pop_front());
        void'(upd_bank.pop_front());
        void'(upd_blk.pop_front());
        void'(upd_due.pop_front());
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        pass.upd_busy[bank] <= upd_force || upd_hold[bank] || bank_updating(bank);
      end
      row_corr.ready <= chance(p_row_corr);
      // count the cycles in which a closed block waits for a bank with all three held
      if (dut.u_slots.pass_closed && dut.u_slots.pass_ptr_q != dut.u_slots.tail_q &&
          !dut.u_slots.bank_free && !dut.u_slots.start_valid_q)
        bank_waits++;

      // A re-pass takes a first pass in a yield, not in its last tenth.
      pass.start_ready <= (!pass_busy || (pass_redo && !yield_busy && pass_count > pass_lat / 10))
          && chance(p_start);
    end
  end

  // ------------------------------------------------------------------ column decoder

  // report a verdict as dropped for a flagged column, and remember it
  function automatic bit drop_verdict(tblock b, int col);
    bit drop;
    if (b == null) return 0;
    drop = (b.exp_flags_en || drop_when_off) && b.flag_cols[col] && flag_rng::chance(p_drop);
    if (drop) begin
      b.dropped_seen[col] = 1;
      b.drop_verdicts[col]++;
    end
    return drop;
  endfunction

  int cq_col[$];
  int cq_ctx[$];
  longint cq_due[$];
  bit cd_active;
  int cd_col;
  int cd_ctx;
  tblock cd_blk;
  bit cd_ok;
  int cd_rows[$];
  u8 cd_vals[$];
  int cd_idx;

  // column work of one context still in the column path
  function automatic bit col_pending(int c);
    if (cd_active && cd_ctx == c) return 1;
    foreach (cq_ctx[i]) if (cq_ctx[i] == c) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    int pick;
    int c;
    tblock b;
    if (!rst_n) begin
      colreq.ready <= 1'b0;
      col_corr.valid <= 1'b0;
      col_corr.slot <= '0;
      col_corr.ctx <= '0;
      col_corr.row <= '0;
      col_corr.col <= '0;
      col_corr.value <= '0;
      col_corr.ready <= 1'b0;
      verdict.valid <= 1'b0;
      verdict.col <= '0;
      verdict.slot <= '0;
      verdict.ctx <= '0;
      verdict.ok <= 1'b0;
      verdict.num_corr <= '0;
      verdict.dropped <= 1'b0;
      cq_col.delete();
      cq_ctx.delete();
      cq_due.delete();
      cd_active = 0;
    end else begin
      verdict.valid <= 1'b0;
      verdict.dropped <= 1'b0;
      if (colreq.valid && colreq.ready) begin
        c = int'(colreq.ctx);
        b = dec_blk[c];
        check(b != null && nz_tb[ctx.bank[c]][colreq.col], $sformatf(
              "column request %0d with zero syndromes", colreq.col));
        check(!bank_updating(int'(ctx.bank[c])),
              "column request while its bank's syndrome updates are pending");
        check_job(c, 0, colreq.col, 0);
        check(b != null && int'(colreq.slot) == b.slot, "column request slot");
        if (b != null) begin
          if (b.first_col_cycle < 0) b.first_col_cycle = cycle;
          if (b.last_pass == 0) b.last_col_cycle = cycle;
        end
        cq_col.push_back(colreq.col);
        cq_ctx.push_back(c);
        cq_due.push_back(cycle + col_lat + $urandom_range(col_jitter));
      end
      if (col_corr.valid && col_corr.ready) begin
        if (cd_blk != null) begin
          cd_blk.w.apply(col_corr.row, col_corr.col, col_corr.value);
          cd_blk.buf_done_cycle = cycle + buf_lat;
        end
        cd_idx++;
      end
      if (cd_active) begin
        if (cd_idx >= cd_rows.size()) begin
          verdict.valid <= 1'b1;
          verdict.slot <= slot_t'(cd_blk.slot);
          verdict.ctx <= ctx_t'(cd_ctx);
          verdict.col <= col_t'(cd_col);
          verdict.ok <= cd_ok;
          verdict.num_corr <= 6'(cd_rows.size());
          verdict.dropped <= drop_verdict(cd_blk, cd_col);
          if (cd_ok) tb_col_corr += cd_rows.size();
          col_corr.valid <= 1'b0;
          cd_active = 0;
        end else begin
          col_corr.valid <= 1'b1;
          col_corr.slot  <= slot_t'(cd_blk.slot);
          col_corr.ctx   <= ctx_t'(cd_ctx);
          col_corr.row   <= row_t'(cd_rows[cd_idx]);
          col_corr.col   <= col_t'(cd_col);
          col_corr.value <= cd_vals[cd_idx];
        end
      end
      if (!cd_active && cq_col.size() > 0) begin
        pick = (reorder && cq_col.size() > 1 && chance(50)) ? 1 : 0;
        if (cq_due[pick] <= cycle && dec_blk[cq_ctx[pick]] != null) begin
          cd_col = cq_col[pick];
          cd_ctx = cq_ctx[pick];
          cd_blk = dec_blk[cd_ctx];
          cq_col.delete(pick);
          cq_ctx.delete(pick);
          cq_due.delete(pick);
          cd_ok = cd_blk.w.col_decode(cd_col, cd_rows, cd_vals);
          cd_idx = 0;
          cd_active = 1;
        end
      end
      colreq.ready   <= chance(p_colreq);
      col_corr.ready <= chance(p_col_corr);
    end
  end

  // ------------------------------------------------------------------ row unit

  int rp_row[$];
  int rp_ctx[$];
  longint rp_due[$];
  bit rp_failing[$];
  bit rp_located[$];
  int rp_col[$];
  int rp_ncorr[$];
  int rp_corr_col[$];
  u8 rp_corr_val[$];
  int rc_row[$];
  int rc_ctx[$];
  int rc_col[$];
  u8 rc_val[$];
  bit loading;
  int load_count;
  int load_ctx;
  int loads = 0;
  int loads_beside_jobs = 0;

  function automatic void check_ctx(int c, tblock b);
    int k;
    check(ctx.active[c], $sformatf("load_start for idle context %0d", c));
    check(int'(ctx.slot[c]) == b.slot, "ctx slot");
    check(int'(ctx.bank[c]) == b.bank, "ctx bank");
    check(int'(ctx.eps[c]) == b.eps, $sformatf("ctx eps %0d, expected %0d", ctx.eps[c], b.eps));
    check(ctx.erase_map[c] == b.emap, "ctx erase_map");
    check(ctx.missing_map[c] == ~b.arrived, "ctx missing_map");
    check(ctx.four_track[c] == (b.eps == MAX_ERASED), "ctx four_track");
    check(int'(ctx.flag_limit[c]) == b.exp_limit, $sformatf(
          "block %0d: ctx flag_limit %0d, expected %0d", b.number, ctx.flag_limit[c], b.exp_limit));
    check(ctx.flags_en[c] == b.exp_flags_en, $sformatf(
          "block %0d: ctx flags_en %0d, expected %0d", b.number, ctx.flags_en[c], b.exp_flags_en));
    k = 0;
    for (int r = 0; r < ROWS; r++) begin
      if (b.emap[r] && k < MAX_ERASED) begin
        check(int'(ctx.erase_row[c][k]) == r, $sformatf("ctx erase_row[%0d]", k));
        k++;
      end
    end
    for (; k < MAX_ERASED; k++) check(ctx.erase_row[c][k] == '0, "ctx erase_row tail not zero");
  endfunction

  always @(posedge clk) begin
    tblock b;
    bit failing;
    bit located;
    int col;
    bit applied;
    int ccols[$];
    u8 cvals[$];
    int c;
    if (!rst_n) begin
      rowjob.ready <= 1'b0;
      rowjob.load_done <= 1'b0;
      rowres.valid <= 1'b0;
      rowres.row <= '0;
      rowres.slot <= '0;
      rowres.ctx <= '0;
      rowres.failing <= 1'b0;
      rowres.located <= 1'b0;
      rowres.col <= '0;
      rowres.applied <= 1'b0;
      for (int i = 0; i < NUM_CTX; i++) rowres.row_nz[i] <= '0;
      row_corr.valid <= 1'b0;
      row_corr.slot <= '0;
      row_corr.ctx <= '0;
      row_corr.row <= '0;
      row_corr.col <= '0;
      row_corr.value <= '0;
      rp_row.delete();
      rp_ctx.delete();
      rp_due.delete();
      rp_failing.delete();
      rp_located.delete();
      rp_col.delete();
      rp_ncorr.delete();
      rp_corr_col.delete();
      rp_corr_val.delete();
      rc_row.delete();
      rc_ctx.delete();
      rc_col.delete();
      rc_val.delete();
      loading = 0;
    end else begin
      rowjob.load_done <= 1'b0;
      rowres.valid <= 1'b0;

      // row table load, one at a time, into the named context's working table
      if (rowjob.load_start) begin
        c = int'(rowjob.load_ctx);
        b = slot_blk[rowjob.load_slot];
        check(!loading, "load_start while a row table load is in flight");
        check(b != null, "load_start for an empty slot");
        // A re-decode loads the table that its own pass writes back, so the load must wait
        // for the end of that pass.
        check(b == null || !b.ended || (b.redecoded && b.pass_done), $sformatf(
              "block %0d: re-decode table load before its pass ended", b == null ? -1 : b.number));
        if (b != null) begin
          dec_blk[c] = b;
          b.dec_ctx = c;
          b.load_cycle = cycle;
          b.exp_limit = limit_idle[c];
          b.exp_flags_en = (limit_idle[c] != 0) && !b.erase_off;
          b.ctx_seen = 1;
          check_ctx(c, b);
        end
        loading = 1;
        load_ctx = c;
        load_count = load_lat;
        loads++;
        if (verbose > 0) $display("[%0d] load slot %0d into context %0d", cycle, rowjob.load_slot, c);
      end else if (loading) begin
        load_count--;
        if (load_count <= 0) begin
          rowjob.load_done <= 1'b1;
          if (dec_blk[load_ctx] != null) begin
            dec_blk[load_ctx].loaded = 1;
            dec_blk[load_ctx].load_end_cycle = cycle;
          end
          loading = 0;
        end
      end

      // jobs in, results out in order
      if (rowjob.valid && rowjob.ready) begin
        c = int'(rowjob.ctx);
        b = dec_blk[c];
        if (loading && load_ctx != c) loads_beside_jobs++;
        check(!col_pending(c) && !(col_corr.valid && cd_ctx == c),
              "row job while its context's column corrections are pending");
        check_job(c, 1, rowjob.row, int'(rowjob.mode));
        check(b != null && int'(rowjob.slot) == b.slot, "row job slot");
        if (b != null) begin
          b.w.row_rule(rowjob.row, int'(rowjob.mode), rowjob.anchor, rowjob.judged,
                       int'(rowjob.stall_num), int'(rowjob.stall_col0), int'(rowjob.stall_col1),
                       failing, located, col, applied, ccols, cvals);
        end else begin
          failing = 0;
          located = 0;
          col = 0;
          ccols.delete();
          cvals.delete();
        end
        rp_row.push_back(rowjob.row);
        rp_ctx.push_back(c);
        rp_due.push_back(cycle + row_lat);
        rp_failing.push_back(failing);
        rp_located.push_back(located);
        rp_col.push_back(col);
        rp_ncorr.push_back(ccols.size());
        foreach (ccols[k]) begin
          rp_corr_col.push_back(ccols[k]);
          rp_corr_val.push_back(cvals[k]);
        end
      end

      if (row_corr.valid && row_corr.ready) begin
        void'(rc_row.pop_front());
        void'(rc_ctx.pop_front());
        void'(rc_col.pop_front());
        void'(rc_val.pop_front());
      end

      if (rp_row.size() > 0 && rp_due[0] <= cycle) begin
        c = rp_ctx[0];
        rowres.valid <= 1'b1;
        rowres.row <= row_t'(rp_row[0]);
        rowres.ctx <= ctx_t'(c);
        rowres.slot <= (dec_blk[c] != null) ? slot_t'(dec_blk[c].slot) : '0;
        rowres.failing <= rp_failing[0];
        rowres.located <= rp_located[0];
        rowres.col <= col_t'(rp_col[0]);
        rowres.applied <= (rp_ncorr[0] != 0);
        repeat (rp_ncorr[0]) begin
          rc_row.push_back(rp_row[0]);
          rc_ctx.push_back(c);
          rc_col.push_back(rp_corr_col.pop_front());
          rc_val.push_back(rp_corr_val.pop_front());
        end
        void'(rp_row.pop_front());
        void'(rp_ctx.pop_front());
        void'(rp_due.pop_front());
        void'(rp_failing.pop_front());
        void'(rp_located.pop_front());
        void'(rp_col.pop_front());
        void'(rp_ncorr.pop_front());
      end

      if (rc_row.size() > 0) begin
        c = rc_ctx[0];
        row_corr.valid <= 1'b1;
        row_corr.slot  <= (dec_blk[c] != null) ? slot_t'(dec_blk[c].slot) : '0;
        row_corr.ctx   <= ctx_t'(c);
        row_corr.row   <= row_t'(rc_row[0]);
        row_corr.col   <= col_t'(rc_col[0]);
        row_corr.value <= rc_val[0];
      end else begin
        row_corr.valid <= 1'b0;
      end

      rowjob.ready <= chance(p_rowjob) && (rc_row.size() < 8);
      // An idle context's map is not read, so only busy contexts pay for the row scan.
      for (int i = 0; i < NUM_CTX; i++) begin
        if (ctx.active[i] && dec_blk[i] != null) rowres.row_nz[i] <= dec_blk[i].w.row_nz_map();
      end
    end
  end

  // The tests write FLAG_LIMIT only while a block is in the decoder or while no decode can start,
  // so the value last seen with a context inactive is the one in force at its decode start.
  int limit_idle[NUM_CTX] = '{default: FLAG_LIMIT_DEFAULT};

  bit flag_active_last[NUM_CTX];

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!ctx.active[c]) limit_idle[c] = int'(cfg.flag_limit);
      if (rst_n && ctx.active[c] && flag_active_last[c] &&
          !(rowjob.load_start && int'(rowjob.load_ctx) == c) &&
          dec_blk[c] != null && dec_blk[c].ctx_seen && dec_blk[c].dec_ctx == c &&
          slot_blk[ctx.slot[c]] == dec_blk[c] && dec_blk[c].load_cycle >= dec_blk[c].take_cycle) begin
        check(int'(ctx.flag_limit[c]) == dec_blk[c].exp_limit &&
              ctx.flags_en[c] == dec_blk[c].exp_flags_en, $sformatf(
              "block %0d: flag context changed during the decode", dec_blk[c].number));
      end
      flag_active_last[c] = ctx.active[c];
    end
  end

  // result counting for the boundary check
  always @(posedge clk) begin
    if (rst_n) begin
      if (verdict.valid) note_result(int'(verdict.ctx));
      if (rowres.valid) note_result(int'(rowres.ctx));
    end
  end

  // ------------------------------------------------------------------ buffer

  // each slot stays busy for buf_lat cycles after its last correction
  longint buf_due[NUM_SLOTS];
  int trail_starts = 0;
  bit trail_ctx_last[NUM_CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      bufstat.slot_idle <= '1;
      foreach (buf_due[s]) buf_due[s] = 0;
      foreach (trail_ctx_last[c]) trail_ctx_last[c] = 0;
    end else begin
      if (col_corr.valid && col_corr.ready && cycle + buf_lat > buf_due[col_corr.slot]) begin
        buf_due[col_corr.slot] = cycle + buf_lat;
      end
      if (row_corr.valid && row_corr.ready && cycle + buf_lat > buf_due[row_corr.slot]) begin
        buf_due[row_corr.slot] = cycle + buf_lat;
      end
      for (int s = 0; s < NUM_SLOTS; s++) bufstat.slot_idle[s] <= (cycle >= buf_due[s]);

      // count decode starts while another slot still has corrections in the buffer
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx.active[c] && !trail_ctx_last[c]) begin
          for (int s = 0; s < NUM_SLOTS; s++) begin
            if (s != int'(ctx.slot[c]) && cycle < buf_due[s]) begin
              trail_starts++;
              break;
            end
          end
        end
        trail_ctx_last[c] = ctx.active[c];
      end
    end
  end


  // ------------------------------------------------------------------ staging windows

  int releases = 0;
  int redecoded_events = 0;
  bit ctx_active_last[NUM_CTX];
  tblock ctx_blk_last[NUM_CTX];

  always @(posedge clk) begin
    tblock b;
    if (!rst_n) begin
      foreach (ctx_active_last[c]) ctx_active_last[c] = 0;
    end else begin
      // decode end of the block in each context
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_active_last[c] && !ctx.active[c] && dec_blk[c] != null) begin
          dec_blk[c].ended = 1;
          dec_blk[c].fin_cycle = cycle;
          if (verbose > 0) $display("[%0d] context %0d ends block %0d", cycle, c,
                                    dec_blk[c].number);
        end
        if (!ctx_active_last[c] && ctx.active[c]) begin
          b = slot_blk[ctx.slot[c]];
          check(b != null && b.closed, $sformatf("context %0d takes slot %0d without a block", c,
                ctx.slot[c]));
          if (b != null) begin
            b.take_cycle = cycle;
            if (verbose > 0) $display("[%0d] context %0d takes block %0d", cycle, c, b.number);
          end
        end
        ctx_active_last[c] = ctx.active[c];
      end

      // staged rows are given back once per eligible block
      if (slot.release_valid) begin
        b = slot_blk[slot.release_slot];
        check(b != null && b.eligible && !b.released && b.ended, $sformatf(
              "release of slot %0d", slot.release_slot));
        if (b != null) b.released = 1;
        releases++;
      end
      redecoded_events += stat.redecoded;
      if (verbose > 0 && stat.redecoded) $display("[%0d] redecoded event", cycle);

      // windows open only for eligible blocks, and never with HOLD = 0
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot.stage_open[s]) begin
          b = slot_blk[s];
          check(cfg.hold_cycles != 0, "staging window with HOLD = 0");
          check(b != null && b.closed && b.eligible && !b.released, $sformatf(
                "staging window of slot %0d", s));
          if (b != null) begin
            check(int'(slot.stage_block[s]) == b.number, "staging window block number");
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------ drain

  function automatic void compare_desc(string who, desc_t got, desc_t want);
    if (got == want) return;
    check(0, $sformatf(
          "%s: descriptor beat 0 %h expected %h, beat 1 %h expected %h",
          who,
          got[63:0],
          want[63:0],
          got[127:64],
          want[127:64]
          ));
    for (int beat = 2; beat < DESC_BEATS; beat++) begin
      if (got[beat*64+:64] != want[beat*64+:64]) begin
        check(
            0, $sformatf(
            "%s: descriptor beat %0d %h expected %h", who, beat, got[beat*64+:64], want[beat*64+:64]
            ));
      end
    end
  endfunction

  function automatic void take_desc(logic is_drop, slot_t desc_slot, desc_t d);
    exp_entry e;
    desc_t want;
    tblock b;
    int count;
    if (exp_q.size() == 0) begin
      check(0, "descriptor with nothing expected");
      return;
    end
    e = exp_q[0];
    handed_drop_cols = e.drop ? 0 : e.b.drop_count();
    if (e.drop) begin
      check(is_drop, "expected a drop record");
      count = d[DB_COUNT_LSB+:16];
      want = '0;
      want[DB_BLOCK_LSB+:16] = 16'(e.numbers[0]);
      want[DB_REREAD] = 1'b1;
      want[DB_DROPPED] = 1'b1;
      want[DB_COUNT_LSB+:16] = 16'(e.numbers.size());
      compare_desc("drop record", d, want);
      void'(exp_q.pop_front());
      if (verbose > 0) $display("[%0d] drain drop record %0d x %0d", cycle, e.numbers[0], count);
    end else begin
      b = e.b;
      check(!is_drop, $sformatf("block %0d: got a drop record", b.number));
      check(int'(desc_slot) == b.slot, $sformatf("block %0d: descriptor slot", b.number));
      check(cycle >= b.buf_done_cycle, $sformatf(
            "block %0d: handed before corrections drained", b.number));
      b.exp_retained = 0;
      want = maker::expected_desc(b);
      b.exp_retained = (want[DB_FAILED] || want[DB_REREAD]) && cfg.retain_enable && !tb_keep && !cfg.mode_pending;
      if (b.exp_retained) begin
        tb_keep = 1;
        tb_keep_slot = b.slot;
        tb_keep_blk = b;
        if (verbose > 0) $display("[%0d] retain block %0d slot %0d", cycle, b.number, b.slot);
      end
      want = maker::expected_desc(b);
      compare_desc($sformatf("block %0d", b.number), d, want);
      check(!b.eligible || b.released, $sformatf("block %0d: staged rows never released",
                                                  b.number));
      check(!b.must_hold || b.window_closed, $sformatf("block %0d: handed while held", b.number));
      if (!b.undecoded) begin
        check(b.jobs_seen == b.exp_kind.size(), $sformatf(
              "block %0d: %0d jobs, expected %0d", b.number, b.jobs_seen, b.exp_kind.size()));
        check(b.results_seen == b.jobs_seen, $sformatf(
              "block %0d: %0d results for %0d jobs", b.number, b.results_seen, b.jobs_seen));
        check(b.w.same_bytes(b.m.w), $sformatf(
              "block %0d: block content differs from the model", b.number));
      end
      if (b.m.early && b.early_preempt) tb_preempt++;
      if (b.m.early && b.early_deadline) tb_deadline++;
      b.received = 1;
      void'(exp_q.pop_front());
      if (verbose > 0) $display("[%0d] drain %s", cycle, b.summary());
    end
  endfunction

  int free_slot_q[$];
  longint free_due_q[$];
  bit handed_last;
  desc_t handed_desc;
  int handed_drop_cols;
  int records_with_drops = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc.ready <= 1'b0;
      desc.free_valid <= 1'b0;
      desc.free_slot <= '0;
      free_slot_q.delete();
      free_due_q.delete();
      handed_last = 0;
    end else begin
      desc.free_valid <= 1'b0;

      // record of the descriptor handed last cycle
      if (handed_last) begin
        check(stat.rec_valid && stat.rec == handed_desc[127:0], "status record");
        check_value(stat.rec_drop_cols, handed_drop_cols, "status record dropped columns");
        if (handed_drop_cols != 0) records_with_drops++;
      end else begin
        check(!stat.rec_valid, "status record without a descriptor");
      end
      handed_last = 0;

      // the spill record enters the queue at the first free entry
      if (spill_pending && exp_q.size() - 1 < QUEUE_ENTRIES) begin
        spill_pending = 0;
        drop_open = spill_open;
        if (verbose > 0) $display("[%0d] spill record queued", cycle);
      end

      if (desc.valid && desc.is_drop) begin
        check(!(exp_q.size() == 1 && exp_q[0].drop && (drop_open || spill_pending)),
              "open drop record handed on");
      end
      if (desc.valid && desc.ready) begin
        if (desc_allow > 0) desc_allow--;
        take_desc(desc.is_drop, desc.slot, desc.desc);
        handed_last = 1;
        handed_desc = desc.desc;
        if (!desc.is_drop) begin
          free_slot_q.push_back(desc.slot);
          free_due_q.push_back(cycle + $urandom_range(free_lat));
        end
      end
      desc.ready <= (desc_allow != 0) && chance(p_desc);

      if (!host_hold && free_slot_q.size() > 0 && free_due_q[0] <= cycle) begin
        desc.free_valid <= 1'b1;
        desc.free_slot  <= slot_t'(free_slot_q[0]);
        slot_blk[free_slot_q[0]] = null;
        void'(free_slot_q.pop_front());
        void'(free_due_q.pop_front());
      end
    end
  end

  // ------------------------------------------------------------------ register events

  always @(posedge clk) begin
    if (rst_n) begin
      st_row_corr += stat.row_corr_num;
      st_col_corr += stat.col_corr_num;
      st_drops += stat.drop_block;
      st_preempt += stat.preempt;
      st_deadline += stat.deadline;
      st_erase_off += stat.erase_off;
    end
  end

  // ------------------------------------------------------------------ test helpers

  // the block is bound to a context now
  function automatic bit decoding(tblock b);
    if (b == null) return 0;
    for (int c = 0; c < NUM_CTX; c++) if (ctx.active[c] && dec_blk[c] == b) return 1;
    return 0;
  endfunction

  task automatic clear_tb();
    for (int s = 0; s < NUM_SLOTS; s++) slot_blk[s] = null;
    foreach (dec_blk[c]) dec_blk[c] = null;
    exp_q.delete();
    drop_open = 0;
    spill_pending = 0;
    spill_open = 0;
    pass_blk  = null;
    tb_keep = 0;
    tb_keep_slot = -1;
    tb_keep_blk = null;
    accum_clear();
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    slot.alloc = 1'b0;
    slot.drop = 1'b0;
    slot.close_valid = 1'b0;
    slot.closing = '0;
    slot.newest_valid = 1'b0;
    clear_tb();
    repeat (cycles) @(negedge clk);
    clear_tb();
    tb_row_corr = 0;
    tb_col_corr = 0;
    tb_drops = 0;
    tb_preempt = 0;
    tb_deadline = 0;
    tb_erase_off = 0;
    st_row_corr = 0;
    st_col_corr = 0;
    st_drops = 0;
    st_preempt = 0;
    st_deadline = 0;
    st_erase_off = 0;
    rst_n = 1'b1;
  endtask

  task automatic default_knobs();
    p_start = 100;
    p_colreq = 100;
    p_rowjob = 100;
    p_desc = 100;
    p_col_corr = 100;
    p_row_corr = 100;
    pass_lat = 200;
    load_lat = 40;
    col_lat = 4;
    col_jitter = 0;
    row_lat = 4;
    upd_lat = 3;
    buf_lat = 10;
    free_lat = 20;
    reorder = 0;
    host_hold = 0;
    desc_allow = -1;
    cfg.cap = 10'(CAP_DEFAULT);
    cfg.vote_thr = 9'(VOTE_DEFAULT);
    cfg.deadline = '0;
    cfg.hold_cycles = '0;
    cfg.mode_pending = 1'b0;
    cfg.flag_limit = flag_limit_t'(FLAG_LIMIT_DEFAULT);
    p_drop = 70;
    flag_density = 20;
    drop_when_off = 0;
    repass_junk = 0;
    p_accum = 0;
    p_accum_fallback = 10;
    accum_wait_max = 400;
    handover_lat = 176;
    close_lag = 7;
    set_contexts(contexts_default);
  endtask

  task automatic set_contexts(int count);
    contexts = count;
    cfg.two_contexts = (count == 2);
  endtask

  task automatic random_knobs();
    p_start = $urandom_range(100, 20);
    p_colreq = $urandom_range(100, 20);
    p_rowjob = $urandom_range(100, 20);
    p_desc = $urandom_range(100, 20);
    p_col_corr = $urandom_range(100, 30);
    p_row_corr = $urandom_range(100, 30);
    pass_lat = $urandom_range(400, 20);
    load_lat = $urandom_range(300, 2);
    col_lat = $urandom_range(40, 0);
    col_jitter = $urandom_range(20, 0);
    row_lat = $urandom_range(8, 1);
    upd_lat = $urandom_range(8, 1);
    buf_lat = $urandom_range(60, 0);
    free_lat = $urandom_range(200, 0);
    reorder = chance(50);
    cfg.flag_limit = flag_rng::chance(15) ? '0 : flag_limit_t'(flag_rng::range(FLAG_LIMIT_MAX, 1));
    p_drop = flag_rng::range(100);
    flag_density = flag_rng::range(100);
    repass_junk = flag_rng::chance(50);
    p_accum = acc_chance(30) ? 0 : (acc_chance(50) ? 100 : 50);
    accum_wait_max = acc_range(600);
    handover_lat = acc_range(220, 150);
    close_lag = lag_range(1) ? lag_range(9, 2) : lag_range(80, 2);
  endtask

  task automatic begin_test(string name);
    tb_row_corr = 0;
    tb_col_corr = 0;
    tb_drops = 0;
    tb_preempt = 0;
    tb_deadline = 0;
    tb_erase_off = 0;
    st_row_corr = 0;
    st_col_corr = 0;
    st_drops = 0;
    st_preempt = 0;
    st_deadline = 0;
    st_erase_off = 0;
    tb_overlap = 0;
    st_overlap = 0;
    case_begin({name, case_suffix});
  endtask

  task automatic end_test();
    check_value(st_row_corr, tb_row_corr, "row correction count");
    check_value(st_col_corr, tb_col_corr, "column correction count");
    check_value(st_drops, tb_drops, "drop events");
    check_value(st_preempt, tb_preempt, "preempt events");
    check_value(st_deadline, tb_deadline, "deadline events");
    check_value(st_erase_off, tb_erase_off, "erase_off events");
    check_value(st_overlap, tb_overlap, "overlap events");
    $display("  events: %0d row corrections, %0d column corrections", st_row_corr, st_col_corr);
    $display("  events: %0d drops, %0d preempts, %0d deadlines", st_drops, st_preempt, st_deadline);
    case_end();
  endtask

  // wait until every expected descriptor left and every slot is free again
  task automatic wait_drained(longint limit);
    longint start = cycle;
    while (!(exp_q.size() == 0 && free_slot_q.size() == 0 && stat.idle)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        check(0, $sformatf("timeout: %0d descriptors outstanding, idle %0d", exp_q.size(), stat.idle
              ));
        if (exp_q.size() > 0 && !exp_q[0].drop) begin
          $display("  head block %0d jobs %0d/%0d results %0d", exp_q[0].b.number,
                   exp_q[0].b.jobs_seen, exp_q[0].b.exp_kind.size(), exp_q[0].b.results_seen);
        end
        return;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic run_block(tblock b, int gap);
    open_blk(b);
    repeat (gap) @(negedge clk);
    close_blk(b);
  endtask

  // wait until the block issues a job of the given pass
  task automatic wait_pass(tblock b, int pass_index);
    longint start = cycle;
    forever begin
      @(negedge clk);
      if (b.last_pass >= pass_index) return;
      if (cycle - start > 400000 || b.received) begin
        check(0, $sformatf("block %0d never ran pass %0d", b.number, pass_index));
        return;
      end
    end
  endtask

  // wait for the next job of the block, or give up
  task automatic wait_next_job(tblock b, int limit, output int pass_index);
    int seen = b.jobs_seen;
    pass_index = -1;
    repeat (limit) begin
      @(negedge clk);
      if (b.received) return;
      if (b.jobs_seen > seen) begin
        pass_index = b.last_pass;
        return;
      end
    end
  endtask

  function automatic void mark_early(tblock b, int pass_index, bit preempt);
    kind_e kind;
    if (pass_index < 0) begin
      b.early_from = 1;
    end else begin
      kind = b.m.trace[pass_index].kind;
      b.early_from = (kind == K_COL || kind == K_ROW) ? b.m.trace[pass_index].h_at :
          b.m.trace[pass_index].h_at + 1;
    end
    if (preempt) b.early_preempt = 1;
    else b.early_deadline = 1;
    b.expect_run();
    if (verbose > 0) $display("[%0d] early end from h %0d: %s", cycle, b.early_from, b.summary());
  endfunction

  // keep looking for a pattern until the model shows the wanted behaviour
  function automatic tblock find_block(want_e want);
    tblock b;
    b = maker::find(want, int'(cfg.cap), int'(cfg.vote_thr));
    check(b != null, $sformatf("no pattern found for %s", want.name()));
    if (b == null) b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
    return b;
  endfunction

  // ------------------------------------------------------------------ tests

  // Hand-overs far shorter than the row table load, so each decode waits for its load. The
  // job monitor checks every job against the load and the pass. Four blocks at a time leave
  // two slots free, so that no decode is preempted.
  task automatic test_accum_handover();
    tblock b[$];
    int short_passes;
    begin_test("accum_handover_before_load");
    default_knobs();
    pass_lat = 2834;
    load_lat = 300;
    p_accum = 100;
    p_accum_fallback = 0;
    accum_wait_max = 0;
    for (int i = 0; i < 8; i++) begin
      while (free_count() < 3) @(negedge clk);
      b.push_back(maker::make_block(maker::next_number(), '0, '0, 0, (i % 3) * 8, 1));
      run_block(b[$], 5);
      repeat (20) @(negedge clk);
    end
    wait_drained(400000);
    short_passes = 0;
    foreach (b[i]) begin
      check(b[i].accumulated, $sformatf("block %0d not handed over", b[i].number));
      check(b[i].pass_end_cycle - b[i].pass_start_cycle <= handover_lat + 2, $sformatf(
            "block %0d: pass of %0d cycles", b[i].number,
            b[i].pass_end_cycle - b[i].pass_start_cycle));
      if (b[i].load_end_cycle > b[i].pass_end_cycle) short_passes++;
    end
    $display("  %0d of %0d hand-overs ended before their row table load", short_passes, b.size());
    check(short_passes == b.size(), "a hand-over outlasted its row table load");
    end_test();
  endtask

  // A block that still accumulates holds back the first pass of every block behind it.
  task automatic test_accum_pending();
    tblock a;
    tblock c;
    tblock d;
    longint release_cycle;
    begin_test("accum_pending_holds_next_pass");
    default_knobs();
    pass_lat = 400;
    load_lat = 100;
    p_accum = 100;
    p_accum_fallback = 0;
    a = maker::make_block(maker::next_number(), '0, '0, 0, 8, 1);
    open_blk(a);
    p_accum = 0;
    c = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
    open_blk(c);
    acc_release[a.slot] = 64'h7fff_ffff_ffff;
    close_blk(a);
    close_blk(c);
    repeat (3000) @(negedge clk);
    check(acc_pending[a.slot], "the accumulating block left pending");
    check(a.pass_start_cycle < 0 && c.pass_start_cycle < 0,
          "a first pass started while the oldest closed block accumulates");
    release_cycle = cycle;
    acc_release[a.slot] = cycle;

    // a block that falls back takes a full pass
    p_accum = 100;
    p_accum_fallback = 100;
    accum_wait_max = 50;
    d = maker::make_block(maker::next_number(), '0, '0, 0, 4, 1);
    run_block(d, 5);
    wait_drained(400000);
    check(a.accumulated && a.pass_start_cycle > release_cycle, $sformatf(
          "block %0d: hand-over %0d started at %0d, released at %0d", a.number, a.accumulated,
          a.pass_start_cycle, release_cycle));
    check(!c.accumulated && c.pass_start_cycle > a.pass_start_cycle,
          "the block behind took its full pass after the hand-over");
    check(!d.accumulated, "a block that fell back was handed over");
    $display("  first passes held %0d cycles behind an accumulating block", accum_held_cycles);
    end_test();
  endtask

  // A held block whose first pass was a hand-over keeps ACCUMULATED through its re-decode.
  task automatic test_accum_redecode();
    int n;
    tblock a;
    tblock c;
    begin_test("accum_redecode_keeps_bit");
    default_knobs();
    cfg.hold_cycles = 24'd1000000;
    p_accum = 100;
    p_accum_fallback = 0;
    accum_wait_max = 100;
    n = maker::next_number();
    a = make_failed(n);
    a.must_hold = 1;
    run_block(a, 3);
    wait_ended(a, 400000);
    check_held(a, "accumulated block");
    p_accum = 0;
    c = maker::make_block(n + 4, '0, '0, 0, 4, 1);
    a.window_closed = 1;
    run_block(c, 3);
    wait_drained(800000);
    check(a.accumulated && a.redecoded, "accumulated block decoded again");
    check(!c.accumulated, "block without an accumulator handed over");
    $display("  %0d hand-overs and %0d fallbacks so far", handovers, accum_fallbacks);
    end_test();
  endtask

  task automatic test_clean();
    tblock b;
    begin_test("clean_block");
    default_knobs();
    b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
    run_block(b, 5);
    wait_drained(100000);
    check(b.m.h == 2 && b.m.clean && b.exp_kind.size() == 0, "model: clean block not h 2");
    end_test();
  endtask

  task automatic test_errors();
    tblock b;
    begin_test("random_errors");
    for (int i = 0; i < 6; i++) begin
      default_knobs();
      if (i >= 3) random_knobs();
      b = maker::make_block(maker::next_number(), '0, '0, 0, $urandom_range(60, 1), chance(50));
      run_block(b, $urandom_range(20));
      wait_drained(400000);
    end
    end_test();
  endtask

  task automatic test_erasures();
    tblock b;
    bit [31:0] dead;
    begin_test("erased_rows");
    for (int tracks = 1; tracks <= 4; tracks++) begin
      default_knobs();
      if (tracks >= 3) random_knobs();
      dead = maker::random_tracks(tracks);
      b = maker::make_block(maker::next_number(), dead, dead, 0, $urandom_range(30, 5), 1);
      run_block(b, 3);
      wait_drained(400000);
      check(b.eps == 8 * tracks, "erased row count");
    end

    // missing rows alone, and with a dead track
    default_knobs();
    b = maker::make_block(maker::next_number(), '0, '0, $urandom_range(24, 3), 10, 1);
    run_block(b, 3);
    wait_drained(400000);
    dead = maker::random_tracks(2);
    b = maker::make_block(maker::next_number(), dead, dead, 16, 10, 0);
    run_block(b, 3);
    wait_drained(400000);

    // four masked tracks that carry no errors: zero columns must not anchor
    b = maker::make_block(maker::next_number(), '0, maker::random_tracks(4), 0, 12, 1);
    run_block(b, 3);
    wait_drained(400000);

    // four tracks as missing rows and track rows mixed, eps exactly 32
    dead = maker::random_tracks(3);
    b = maker::make_block(maker::next_number(), dead, dead, 8, 20, 1);
    while (b.eps != MAX_ERASED) b = maker::make_block(maker::next_number(), dead, dead, 8, 20, 1);
    run_block(b, 3);
    wait_drained(400000);
    end_test();
  endtask

  task automatic test_undecoded();
    tblock b;
    bit [31:0] dead;
    begin_test("undecoded_and_erase_off");
    default_knobs();
    dead = maker::random_tracks(4);
    b = maker::make_block(maker::next_number(), dead, dead, 3, 5, 1);
    while (b.eps <= MAX_ERASED) b = maker::make_block(maker::next_number(), dead, dead, 3, 5, 1);
    run_block(b, 3);
    wait_drained(100000);
    b = maker::make_block(maker::next_number(), '0, '0, 40, 5, 1);
    run_block(b, 3);
    wait_drained(100000);

    // five dead tracks turn track erasures off
    dead = maker::random_tracks(5);
    b = maker::make_block(maker::next_number(), dead, dead, 0, 5, 1);
    run_block(b, 3);
    wait_drained(400000);
    b = maker::make_block(maker::next_number(), '0, maker::random_tracks(6), 4, 5, 1);
    run_block(b, 3);
    wait_drained(400000);
    end_test();
  endtask

  task automatic test_post();
    tblock b;
    begin_test("post_processing");
    default_knobs();
    b = find_block(WANT_VOTE_FORCE);
    run_block(b, 3);
    wait_drained(400000);
    $display("  vote and force: %s", b.summary());

    b = find_block(WANT_STALL);
    run_block(b, 3);
    wait_drained(400000);
    $display("  stall: %s", b.summary());

    // one-column and two-column stalls explicitly
    for (int i = 0; i < 4; i++) begin
      random_knobs();
      b = maker::make_stall1(maker::next_number(), $urandom_range(174), $urandom_range(30, 17), 0);
      run_block(b, 3);
      wait_drained(400000);
      b = maker::make_stall2(
          maker::next_number(),
          $urandom_range(
              80
          ),
          $urandom_range(
              174, 90
          ),
          $urandom_range(
              20, 5
          ),
          maker::random_tracks(
              i)
      );
      run_block(b, 3);
      wait_drained(400000);
    end

    // a judged column that stays failing keeps its anchor released
    default_knobs();
    cfg.vote_thr = 9'd10;
    b = find_block(WANT_RELEASED);
    run_block(b, 3);
    wait_drained(400000);
    $display("  released anchor: %s", b.summary());

    // lower vote threshold
    default_knobs();
    cfg.vote_thr = 9'd12;
    b = maker::make_stall1(maker::next_number(), $urandom_range(174), 20, 0);
    run_block(b, 3);
    wait_drained(400000);
    $display("  vote threshold 12: %s", b.summary());
    end_test();
  endtask

  // long decodes whose later passes work from the lists
  task automatic test_deep();
    tblock b;
    begin_test("list_passes");
    for (int i = 0; i < 6; i++) begin
      default_knobs();
      if (i >= 2) random_knobs();
      b = find_block(WANT_DEEP);
      run_block(b, 3);
      wait_drained(800000);
      $display("  %s", b.summary());
    end
    end_test();
  endtask

  // DR3: post-processing after a column pass that converged is followed by a column pass
  task automatic test_dr3();
    tblock b;
    begin_test("dr3_next_pass_after_post");
    default_knobs();
    b = find_block(WANT_PP_AFTER_COL);
    run_block(b, 3);
    wait_drained(400000);
    $display("  %s", b.summary());
    end_test();
  endtask

  // DR7: cap 2 and 3 with a vote pending at h = 2
  task automatic test_dr7_cap();
    tblock b;
    tblock twin;
    begin_test("dr7_cap_with_pending_vote");
    for (int cap = 2; cap <= 3; cap++) begin
      default_knobs();
      b = find_block(WANT_VOTE_FORCE);
      cfg.cap = 10'(cap);
      run_block(b, 3);
      wait_drained(400000);
      check(b.m.cap_hit && b.m.h == cap, $sformatf("model: cap %0d not hit", cap));
      check((cap == 2) == (b.m.pp == 0), "model: post-processing below the cap only");
      $display("  cap %0d: %s", cap, b.summary());
    end
    cfg.cap = 10'(CAP_DEFAULT);
    end_test();
  endtask

  // early end by preemption or deadline while a pass of each kind runs
  task automatic early_case(kind_e kind, bit preempt, bit at_load, int cap);
    tblock a;
    tblock others[$];
    tblock extra;
    int pass_index;
    want_e want;
    default_knobs();
    cfg.cap  = 10'(cap);
    p_colreq = 60;
    col_lat  = 10;
    case (kind)
      K_VOTE, K_FORCE: want = WANT_VOTE_FORCE;
      K_STALL: want = WANT_STALL;
      K_ROW: want = WANT_ROWS;
      default: want = WANT_MULTI_PASS;
    endcase
    a = find_block(want);
    run_block(a, 2);
    if (preempt) begin
      // four more blocks leave one slot free
      for (int i = 0; i < 4; i++) begin
        extra = maker::make_block(maker::next_number(), '0, '0, 0, $urandom_range(8), 1);
        others.push_back(extra);
        run_block(extra, 2);
      end
      check(free_count() == 1, "preempt setup: one free slot");
    end
    if (at_load) begin
      while (!decoding(a)) @(negedge clk);
      pass_index = -1;
    end else begin
      pass_index = maker::pick_pass(a, kind, (kind == K_COL) ? 2 : 0);
      check(pass_index >= 0, $sformatf("block %0d has no %s pass with jobs", a.number, kind.name()
            ));
      wait_pass(a, pass_index);
    end
    if (preempt) begin
      mark_early(a, pass_index, 1);
      extra = maker::make_block(maker::next_number(), '0, '0, 0, 3, 1);
      others.push_back(extra);
      open_blk(extra);
      close_blk(extra);
    end else begin
      mark_early(a, pass_index, 0);
      cfg.deadline = 24'd1;
      repeat (3) @(negedge clk);
      cfg.deadline = '0;
    end
    wait_drained(600000);
    $display("  %s %s cap %0d: %s", preempt ? "preempt" : "deadline",
             at_load ? "LOAD" : kind.name(), cap, a.summary());
    if (cap < CAP_DEFAULT)
      check(a.m.early && !a.m.cap_hit && a.m.h == cap, "model: early end ahead of the cap");
    cfg.cap = 10'(CAP_DEFAULT);
  endtask

  // The last two cases meet the cap at the pass that takes the early end (DR7).
  task automatic test_early();
    kind_e kinds[13] = '{
        K_COL,
        K_COL,
        K_ROW,
        K_VOTE,
        K_FORCE,
        K_STALL,
        K_COL,
        K_ROW,
        K_VOTE,
        K_FORCE,
        K_STALL,
        K_ROW,
        K_FORCE
    };
    bit preempt[13] = '{1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 1, 0};
    int caps[13] = '{350, 350, 350, 350, 350, 350, 350, 350, 350, 350, 350, 2, 3};
    begin_test("early_end_per_pass_type");
    foreach (kinds[i]) early_case(kinds[i], preempt[i], i == 0, caps[i]);
    end_test();
  endtask

  // a deadline set before decode start ends a long first column pass
  task automatic test_deadline();
    tblock b;
    bit [31:0] dead;
    begin_test("deadline_counter");
    default_knobs();
    dead = maker::random_tracks(4);
    b = maker::make_block(maker::next_number(), dead, dead, 0, 0, 1);
    cfg.deadline = 24'd400;
    b.early_deadline = 1;
    b.early_from = 1;
    run_block(b, 3);
    wait_drained(400000);
    check(b.m.h == 1 && b.m.early, "model: deadline block not ended at h 1");

    // the default deadline never fires on a normal decode
    cfg.deadline = 24'(DEADLINE_DEFAULT);
    b = maker::make_block(maker::next_number(), maker::random_tracks(4), '0, 0, 20, 1);
    run_block(b, 3);
    wait_drained(400000);
    cfg.deadline = '0;
    end_test();
  endtask

  // A block whose deadline passes while it waits for the decoder still gets its first column
  // pass and ends after it, because the count runs from the end of its own syndrome pass. The
  // second block converges in a few hundred cycles, so counted from its decode start it would
  // end clean without DEADLINE.
  task automatic test_deadline_wait();
    tblock a;
    tblock b;
    bit [31:0] dead;
    begin_test("deadline_while_waiting");
    default_knobs();
    col_lat = 40;
    cfg.deadline = 24'd1000;
    dead = maker::random_tracks(4);
    a = maker::make_block(maker::next_number(), dead, dead, 0, 0, 1);
    a.early_deadline = 1;
    a.early_from = 1;
    b = maker::make_block(maker::next_number(), '0, '0, 0, 6, 1);
    b.early_deadline = 1;
    b.early_from = 1;
    run_block(a, 3);
    run_block(b, 3);
    wait_drained(800000);
    check(a.m.h == 1 && a.m.early && b.m.h == 1 && b.m.early, "model: blocks not ended at h 1");
    check(b.first_col_cycle - b.close_cycle > 1000 + pass_lat, $sformatf(
          "block %0d waited only %0d cycles", b.number, b.first_col_cycle - b.close_cycle));
    $display("  block %0d closed at %0d, first column job at %0d: %s", b.number, b.close_cycle,
             b.first_col_cycle, b.summary());
    cfg.deadline = '0;
    end_test();
  endtask

  // DR8: host stalled, the oldest block is decoded, slots run out and drops merge
  task automatic test_dr8();
    tblock blocks[$];
    tblock b;
    begin_test("dr8_host_stall_and_drops");
    default_knobs();
    host_hold = 1;
    col_lat = 30;
    b = maker::make_block(maker::next_number(), '0, '0, 0, 10, 1);
    blocks.push_back(b);
    run_block(b, 2);
    while (!b.received) @(posedge clk);
    b = find_block(WANT_MULTI_PASS);
    blocks.push_back(b);
    run_block(b, 2);
    while (!decoding(b)) @(posedge clk);

    // four more slots: the last one goes while A waits for the host
    for (int i = 0; i < 4; i++) begin
      b = maker::make_block(maker::next_number(), '0, '0, 0, 4, 1);
      blocks.push_back(b);
      open_blk(b);
    end
    check(free_count() == 0, "dr8: every slot taken");
    check(!blocks[1].received, "dr8: second block still decoding at the last slot");

    // three drops share one record
    for (int i = 0; i < 3; i++) begin
      b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
      open_blk(b);
      check(b.dropped, "dr8: block dropped");
    end
    for (int i = 2; i < blocks.size(); i++) close_blk(blocks[i]);
    check(exp_q.size() > 0 && exp_q[$].drop && exp_q[$].numbers.size() == 3,
          "dr8: three drops in one record");

    // an open drop record waits at the head and keeps counting
    while (!(exp_q.size() == 1 && exp_q[0].drop)) @(negedge clk);
    repeat (30) @(negedge clk);
    check(!desc.valid, "dr8: open drop record handed on");
    b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
    open_blk(b);
    check(exp_q.size() == 1 && exp_q[0].numbers.size() == 4, "dr8: fourth drop joins the record");

    // a flush completes it, and the next drop starts a new record
    do_flush();
    while (exp_q.size() != 0) @(negedge clk);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
    open_blk(b);
    check(exp_q.size() == 1 && exp_q[0].numbers.size() == 1, "dr8: drop after a flush");
    repeat (30) @(negedge clk);
    check(!desc.valid, "dr8: second drop record handed on while open");

    // recovery: the first block with a slot completes the second record
    host_hold = 0;
    while (free_count() < 2) @(negedge clk);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 5, 1);
    run_block(b, 2);
    wait_drained(400000);
    check(st_preempt == 0, "dr8: nothing preempted");
    end_test();
  endtask

  // preemption when the decoding block is the oldest
  task automatic test_preempt_pipeline();
    tblock blocks[$];
    tblock b;
    int pass_index;
    begin_test("preempt_oldest_decoding");
    default_knobs();
    col_lat = 20;
    b = find_block(WANT_MULTI_PASS);
    blocks.push_back(b);
    run_block(b, 2);
    for (int i = 0; i < 4; i++) begin
      b = maker::make_block(maker::next_number(), maker::random_tracks($urandom_range(4)), '0, 0, 6,
                            1);
      blocks.push_back(b);
      run_block(b, 2);
    end
    pass_index = maker::pick_pass(blocks[0], K_COL, 2);
    wait_pass(blocks[0], pass_index);
    mark_early(blocks[0], pass_index, 1);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 6, 1);
    blocks.push_back(b);
    run_block(b, 2);

    // no slot left: the next block drops
    b = maker::make_block(maker::next_number(), '0, '0, 0, 6, 1);
    open_blk(b);
    check(b.dropped, "preempt: seventh block dropped");

    // the next block with a slot completes the drop record
    while (free_count() < 2) @(negedge clk);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 6, 1);
    run_block(b, 2);
    wait_drained(800000);
    end_test();
  endtask

  bit hold_stream = 0;

  // a stream of blocks with random content and timing
  task automatic stream(int num_blocks, bit allow_preempt);
    tblock open_list[$];
    tblock b;
    tblock oldest;
    int kind;
    int pass_index;
    for (int i = 0; i < num_blocks; i++) begin
      kind = $urandom_range(99);
      if (kind < 10) b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
      else if (kind < 35)
        b = maker::make_block(maker::next_number(), '0, '0, 0, $urandom_range(40, 1), chance(60));
      else if (kind < 60) begin
        bit [31:0] dead;
        dead = maker::random_tracks($urandom_range(4, 1));
        b = maker::make_block(maker::next_number(), dead, dead, $urandom_range(3),
                              $urandom_range(30), chance(70));
      end else if (kind < 68)
        b = maker::make_block(maker::next_number(), '0, '0, $urandom_range(30, 1), 8, 1);
      else if (kind < 76)
        b = maker::make_mis(maker::next_number(), $urandom_range(174), $urandom_range(24, 17));
      else if (kind < 84)
        b = maker::make_stall1(
            maker::next_number(), $urandom_range(174), $urandom_range(30, 17), $urandom_range(1)
        );
      else if (kind < 92)
        b = maker::make_stall2(
            maker::next_number(),
            $urandom_range(
                80
            ),
            $urandom_range(
                174, 90
            ),
            $urandom_range(
                22, 5
            ),
            '0
        );
      else if (kind < 96)
        b = maker::make_block(maker::next_number(), '0, '0, $urandom_range(60, 33), 4, 1);
      else if (kind < 98)
        b = maker::make_block(
            maker::next_number(), maker::random_tracks(5), maker::random_tracks(5), 0, 4, 1
        );
      else b = maker::make_block(maker::next_number(), '0, maker::random_tracks(4), 0, 10, 1);

      // never take the last slot unless the preemption can be placed exactly
      while (free_count() < 2) begin
        oldest = oldest_holder();
        if (allow_preempt && free_count() == 1 && decoding(oldest) && !oldest.received &&
            oldest.early_from == 0 && !oldest.undecoded &&
            chance(
                30
            )) begin
          wait_next_job(oldest, 3000, pass_index);
          if (pass_index >= 0 && free_count() == 1 && oldest_holder() == oldest &&
              free_slot_q.size() == 0) begin
            mark_early(oldest, pass_index, 1);
            break;
          end
        end
        @(negedge clk);
      end
      if (hold_stream && chance(60)) begin
        rmap_t rows = ~b.exact;
        for (int r = 0; r < ROWS; r++) if (rows[r] && chance(50)) rows[r] = 0;
        b.staged = rows;
      end
      open_blk(b);
      open_list.push_back(b);

      // at most two open blocks, closed oldest first
      if (open_list.size() == 2 || chance(40)) begin
        repeat ($urandom_range(30)) @(negedge clk);
        close_blk(open_list.pop_front());
      end
      repeat ($urandom_range(200)) @(negedge clk);
    end
    while (open_list.size() > 0) close_blk(open_list.pop_front());
  endtask

  // oldest block still holding a slot
  function automatic tblock oldest_holder();
    tblock best;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_blk[s] != null && (best == null || slot_blk[s].open_seq < best.open_seq)) begin
        best = slot_blk[s];
      end
    end
    return best;
  endfunction

  task automatic test_stream();
    begin_test("random_stream");
    for (int segment = 0; segment < 6; segment++) begin
      default_knobs();
      random_knobs();
      if (segment % 3 == 2) cfg.cap = 10'($urandom_range(8, 2));
      if (segment % 2 == 1) cfg.vote_thr = 9'($urandom_range(33, 8));
      stream(8, segment >= 2);
      wait_drained(2000000);
    end
    end_test();
  endtask

  // reset in mid-traffic, then a block opens in the first cycle after reset
  task automatic test_reset();
    tblock b;
    begin_test("reset_mid_traffic");
    default_knobs();
    random_knobs();
    fork
      stream(6, 0);
      begin
        repeat ($urandom_range(6000, 1500)) @(posedge clk);
      end
    join_any
    disable fork;
    do_reset(5);
    default_knobs();
    b = maker::make_block(maker::next_number(), '0, '0, 0, 12, 1);
    b.slot = 0;
    slot_blk[0] = b;
    begin
      exp_entry e = new();
      e.drop = 0;
      e.b = b;
      exp_q.push_back(e);
    end
    slot.alloc = 1'b1;
    slot.alloc_block = 16'(b.number);
    check(slot.free_ok && slot.free_slot == '0, "free slot 0 right after reset");
    @(negedge clk);
    slot.alloc = 1'b0;
    repeat (3) @(negedge clk);
    close_blk(b);
    wait_drained(400000);
    b = maker::make_block(maker::next_number(), maker::random_tracks(2), '0, 0, 12, 1);
    run_block(b, 2);
    wait_drained(400000);
    end_test();
  endtask

  // first two half-iterations of a four-dead-track block within 10,000 cycles of its last row
  task automatic test_throughput();
    tblock b;
    bit [31:0] dead;
    longint span;
    begin_test("throughput");
    default_knobs();
    pass_lat = BLOCK_WORDS;
    load_lat = 260;
    col_lat = 0;
    row_lat = 6;
    buf_lat = 4;
    free_lat = 0;
    cfg.deadline = 24'(DEADLINE_DEFAULT);
    for (int i = 0; i < 3; i++) begin
      dead = maker::random_tracks(4);
      b = maker::make_block(maker::next_number(), dead, dead, 0, 28, 1);
      run_block(b, 1);
      wait_drained(400000);
      span = b.row2_end_cycle - b.close_cycle;
      $display("  block %0d: half-iteration 2 ends %0d cycles after the close, h %0d", b.number,
               span, b.m.h);
      $display("  block %0d: %0d column jobs in %0d cycles", b.number, b.m.trace[0].jobs.size(),
               b.last_col_cycle - b.first_col_cycle + 1);
      check(b.row2_end_cycle > 0 && span <= 10000, "first two half-iterations over 10,000 cycles");
      check(b.last_col_cycle - b.first_col_cycle + 1 <= b.m.trace[0].jobs.size() + 2,
            "column requests not issued one per cycle");
    end
    cfg.deadline = '0;
    end_test();
  endtask


  // ------------------------------------------------------------------ holds and re-decodes

  // a decodable block whose decode ends failed, with good copies of its live failing rows
  function automatic tblock make_failed(int number);
    tblock b;
    bit [31:0] dead;
    for (int attempt = 0; attempt < 400; attempt++) begin
      dead = maker::random_tracks(4);
      b = maker::make_block(number, dead, dead, 0, 24, 0);
      b.cap = int'(cfg.cap);
      b.vote_thr = int'(cfg.vote_thr);
      b.expect_run();
      if (!b.m.clean) begin
        b.staged = ~b.exact & ~maker::track_rows(dead);
        return b;
      end
    end
    check(0, "no failing pattern found");
    return b;
  endfunction

  // a block with too many missing rows, some of which come back
  function automatic tblock make_undecoded(int number, int missing, int back);
    tblock b;
    rmap_t rows;
    b = maker::make_block(number, '0, '0, missing, 4, 1);
    rows = '0;
    for (int r = 0; r < ROWS && $countones(rows) < back; r++) if (!b.arrived[r]) rows[r] = 1;
    b.staged = rows;
    return b;
  endfunction

  task automatic wait_ended(tblock b, int limit);
    longint start = cycle;
    while (!b.ended) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        check(0, $sformatf("block %0d: decode never ended", b.number));
        return;
      end
    end
  endtask

  // the held block stays at the head and keeps its window
  task automatic check_held(tblock a, string what);
    repeat (40) @(negedge clk);
    check(exp_q.size() != 0 && !exp_q[0].drop && exp_q[0].b == a && !a.received,
          $sformatf("%s: block %0d not held at the head", what, a.number));
    check(slot.stage_open[a.slot], $sformatf("%s: window of block %0d closed", what, a.number));
    check(!a.released, $sformatf("%s: staged rows of block %0d released", what, a.number));
  endtask

  // wait, checking that a block's window stays as expected
  task automatic watch_window(tblock b, bit open, int cycles, string what);
    repeat (cycles) begin
      check(slot.stage_open[b.slot] == open && (!open || slot.stage_block[b.slot] == 16'(b.number)),
            $sformatf("%s: window of block %0d %0d, expected %0d", what, b.number,
                      slot.stage_open[b.slot], open));
      @(negedge clk);
    end
  endtask

  // The window opens in the cycle after the closing beat, however long the close walk takes,
  // and the close record neither opens a window nor opens a closed one again.
  task automatic test_hold_close();
    int n;
    tblock a;
    tblock b;
    tblock c;
    begin_test("hold_window_at_close");
    default_knobs();
    cfg.hold_cycles = 24'd1000000;

    // a close whose record comes 60 cycles later
    n = maker::next_number();
    a = maker::make_block(n, '0, '0, 0, 6, 1);
    open_blk(a);
    notice_blk(a);
    watch_window(a, 1, 60, "walk busy");
    report_blk(a);
    watch_window(a, 1, 4, "after the close record");
    wait_drained(400000);

    // a reposition closes two blocks with one beat
    a = maker::make_block(n + 1, '0, '0, 0, 6, 1);
    b = maker::make_block(n + 2, '0, '0, 0, 6, 1);
    open_blk(a);
    open_blk(b);
    @(negedge clk);
    a.closed = 1;
    b.closed = 1;
    a.eligible = 1;
    b.eligible = 1;
    slot.closing = (NUM_SLOTS'(1) << a.slot) | (NUM_SLOTS'(1) << b.slot);
    @(negedge clk);
    slot.closing = '0;
    check(slot.stage_open[a.slot] && slot.stage_open[b.slot], "windows of a reposition");
    c = maker::make_block((n + 65436) % 65536, '0, '0, 0, 6, 1);
    next_jump = 1;
    open_blk(c);
    watch_window(a, 1, 10, "reposition, older block");
    watch_window(b, 1, 1, "reposition, newer block");
    report_blk(a);
    report_blk(b);
    close_blk(c);
    wait_drained(400000);

    // a block four numbers ahead, opened while the walk is busy, closes the window for good
    n = maker::next_number();
    a = maker::make_block(n, '0, '0, 0, 6, 1);
    b = maker::make_block(n + 4, '0, '0, 0, 6, 1);
    open_blk(a);
    notice_blk(a);
    watch_window(a, 1, 3, "before the late point");
    open_blk(b);
    watch_window(a, 0, 10, "four numbers ahead");
    report_blk(a);
    watch_window(a, 0, 10, "late point, after the close record");
    close_blk(b);
    wait_drained(400000);

    // a flush while the walk is busy closes the window, and a block still filling gets none
    n = maker::next_number();
    a = maker::make_block(n, '0, '0, 0, 6, 1);
    b = maker::make_block(n + 1, '0, '0, 0, 6, 1);
    open_blk(a);
    open_blk(b);
    notice_blk(a);
    watch_window(a, 1, 3, "before the flush");
    do_flush();
    watch_window(a, 0, 5, "flush");
    report_blk(a);
    watch_window(a, 0, 5, "flush, after the close record");
    close_blk(b);
    check(!b.eligible, "flushed block eligible");
    watch_window(b, 0, 10, "flushed block");
    wait_drained(400000);
    check(a.released && !b.released, "releases after a flush");

    // a pending mode change while the walk is busy closes the window
    a = maker::make_block(maker::next_number(), '0, '0, 0, 6, 1);
    open_blk(a);
    notice_blk(a);
    @(negedge clk);
    cfg.mode_pending = 1'b1;
    @(negedge clk);
    watch_window(a, 0, 4, "mode change");
    cfg.mode_pending = 1'b0;
    report_blk(a);
    watch_window(a, 0, 5, "mode change, after the close record");
    wait_drained(400000);

    // HOLD is judged at the closing beat
    cfg.hold_cycles = '0;
    a = maker::make_block(maker::next_number(), '0, '0, 0, 6, 1);
    open_blk(a);
    notice_blk(a);
    cfg.hold_cycles = 24'd1000000;
    report_blk(a);
    watch_window(a, 0, 5, "HOLD set after the close");
    wait_drained(400000);
    check(!a.released, "release without a window");
    end_test();
  endtask

  task automatic test_hold_newest();
    int n;
    tblock a;
    tblock b[$];
    begin_test("hold_window_newest");
    default_knobs();
    cfg.hold_cycles = 24'd1000000;
    n = maker::next_number();
    a = make_failed(n);
    a.must_hold = 1;
    run_block(a, 3);
    repeat (4) @(negedge clk);
    check(slot.stage_open[a.slot] && slot.stage_block[a.slot] == 16'(n), "window open at close");

    // blocks behind the held block get their pass and decode
    b.push_back(maker::make_block(n + 1, '0, '0, 0, 8, 1));
    b.push_back(maker::make_block(n + 3, maker::random_tracks(2), '0, 0, 8, 1));
    foreach (b[i]) run_block(b[i], 3);
    wait_ended(a, 400000);
    foreach (b[i]) wait_ended(b[i], 400000);
    check_held(a, "three numbers ahead");
    foreach (b[i]) check(!b[i].received, "block behind the held block drained first");

    // a block four numbers ahead closes the window
    b.push_back(maker::make_block(n + 4, '0, '0, 0, 4, 1));
    a.window_closed = 1;
    run_block(b[$], 3);
    repeat (4) @(negedge clk);
    check(!slot.stage_open[a.slot], "window open four numbers ahead");
    wait_drained(800000);
    check(a.redecoded && a.replaced_count > 0, "block not decoded again");
    $display("  held block %0d: replaced %0d rows, %s", a.number, a.replaced_count, a.summary());
    end_test();
  endtask

  task automatic test_hold_flush();
    int n;
    tblock a;
    tblock b;
    tblock c;
    begin_test("hold_window_flush");
    default_knobs();
    cfg.hold_cycles = 24'd1000000;
    n = maker::next_number();
    a = make_undecoded(n, 40, 12);
    a.must_hold = 1;
    run_block(a, 3);
    b = maker::make_block(n + 1, '0, '0, 0, 12, 1);
    run_block(b, 3);
    wait_ended(a, 400000);
    wait_ended(b, 400000);
    check_held(a, "before the flush");

    // a block still filling at the flush never opens a window, and is not held
    c = make_undecoded(n + 2, 36, 4);
    open_blk(c);
    a.window_closed = 1;
    do_flush();
    repeat (3) @(negedge clk);
    check(!slot.stage_open[a.slot], "window open after a flush");
    close_blk(c);
    check(!c.eligible, "flushed block eligible");
    wait_drained(800000);
    check(a.redecoded && a.eps == 28 && !a.undecoded, "undecoded block not decoded again");
    check(!c.redecoded, "flushed block decoded again");
    $display("  held block %0d: replaced %0d rows, %s", a.number, a.replaced_count, a.summary());
    end_test();
  endtask

  task automatic test_hold_mode();
    int n;
    int passes;
    tblock a;
    tblock b;
    tblock c;
    begin_test("hold_window_mode_change");
    default_knobs();
    cfg.hold_cycles = 24'd1000000;
    n = maker::next_number();
    a = make_failed(n);
    a.staged = '0;
    a.must_hold = 1;
    run_block(a, 3);
    b = maker::make_block(n + 1, '0, '0, 0, 6, 1);
    run_block(b, 3);
    wait_ended(a, 400000);
    check_held(a, "before the mode change");

    // a pending mode change closes the window, and a block closing meanwhile opens none
    c = maker::make_block(n + 2, '0, '0, 0, 6, 1);
    open_blk(c);
    passes = redo_passes;
    a.window_closed = 1;
    @(negedge clk);
    cfg.mode_pending = 1'b1;
    close_blk(c);
    repeat (10) @(negedge clk);
    cfg.mode_pending = 1'b0;
    check(!c.eligible, "block closed during a mode change eligible");
    wait_drained(800000);
    check(redo_passes == passes + 1 && !a.redecoded && a.released,
          "re-pass with nothing replaced");
    end_test();
  endtask

  task automatic test_hold_timer();
    int n;
    longint span;
    tblock a;
    begin_test("hold_cycles_bound");
    default_knobs();
    cfg.hold_cycles = 24'd3000;
    n = maker::next_number();
    a = make_undecoded(n, 60, 5);
    a.must_hold = 1;
    run_block(a, 3);
    wait_ended(a, 400000);
    while (slot.stage_open[a.slot] && !a.received) @(negedge clk);
    a.window_closed = 1;
    span = cycle - a.fin_cycle;
    $display("  window closed %0d cycles after the decode ended, HOLD 3000", span);
    check(span >= 3000 && span <= 3010, "hold time");
    wait_drained(400000);
    check(a.redecoded && a.undecoded, "undecoded block decoded again once");
    end_test();
  endtask

  task automatic test_hold_slots();
    int n;
    tblock a;
    tblock b[$];
    begin_test("hold_window_full_slots");
    default_knobs();
    cfg.hold_cycles = 24'd1000000;
    n = maker::next_number();
    a = make_failed(n);
    a.must_hold = 1;
    run_block(a, 3);
    for (int i = 1; i <= 3; i++) begin
      b.push_back(maker::make_block(n + i, '0, '0, 0, 6, 1));
      run_block(b[$], 3);
    end
    wait_ended(a, 400000);
    check_held(a, "two slots free");

    // the fifth busy slot leaves one free and ends the hold
    b.push_back(maker::make_block(n + 3, '0, '0, 0, 6, 1));
    a.window_closed = 1;
    run_block(b[$], 3);
    repeat (4) @(negedge clk);
    check(!slot.stage_open[a.slot], "window open with one slot free");
    wait_drained(800000);
    check(a.redecoded, "block not decoded again");
    end_test();
  endtask

  // HOLD = 0 holds nothing, and clean or early ends give staged rows back at once
  task automatic test_hold_off();
    int passes;
    int released_before;
    tblock a;
    bit [31:0] dead;
    begin_test("hold_off_clean_early");
    default_knobs();
    passes = redo_passes;
    a = make_failed(maker::next_number());
    run_block(a, 3);
    wait_drained(400000);
    check(redo_passes == passes && !a.eligible, "HOLD = 0 held a block");

    cfg.hold_cycles = 24'd1000000;
    released_before = releases;
    a = maker::make_block(maker::next_number(), '0, '0, 0, 6, 1);
    run_block(a, 3);
    repeat (4) @(negedge clk);
    check(slot.stage_open[a.slot], "window closed before the decode ended");
    wait_drained(400000);
    check(releases == released_before + 1 && a.m.clean, "clean block released once");

    dead = maker::random_tracks(4);
    a = maker::make_block(maker::next_number(), dead, dead, 0, 0, 1);
    cfg.deadline = 24'd400;
    a.early_deadline = 1;
    a.early_from = 1;
    run_block(a, 3);
    wait_drained(400000);
    cfg.deadline = '0;
    check(redo_passes == passes && a.released, "early block held");
    end_test();
  endtask

  // a stream with holds, staged rows and random window closes
  task automatic test_hold_stream();
    int events_before;
    int redecodes_before;
    begin_test("hold_stream");
    events_before = redecoded_events;
    redecodes_before = redecodes;
    for (int segment = 0; segment < 4; segment++) begin
      default_knobs();
      random_knobs();
      cfg.hold_cycles = 24'($urandom_range(20000, 500));
      hold_stream = 1;
      stream(10, segment >= 2);
      hold_stream = 0;
      wait_drained(4000000);
    end
    $display("  %0d re-passes, %0d re-decodes, %0d redecoded events, %0d releases", redo_passes,
             redecodes, redecoded_events, releases);
    $display("  %0d first passes taken in a yield of a re-pass, %0d cycles of a pass waiting for a bank",
             yields, bank_waits);
    check(yields > 0 && bank_waits > 0, "no yield or no wait for a bank in the stream");
    // Earlier cases also count combines as re-decodes, so compare this case's share alone.
    check_value(redecoded_events - events_before, redecodes - redecodes_before,
                "redecoded events");
    end_test();
  endtask

  // Buffer corrections that trail each block's decode end by thousands of cycles. The decoder
  // takes the next block at once, and each slot's hand-off and re-pass wait for its own slot.
  task automatic test_trail();
    tblock b;
    int starts_before;
    begin_test("trailing_corrections");
    starts_before = trail_starts;
    for (int segment = 0; segment < 3; segment++) begin
      default_knobs();
      buf_lat = 3000;
      pass_lat = 60;
      free_lat = 0;
      for (int i = 0; i < 4; i++) begin
        b = maker::make_block(maker::next_number(), '0, '0, 0, $urandom_range(40, 10), 1);
        run_block(b, 2);
      end
      wait_drained(400000);
    end
    default_knobs();
    buf_lat = 2500;
    cfg.hold_cycles = 24'($urandom_range(4000, 500));
    hold_stream = 1;
    stream(8, 0);
    hold_stream = 0;
    wait_drained(4000000);
    cfg.hold_cycles = '0;
    $display("  %0d decode starts with another slot's corrections pending", trail_starts - starts_before);
    check(trail_starts - starts_before >= 3, "the decoder never took a block while corrections trailed");
    end_test();
  endtask

  // drop records after flushes with every slot held fill the order queue
  task automatic test_queue_full();
    tblock b;
    tblock held[$];
    begin_test("order_queue_full");
    default_knobs();
    desc_allow = 0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      b = maker::make_block(maker::next_number(), '0, '0, 0, 4, 1);
      held.push_back(b);
      run_block(b, 2);
      wait_ended(b, 400000);
    end

    // ten flush-separated drop records fill the queue, later drops share the spill record
    for (int i = 0; i < 13; i++) begin
      do_flush();
      b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
      open_blk(b);
      check(b.dropped, "block with every slot held not dropped");
    end
    check(exp_q.size() == QUEUE_ENTRIES + 1 && exp_q[$].numbers.size() == 3 && spill_pending,
          "three drops in the spill record");

    // one hand frees a slot, but the queue stays full, so the next block is dropped
    desc_allow = 1;
    while (free_count() == 0) @(negedge clk);
    repeat (4) @(negedge clk);
    check(!slot.free_ok, "free slot offered with the queue full");
    b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
    open_blk(b);
    check(b.dropped && !spill_pending && exp_q[$].numbers.size() == 4,
          "drop joins the queued spill record");
    do_flush();
    b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
    open_blk(b);
    check(b.dropped && spill_pending, "drop after a flush starts a new spill record");

    // the drain catches up, and the next block with a slot completes the last record
    desc_allow = -1;
    while (!(exp_q.size() == 1 && free_count() >= 2)) @(negedge clk);
    repeat (30) @(negedge clk);
    check(exp_q.size() == 1 && !desc.valid, "open drop record handed on");
    b = maker::make_block(maker::next_number(), '0, '0, 0, 4, 1);
    run_block(b, 2);
    wait_drained(400000);
    check(!b.dropped, "block after recovery dropped");
    end_test();
  endtask

  // ------------------------------------------------------------------ byte flags

  // a column that the model decodes in two or more column passes, or -1
  function automatic int repeated_column(tblock b);
    int passes[COLS];
    foreach (passes[c]) passes[c] = 0;
    foreach (b.m.trace[p]) begin
      if (b.m.trace[p].kind == K_COL) begin
        foreach (b.m.trace[p].jobs[j]) passes[b.m.trace[p].jobs[j]]++;
      end
    end
    foreach (passes[c]) if (passes[c] >= 2) return c;
    return -1;
  endfunction

  function automatic void preset_flags(tblock b, int flagged, cmap_t columns);
    b.flags_preset = 1;
    b.flagged = flagged;
    b.flag_cols = columns;
  endfunction

  // FLAG_LIMIT is sampled at decode start, and limit 0 or ERASE_OFF turn flags off
  task automatic test_flag_limit();
    tblock b;
    bit [31:0] dead;
    begin_test("flag_limit_sampling");
    default_knobs();
    p_drop = 100;

    // a limit written in mid-decode waits for the next decode
    cfg.flag_limit = 5'd7;
    dead = maker::random_tracks(4);
    b = maker::make_block(maker::next_number(), dead, dead, 0, 20, 1);
    run_block(b, 3);
    while (!decoding(b)) @(negedge clk);
    repeat ($urandom_range(200, 1)) @(negedge clk);
    cfg.flag_limit = 5'd0;
    wait_drained(400000);
    check(b.exp_limit == 7 && b.exp_flags_en && b.drop_count() > 0,
          "limit 7 block: flags not enabled for the whole decode");
    $display("  limit 7: %0d dropped columns, %0d flagged bytes", b.drop_count(), b.flagged);

    // limit 0 turns flags off, and drops reported all the same are not counted
    drop_when_off = 1;
    b = maker::make_block(maker::next_number(), dead, dead, 0, 20, 1);
    run_block(b, 3);
    wait_drained(400000);
    check(b.exp_limit == 0 && !b.exp_flags_en && b.dropped_seen != '0, "limit 0 block");

    // ERASE_OFF turns flags off at the highest limit
    cfg.flag_limit = flag_limit_t'(FLAG_LIMIT_MAX);
    dead = maker::random_tracks(5);
    b = maker::make_block(maker::next_number(), dead, dead, 0, 5, 1);
    run_block(b, 3);
    wait_drained(400000);
    check(b.erase_off && b.exp_limit == FLAG_LIMIT_MAX && !b.exp_flags_en &&
          b.dropped_seen != '0, "ERASE_OFF block");

    // the lowest limit enables flags
    drop_when_off = 0;
    cfg.flag_limit = 5'd1;
    b = maker::make_block(maker::next_number(), '0, '0, 0, 30, 0);
    run_block(b, 3);
    wait_drained(400000);
    check(b.exp_limit == 1 && b.exp_flags_en, "limit 1 block");
    end_test();
  endtask

  // distinct dropped columns, in the descriptor and the status record
  task automatic test_flag_drops();
    tblock b;
    bit [31:0] dead;
    int col;
    begin_test("dropped_columns");
    default_knobs();
    p_drop = 100;

    // one column dropped in several passes counts once
    col = -1;
    for (int attempt = 0; attempt < 20 && col < 0; attempt++) begin
      b = find_block(WANT_PP_AFTER_COL);
      col = repeated_column(b);
    end
    check(col >= 0, "no pattern decodes a column twice");
    if (col >= 0) begin
      cmap_t columns = '0;
      columns[col] = 1;
      preset_flags(b, 1234, columns);
      run_block(b, 3);
      wait_drained(400000);
      $display("  column %0d dropped %0d times: %s", col, b.drop_verdicts[col], b.summary());
      check(b.drop_verdicts[col] >= 2 && b.drop_count() == 1, "repeated drops of one column");
    end

    // every column dropped once, with the highest flagged-byte count
    dead = maker::random_tracks(4);
    b = maker::make_block(maker::next_number(), dead, dead, 0, 12, 1);
    preset_flags(b, 65535, '1);
    run_block(b, 3);
    wait_drained(400000);
    check(b.drop_count() == COLS, $sformatf("%0d dropped columns, expected all", b.drop_count()));

    // drops on part of the verdicts of part of the columns, over list passes
    p_drop = 50;
    b = find_block(WANT_DEEP);
    preset_flags(b, flag_rng::flagged(), flag_rng::columns(30));
    run_block(b, 3);
    wait_drained(800000);
    $display("  list passes: %0d dropped columns, %s", b.drop_count(), b.summary());

    // an undecoded block reports its flagged bytes and no dropped column
    b = maker::make_block(maker::next_number(), '0, '0, 40, 5, 1);
    preset_flags(b, 777, '1);
    run_block(b, 3);
    wait_drained(100000);
    check(b.undecoded && b.exp_flags_en && b.drop_count() == 0, "undecoded block");
    $display("  %0d status records with dropped columns", records_with_drops);
    end_test();
  endtask

  // a held block reports the counts of its second decode, or of its first when nothing was
  // replaced
  task automatic redecode_case(int first_limit, int second_limit, bit undecoded);
    int n;
    tblock a;
    tblock c;
    int first_flagged;
    int first_drops;
    cfg.flag_limit = flag_limit_t'(first_limit);
    n = maker::next_number();
    a = undecoded ? make_undecoded(n, 40, 12) : make_failed(n);
    a.must_hold = 1;
    run_block(a, 3);
    wait_ended(a, 400000);
    check_held(a, "byte flags");
    first_flagged = a.flagged;
    first_drops = a.drop_count();
    check(a.exp_limit == first_limit && a.exp_flags_en == (first_limit != 0), "first decode limit");

    // nothing else can start while the block is held, so the limit is written now
    cfg.flag_limit = flag_limit_t'(second_limit);
    c = maker::make_block(n + 4, '0, '0, 0, 4, 1);
    a.window_closed = 1;
    run_block(c, 3);
    wait_drained(800000);
    check(a.redecoded && a.exp_limit == second_limit &&
          a.exp_flags_en == (second_limit != 0), "re-decode limit");
    check((a.drop_count() > 0) == (second_limit != 0), "re-decode dropped columns");
    $display("  limit %0d then %0d: first decode %0d flagged %0d dropped, second %0d flagged %0d dropped",
             first_limit, second_limit, first_flagged, first_drops, a.flagged, a.drop_count());
  endtask

  task automatic test_flag_redecode();
    int n;
    tblock a;
    int first_flagged;
    int first_drops;
    begin_test("flag_counts_redecode");
    default_knobs();
    cfg.hold_cycles = 24'd1000000;
    p_drop = 100;
    flag_density = 60;
    redecode_case(9, 0, 0);
    redecode_case(0, 20, 0);
    redecode_case(FLAG_LIMIT_DEFAULT, FLAG_LIMIT_DEFAULT, 1);

    // A re-pass that replaces no row reports another count here, and the block keeps the
    // counts of its first decode.
    repass_junk = 1;
    cfg.flag_limit = 5'd12;
    n = maker::next_number();
    a = make_failed(n);
    a.staged = '0;
    a.must_hold = 1;
    run_block(a, 3);
    wait_ended(a, 400000);
    check_held(a, "nothing to replace");
    first_flagged = a.flagged;
    first_drops = a.drop_count();
    cfg.flag_limit = 5'd0;
    a.window_closed = 1;
    do_flush();
    wait_drained(800000);
    check(!a.redecoded && a.released && first_drops > 0, "re-pass with nothing replaced");
    check(a.flagged == first_flagged && a.drop_count() == first_drops,
          "counts of the first decode");
    end_test();
  endtask

  // ------------------------------------------------------------------ retained reads

  // a block left undecoded, so its descriptor asks for a re-read
  function automatic tblock make_reread(int number);
    return maker::make_block(number, '0, '0, 40, 6, 1);
  endfunction

  task automatic pulse_arm();
    @(negedge clk);
    cfg.retain_arm = 1'b1;
    @(negedge clk);
    cfg.retain_arm = 1'b0;
  endtask

  task automatic retain_block(tblock a, string what);
    run_block(a, 3);
    wait_drained(400000);
    check(a.exp_retained, $sformatf("%s: block %0d not retained", what, a.number));
    check(stat.retain_valid && stat.retain_block == 16'(a.number) && !stat.retain_armed &&
          !stat.retain_combining, $sformatf("%s: retain status", what));
  endtask

  // the copy is gone and counted once as a release
  task automatic check_released(string what, longint prior, bit counted);
    repeat (4) @(negedge clk);
    check(!stat.retain_valid && stat.retain_block == '0, $sformatf("%s: copy still retained",
                                                                   what));
    check_value(ev_released, prior + longint'(counted), $sformatf("%s: release events", what));
    tb_keep = 0;
    $display("  %s: released", what);
  endtask

  task automatic check_kept(string what, bit armed);
    repeat (4) @(negedge clk);
    check(stat.retain_valid && stat.retain_armed == armed, $sformatf("%s: copy not kept", what));
  endtask

  // retain a copy, arm it, then run its re-read and plain blocks behind it
  task automatic arm_reread(string what, int behind_count, output tblock a, output tblock r);
    int n;
    n = maker::next_number();
    a = make_reread(n);
    retain_block(a, what);
    pulse_arm();
    r = make_reread(n);
    run_block(r, 3);
    for (int i = 0; i < behind_count; i++) begin
      run_block(maker::make_block(maker::next_number(), '0, '0, 0, 2, 1), 3);
    end
  endtask

  // release what is retained and leave retention off for the next case
  task automatic end_retention();
    @(negedge clk);
    cfg.retain_release = 1'b1;
    @(negedge clk);
    cfg.retain_release = 1'b0;
    tb_keep = 0;
    cfg.retain_enable = 1'b0;
    cfg.hold_cycles = '0;
    wait_drained(100000);
  endtask

  // each release cause of the retained slot
  task automatic test_retain_release();
    int n;
    longint prior;
    longint retained_before;
    tblock a;
    tblock b;
    tblock others[$];
    begin_test("retain_release_causes");
    default_knobs();
    cfg.retain_enable = 1'b1;
    retained_before = ev_retained;

    // register write
    a = make_reread(maker::next_number());
    retain_block(a, "register");
    prior = ev_released;
    @(negedge clk);
    cfg.retain_release = 1'b1;
    @(negedge clk);
    cfg.retain_release = 1'b0;
    check_released("register release", prior, 1);

    // pending mode change
    a = make_reread(maker::next_number());
    retain_block(a, "mode");
    prior = ev_released;
    @(negedge clk);
    cfg.mode_pending = 1'b1;
    repeat (2) @(negedge clk);
    cfg.mode_pending = 1'b0;
    check_released("mode change", prior, 1);

    // a flush alone keeps the copy, the next block to open frees it
    a = make_reread(maker::next_number());
    retain_block(a, "flush");
    prior = ev_released;
    do_flush();
    check_kept("flush alone", 0);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 2, 1);
    run_block(b, 3);
    check_released("open after a flush", prior, 1);
    wait_drained(400000);

    // reposition
    a = make_reread(maker::next_number());
    retain_block(a, "reposition");
    prior = ev_released;
    b = maker::make_block(maker::next_number(), '0, '0, 0, 2, 1);
    run_block(b, 3);
    check_kept("open in order", 0);
    wait_drained(400000);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 2, 1);
    next_jump = 1;
    run_block(b, 3);
    check_released("reposition", prior, 1);
    wait_drained(400000);

    // armed, a later block opens before the re-read
    n = maker::next_number();
    a = make_reread(n);
    retain_block(a, "armed");
    prior = ev_released;
    pulse_arm();
    check_kept("armed", 1);
    do_flush();
    check_kept("armed flush", 1);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 2, 1);
    next_jump = 1;
    run_block(b, 3);
    check_released("armed, block ahead", prior, 1);
    wait_drained(400000);

    // a re-read that ends clean
    n = maker::next_number();
    a = make_reread(n);
    retain_block(a, "clean re-read");
    prior = ev_released;
    pulse_arm();
    b = maker::make_block(n, '0, '0, 0, 2, 1);
    run_block(b, 3);
    wait_drained(400000);
    check(b.m.clean, "re-read not clean");
    check_released("clean re-read", prior, 1);

    // a block that finds only the retained slot takes it
    a = make_reread(maker::next_number());
    retain_block(a, "last slot");
    prior = ev_released;
    desc_allow = 0;
    for (int i = 0; i < NUM_SLOTS - 1; i++) begin
      others.push_back(maker::make_block(maker::next_number(), '0, '0, 0, 2, 1));
      run_block(others[$], 3);
    end
    foreach (others[i]) wait_ended(others[i], 400000);
    check_kept("five slots held", 0);
    check(slot.free_ok && int'(slot.free_slot) == a.slot, "retained slot not offered last");
    others.push_back(maker::make_block(maker::next_number(), '0, '0, 0, 2, 1));
    run_block(others[$], 3);
    check(others[$].slot == a.slot, "block did not take the retained slot");
    check_released("last slot", prior, 1);
    desc_allow = -1;
    wait_drained(800000);

    // reset frees the copy without counting it
    a = make_reread(maker::next_number());
    retain_block(a, "reset");
    prior = ev_released;
    do_reset(4);
    check_released("reset", prior, 0);
    check_value(ev_retained, retained_before + 8, "retained events");
    cfg.retain_enable = 1'b0;
    end_test();
  endtask

  // a re-read that finds no free slot besides the copy goes on alone, and the copy stays armed
  task automatic test_combine_refused();
    tblock a;
    tblock r;
    longint combined_before;
    begin_test("combine_refused");
    default_knobs();
    cfg.retain_enable = 1'b1;
    combined_before = ev_combined;
    arm_reread("refused", 4, a, r);
    check(free_count() == 1, "refused setup: only the retained slot free");
    wait_drained(800000);
    check(!r.exp_retained && !r.combined && !r.redecoded, "re-read combined or retained");
    check_kept("refused", 1);
    check_value(ev_combined, combined_before, "combined events");
    end_retention();
    end_test();
  endtask

  // A copy ended early after one column pass is combined with an undecoded re-read. The copy has
  // masked, corrected and exact rows, the re-read missing, failing and exact ones, so every rank
  // of the rule takes part. With HOLD = 0 the re-read never had a staging window, so its combine
  // pass must give nothing back to ingest.
  task automatic combine_taken(string name, int hold);
    int n;
    int ranks[5];
    int releases_before;
    bit [31:0] dead;
    tblock a;
    tblock r;
    longint released_before;
    longint combined_before;
    longint clean_before;
    begin_test(name);
    default_knobs();
    cfg.retain_enable = 1'b1;
    cfg.hold_cycles = 24'(hold);
    n = maker::next_number();
    dead = maker::random_tracks(2);
    a = maker::make_block(n, dead, dead, 0, 12, 1);
    cfg.deadline = 24'd400;
    a.early_deadline = 1;
    a.early_from = 1;
    retain_block(a, "copy");
    cfg.deadline = '0;
    released_before = ev_released;
    combined_before = ev_combined;
    clean_before = ev_combined_clean;
    releases_before = releases;
    pulse_arm();
    r = make_reread(n);
    run_block(r, 3);
    wait_drained(800000);
    check(r.combined && combines > 0, "re-read not combined");
    check_value(releases, releases_before + int'(hold != 0), "staged-row releases of the re-read");
    foreach (ranks[k]) ranks[k] = 0;
    for (int row = 0; row < ROWS; row++) ranks[row_rank(a, row, 0)]++;
    $display("  copy ranks 0..4: %0d %0d %0d %0d %0d, %0d rows taken, %s", ranks[0], ranks[1],
             ranks[2], ranks[3], ranks[4], r.taken_count, r.summary());
    check(!stat.retain_valid, "copy kept after its combine");
    check_value(ev_released, released_before, "release events of a combine");
    check_value(ev_combined, combined_before + 1, "combined events");
    check_value(ev_combined_clean, clean_before + longint'(r.m.clean && !r.undecoded),
                "combined clean events");
    cfg.retain_enable = 1'b0;
    cfg.hold_cycles = '0;
    end_test();
  endtask

  task automatic test_combine_taken();
    combine_taken("combine_taken", 500);
  endtask

  task automatic test_combine_taken_hold0();
    combine_taken("combine_taken_hold0", 0);
  endtask

  // A re-read still filling at a flush closes with no staging window even with HOLD set, so its
  // combine pass must release no staged rows either.
  task automatic test_combine_flushed();
    int n;
    int releases_before;
    tblock a;
    tblock r;
    begin_test("combine_flushed");
    default_knobs();
    cfg.retain_enable = 1'b1;
    cfg.hold_cycles = 24'd500;
    n = maker::next_number();
    a = make_reread(n);
    retain_block(a, "copy");
    pulse_arm();
    releases_before = releases;

    // flush while the re-read fills
    r = make_reread(n);
    open_blk(r);
    do_flush();
    close_blk(r);
    check(!r.eligible, "flushed re-read eligible");
    wait_drained(800000);
    check(r.combined, "flushed re-read not combined");
    check_value(releases, releases_before, "staged-row releases of the flushed re-read");
    $display("  flushed re-read: %0d rows taken, %s", r.taken_count, r.summary());
    end_retention();
    end_test();
  endtask

  // A release that lands while a held re-read's descriptor is loaded for its combine decision.
  // The re-read must still wait for its decision, be refused and take its re-pass after it.
  task automatic test_release_at_load();
    longint prior;
    tblock a;
    tblock r;
    bit hit;
    begin_test("release_at_load");
    default_knobs();
    cfg.retain_enable = 1'b1;
    cfg.hold_cycles = 24'd500;
    arm_reread("copy", 0, a, r);

    // wait for the load of the held re-read's descriptor
    hit = 0;
    for (int k = 0; k < 400000 && !hit; k++) begin
      @(negedge clk);
      hit = dut.u_slots.state_q[r.slot] == sam_seq_pkg::SLOT_REDO &&
          dut.u_retain.await_q[r.slot] && dut.u_store.load_busy_q;
    end
    check(hit, "re-read never loaded for its decision while held");
    $display("  [%0d] re-read in slot %0d loads for its decision: write RETAIN_RELEASE", cycle,
             r.slot);

    // release during the load
    prior = ev_released;
    cfg.retain_release = 1'b1;
    @(negedge clk);
    cfg.retain_release = 1'b0;
    check_released("release at load", prior, 1);
    wait_drained(400000);
    check(!r.combined && !r.redecoded && r.exp_retained, "re-read after the release");

    // release the re-read, retained in its turn
    end_retention();
    end_test();
  endtask

  // count blocks that open in the cycle of a combine decision
  int decision_opens = 0;

  always @(posedge clk) begin
    if (rst_n && slot.alloc && dut.u_retain.decide) decision_opens++;
  end

  // A block that opens in the cycle of the combine decision takes its slot first, so the re-read
  // is combined only when a slot other than the copy's is still free after it.
  task automatic combine_at_open(string name, int behind_count, bit combined, int hold);
    int opens;
    longint combined_before;
    tblock a;
    tblock r;
    tblock late;
    bit hit;
    begin_test(name);
    default_knobs();
    cfg.retain_enable = 1'b1;
    cfg.hold_cycles = 24'(hold);
    combined_before = ev_combined;
    arm_reread(name, behind_count, a, r);
    check_value(free_count(), NUM_SLOTS - 1 - behind_count, "free slots before the decision");

    // open a block in the cycle after the last descriptor word of the re-read lands
    hit = 0;
    for (int k = 0; k < 400000 && !hit; k++) begin
      @(negedge clk);
      hit = dut.u_store.resp_valid_q && int'(dut.u_store.resp_word_q) == DESC_W / 256 - 1 &&
          !dut.u_store.out_drop_q && int'(dut.u_store.out_slot_q) == r.slot;
    end
    check(hit, "re-read never loaded for its decision");
    opens = decision_opens;
    late = maker::make_block(maker::next_number(), '0, '0, 0, 2, 1);
    run_block(late, 3);
    check_value(decision_opens, opens + 1, "blocks opened in the decision cycle");
    check(late.slot != a.slot, "block in the decision cycle took the retained slot");
    wait_drained(800000);
    check(r.combined == combined, $sformatf("re-read combined %0d, expected %0d", r.combined,
                                            combined));
    check_value(ev_combined, combined_before + longint'(combined), "combined events");
    if (!combined) check_kept(name, 1);

    // release what is retained now
    end_retention();
    end_test();
  endtask

  // the block takes the last free slot besides the copy's, so the combine is refused
  task automatic test_combine_open_last();
    combine_at_open("combine_open_last", 3, 0, 500);
  endtask

  // two slots besides the copy's are free, so one is left for the combine
  task automatic test_combine_open_spare();
    combine_at_open("combine_open_spare", 2, 1, 500);
  endtask

  task automatic test_combine_open_spare_hold0();
    combine_at_open("combine_open_spare_hold0", 2, 1, 0);
  endtask

  // Fill the spare slot during a combine pass, so that the copy's slot is the only free slot
  // once the pass ends, and check that it is offered from the first cycle after the end.
  task automatic combine_end_offer(string name, int hold);
    tblock a;
    tblock r;
    tblock late;
    bit hit;
    begin_test(name);
    default_knobs();
    cfg.retain_enable = 1'b1;
    cfg.hold_cycles = 24'(hold);
    arm_reread(name, 3, a, r);

    // wait for the decision, then take the spare slot
    hit = 0;
    for (int k = 0; k < 400000 && !hit; k++) begin
      @(negedge clk);
      hit = stat.retain_combining;
    end
    check(hit, $sformatf("%s: no combine decided", name));
    late = maker::make_block(maker::next_number(), '0, '0, 0, 2, 1);
    run_block(late, 3);
    check(stat.retain_combining && stat.free_slots == 0,
          $sformatf("%s: %0d free slots during the pass", name, stat.free_slots));

    // the freed slot is offered in the first cycle after the pass
    hit = 0;
    for (int k = 0; k < 400000 && !hit; k++) begin
      @(negedge clk);
      hit = !stat.retain_combining;
    end
    check(hit, $sformatf("%s: combine pass never ended", name));
    check(slot.free_ok && int'(slot.free_slot) == a.slot, $sformatf(
          "%s: offer %0d slot %0d after the pass, freed slot %0d", name, slot.free_ok,
          slot.free_slot, a.slot));

    wait_drained(800000);
    end_retention();
    end_test();
  endtask

  task automatic test_combine_end_offer();
    combine_end_offer("combine_end_offer", 500);
  endtask

  task automatic test_combine_end_offer_hold0();
    combine_end_offer("combine_end_offer_hold0", 0);
  endtask

  // decoder state at the combine decision
  tblock decision_blk;
  int decision_number = -1;
  rmap_t decision_row_nz;
  bit decision_seen = 0;
  bit decision_both = 0;
  tblock decision_ctx_blk[NUM_CTX];

  always @(posedge clk) begin
    if (rst_n && dut.u_retain.combine) begin
      decision_blk = null;
      decision_row_nz = '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx.active[c] && dec_blk[c] != null && dec_blk[c].number != decision_number) begin
          decision_blk = dec_blk[c];
          decision_row_nz = rowres.row_nz[c];
        end
      end
      decision_seen = 1;
      decision_both = ctx.active[0] && ctx.active[1];
      for (int c = 0; c < NUM_CTX; c++) decision_ctx_blk[c] = ctx.active[c] ? dec_blk[c] : null;
    end
  end

  // The re-read ends failed and is held, and the decoder takes the next block before the combine
  // decision. The source map must rank the re-read's rows from its own decode-end record, not
  // from the row state of the block now in the decoder.
  task automatic test_combine_after_reuse();
    int n;
    int rank1;
    int rank2;
    int differ;
    desc_t d2;
    tblock a;
    tblock r;
    tblock next;
    rmap_t take_working;
    bit [31:0] dead;
    begin_test("combine_after_decoder_reuse");
    default_knobs();
    cfg.retain_enable = 1'b1;
    n = maker::next_number();
    a = make_failed(n);
    a.staged = '0;
    retain_block(a, "copy");
    pulse_arm();
    cfg.hold_cycles = 24'd1000;
    r = make_failed(n);
    r.staged = '0;
    dead = maker::random_tracks(4);
    next = maker::make_block(maker::next_number(), dead, dead, 0, 0, 1);
    decision_seen = 0;
    decision_number = n;
    run_block(r, 3);
    run_block(next, 3);
    wait_drained(2000000);
    check(r.combined && combines > 0, "re-read not combined");
    check(decision_seen && decision_blk == next,
          "the next block was not in the decoder at the decision");

    // rank the re-read from the row state the decoder held, to show that it would change the map
    d2 = maker::expected_desc(r);
    take_working = '0;
    for (int row = 0; row < ROWS; row++) begin
      rank1 = row_rank(a, row, 0);
      if (!r.arrived[row]) rank2 = 0;
      else if (r.mask[row%32]) rank2 = 1;
      else if (r.exact[row] && !decision_row_nz[row]) rank2 = 4;
      else if (!decision_row_nz[row] && d2[DB_H_LSB+:HW] != 0) rank2 = 3;
      else rank2 = 2;
      take_working[row] = rank1 > rank2 && rank1 >= 2;
    end
    differ = $countones(take_working ^ comb_take);
    $display("  %0d rows taken from the copy, %0d rows would differ if ranked from block %0d",
             $countones(comb_take), differ, next.number);
    check(differ > 0, "the working row state at the decision equals the re-read's record");
    cfg.hold_cycles = '0;
    end_retention();
    end_test();
  endtask

  // ------------------------------------------------------------------ two decode contexts

  // Context taken, overlap and busy status. A context is busy from its take to the cycle after
  // its decode-end record is written, which is later than its active flag falls.
  longint tb_overlap = 0;
  longint st_overlap = 0;
  bit busy_model[NUM_CTX];
  bit busy_seen_last[NUM_CTX];
  int busy_mismatch = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (busy_model[c]) begin
        busy_model[c] = 0;
        busy_seen_last[c] = 0;
      end
    end else begin
      if (dut.dec_take && busy_model[1-int'(dut.dec_take_ctx)]) tb_overlap++;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (dut.dec_take && dut.dec_take_ctx == ctx_t'(c)) begin
          busy_model[c] = 1;
        end else if (dut.ctx_finish[c]) begin
          busy_model[c] = 0;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        // STATUS may lag the context by a cycle, so judge only cycles without a change
        if (busy_model[c] == busy_seen_last[c] && stat.ctx_busy[c] != busy_model[c]) begin
          busy_mismatch++;
        end
        busy_seen_last[c] = busy_model[c];
      end
      if (ctx.active[0] && ctx.active[1]) begin
        check(ctx.slot[0] != ctx.slot[1], "both contexts hold one slot");
        check(ctx.bank[0] != ctx.bank[1], "both contexts decode from one bank");
      end
      st_overlap += stat.overlap;
    end
  end

  // Half-iteration count of a block in the middle of a pass, from the results returned, or -1
  // near a pass boundary, where the design's count may lag by a few cycles.
  function automatic int settled_h(tblock b);
    int p;
    if (b == null || b.undecoded || b.last_pass < 0) return -1;
    p = b.last_pass;
    if (p + 1 >= b.pass_first.size()) return -1;
    if (b.results_seen <= b.pass_first[p] || b.results_seen >= b.pass_first[p+1]) return -1;
    return (b.m.trace[p].kind == K_COL || b.m.trace[p].kind == K_ROW) ? b.m.trace[p].h_at - 1 :
        b.m.trace[p].h_at;
  endfunction

  // Engine priority: a first decode below h = 2 wins, otherwise the older block in block order.
  int prio_checks = 0;
  int prio_by_first = 0;
  int prio_by_order = 0;
  int prio_redecode_young = 0;

  always @(posedge clk) begin
    tblock b[NUM_CTX];
    int h[NUM_CTX];
    bit fast[NUM_CTX];
    int want;
    if (rst_n && ctx.active[0] && ctx.active[1]) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        b[c] = dec_blk[c];
        h[c] = settled_h(b[c]);
      end
      if (b[0] != null && b[1] != null && b[0].dec_ctx == 0 && b[1].dec_ctx == 1 &&
          h[0] >= 0 && h[1] >= 0) begin
        for (int c = 0; c < NUM_CTX; c++) fast[c] = !b[c].redecoded && h[c] < 2;
        if (fast[0] != fast[1]) begin
          want = fast[0] ? 0 : 1;
          prio_by_first++;
        end else begin
          want = (b[0].open_seq < b[1].open_seq) ? 0 : 1;
          prio_by_order++;
          for (int c = 0; c < NUM_CTX; c++) begin
            if (b[c].redecoded && h[c] < 2 && b[c].open_seq > b[1-c].open_seq) prio_redecode_young++;
          end
        end
        prio_checks++;
        check(int'(ctx.prio) == want, $sformatf(
              "prio %0d, expected %0d: block %0d h %0d redecoded %0d, block %0d h %0d redecoded %0d",
              ctx.prio, want, b[0].number, h[0], b[0].redecoded, b[1].number, h[1], b[1].redecoded));
      end
    end
  end

  // Row job input: an offer that was not taken keeps its context, and otherwise contention goes
  // to ctx.prio, whatever the losing context has in the row unit. Contests won by a first decode
  // below h = 2 while the other context's row jobs are in flight show the two passes interleave.
  int row_contests = 0;
  int row_first_past_flight = 0;
  bit row_offer_held = 1'b0;
  int row_offer_ctx = 0;

  always @(posedge clk) begin
    tblock b[NUM_CTX];
    bit fast[NUM_CTX];
    int in_flight;
    int winner;
    if (!rst_n) begin
      row_offer_held = 1'b0;
    end else begin
      winner = int'(rowjob.ctx);
      if (row_offer_held) begin
        check(rowjob.valid && winner == row_offer_ctx, $sformatf(
              "row job of context %0d offered and not taken, then context %0d valid %0d",
              row_offer_ctx, winner, rowjob.valid));
      end else if (dut.row_valid[0] && dut.row_valid[1]) begin
        row_contests++;
        check(rowjob.ctx == ctx.prio, $sformatf("row job of context %0d taken the input, ctx.prio %0d",
              winner, ctx.prio));
        // The pass of the last job taken tells h, pass 1 being the first row pass.
        for (int c = 0; c < NUM_CTX; c++) begin
          b[c] = dec_blk[c];
          fast[c] = b[c] != null && !b[c].redecoded && b[c].last_pass <= 1;
        end
        in_flight = 0;
        foreach (rp_ctx[i]) if (rp_ctx[i] != winner) in_flight++;
        if (fast[winner] && b[1-winner] != null && !b[1-winner].redecoded && b[1-winner].last_pass >= 2 &&
            in_flight > 0)
          row_first_past_flight++;
      end
      row_offer_held = rowjob.valid && !rowjob.ready;
      row_offer_ctx = winner;
    end
  end

  // last binding of a block to a context, from the sequencer's take
  longint tap_take_cycle = -1;
  int tap_take_ctx = -1;

  always @(posedge clk) begin
    if (rst_n && dut.dec_take) begin
      tap_take_cycle = cycle;
      tap_take_ctx = int'(dut.dec_take_ctx);
    end
  end

  // jobs of both contexts in one stretch of the engine traffic
  int switches = 0;
  int last_result_ctx = -1;

  always @(posedge clk) begin
    int c;
    if (rst_n && (verdict.valid || rowres.valid)) begin
      c = verdict.valid ? int'(verdict.ctx) : int'(rowres.ctx);
      if (last_result_ctx >= 0 && c != last_result_ctx) switches++;
      last_result_ctx = c;
    end
  end

  task automatic wait_taken(tblock b, int limit);
    longint start = cycle;
    while (!decoding(b)) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        check(0, $sformatf("block %0d never took a context", b.number));
        return;
      end
    end
  endtask

  task automatic test_two_interleaved();
    tblock a;
    tblock b;
    int switches_before;
    begin_test("two_contexts_interleaved");
    default_knobs();
    set_contexts(2);
    col_lat = 12;
    col_jitter = 8;
    reorder = 1;
    a = find_block(WANT_ROWS);
    b = find_block(WANT_ROWS);
    switches_before = switches;
    run_block(a, 2);
    run_block(b, 2);
    wait_drained(800000);
    check(a.dec_ctx == 0 && b.dec_ctx == 1, $sformatf("contexts %0d and %0d", a.dec_ctx,
          b.dec_ctx));
    check(b.take_cycle < a.fin_cycle, "second block entered only after the first ended");
    check(switches - switches_before >= 4, $sformatf("results of the contexts alternated only %0d times",
          switches - switches_before));
    $display("  blocks %0d and %0d decoded together for %0d cycles, %0d context switches",
             a.number, b.number, a.fin_cycle - b.take_cycle, switches - switches_before);
    end_test();
  endtask

  // Both contexts wait at a pass boundary on their banks' update paths, which are released in
  // one cycle, so both clean blocks reach their decode end together.
  task automatic test_two_ends();
    tblock a;
    tblock b;
    begin_test("two_decode_ends_one_cycle");
    default_knobs();
    set_contexts(2);
    for (int round = 0; round < 2; round++) begin
      a = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
      b = maker::make_block(maker::next_number(), '0, '0, 0, 0, 1);
      upd_force = 1;
      run_block(a, 2);
      run_block(b, 2);
      wait_taken(a, 20000);
      wait_taken(b, 20000);
      while (!(a.loaded && b.loaded && a.pass_done && b.pass_done)) @(negedge clk);
      repeat (60) @(negedge clk);
      check(!a.ended && !b.ended, "a decode ended while its bank's update path was busy");
      upd_force = 0;
      wait_drained(200000);
      check(a.ended && b.ended && a.slot != b.slot, "both records written in their own slots");
      $display("  round %0d: decode ends of blocks %0d and %0d at %0d and %0d", round, a.number,
               b.number, a.fin_cycle, b.fin_cycle);
      check(a.fin_cycle - b.fin_cycle <= 64 && b.fin_cycle - a.fin_cycle <= 64,
            "the two decode ends were not released together");
    end
    end_test();
  endtask

  task automatic test_younger_first();
    tblock a;
    tblock b;
    begin_test("younger_block_ends_first");
    default_knobs();
    set_contexts(2);
    col_lat = 20;
    a = find_block(WANT_DEEP);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 3, 1);
    run_block(a, 2);
    wait_taken(a, 20000);
    run_block(b, 2);
    wait_ended(b, 400000);
    check(!a.ended, "the older block ended first");
    repeat (100) @(negedge clk);
    check(!b.received && vis_free[b.slot] == 0, "the younger block left ahead of the older one");
    wait_drained(800000);
    $display("  block %0d ended %0d cycles ahead of block %0d", b.number,
             a.fin_cycle - b.fin_cycle, a.number);
    end_test();
  endtask

  task automatic test_preempt_two();
    tblock blocks[$];
    tblock a;
    tblock b;
    tblock extra;
    int pass_index;
    begin_test("preempt_two_decoding");
    default_knobs();
    set_contexts(2);
    col_lat = 20;
    a = find_block(WANT_MULTI_PASS);
    b = find_block(WANT_DEEP);
    run_block(a, 2);
    run_block(b, 2);
    wait_taken(b, 20000);
    for (int i = 0; i < 3; i++) begin
      extra = maker::make_block(maker::next_number(), '0, '0, 0, 6, 1);
      blocks.push_back(extra);
      run_block(extra, 2);
    end
    check(free_count() == 1, "preempt setup: one free slot");
    pass_index = maker::pick_pass(a, K_COL, 2);
    wait_pass(a, pass_index);
    check(decoding(a) && decoding(b), "preempt setup: both blocks decoding");
    mark_early(a, pass_index, 1);
    extra = maker::make_block(maker::next_number(), '0, '0, 0, 3, 1);
    run_block(extra, 2);
    wait_drained(800000);
    check(!b.m.early, "the younger decoding block was ended early");
    $display("  oldest %s", a.summary());
    $display("  younger %s", b.summary());
    end_test();
  endtask

  // A deadline set before the decode start ends both first column passes.
  task automatic test_deadline_two();
    tblock blocks[NUM_CTX];
    bit [31:0] dead;
    begin_test("deadline_each_context");
    default_knobs();
    set_contexts(2);
    col_lat = 40;
    cfg.deadline = 24'd600;
    for (int c = 0; c < NUM_CTX; c++) begin
      dead = maker::random_tracks(4);
      blocks[c] = maker::make_block(maker::next_number(), dead, dead, 0, 0, 1);
      blocks[c].early_deadline = 1;
      blocks[c].early_from = 1;
      run_block(blocks[c], 2);
    end
    wait_drained(400000);
    for (int c = 0; c < NUM_CTX; c++) begin
      check(blocks[c].dec_ctx == c, $sformatf("block %0d in context %0d", blocks[c].number,
            blocks[c].dec_ctx));
      check(blocks[c].m.h == 1 && blocks[c].m.early, "model: deadline block not ended at h 1");
    end
    cfg.deadline = '0;
    end_test();
  endtask

  // CONTEXTS written while blocks decode: the new value applies to the next entry only.
  task automatic test_contexts_write();
    tblock a;
    tblock b;
    tblock c;
    longint written;
    begin_test("contexts_written_while_busy");
    default_knobs();
    set_contexts(2);
    col_lat = 20;

    // 2 to 1 with context 1 busy: the next block waits until context 1 is free
    a = maker::make_block(maker::next_number(), '0, '0, 0, 3, 1);
    b = find_block(WANT_DEEP);
    run_block(a, 2);
    run_block(b, 2);
    wait_taken(b, 20000);
    check(b.dec_ctx == 1, "2 to 1: second block not in context 1");
    set_contexts(1);
    c = maker::make_block(maker::next_number(), '0, '0, 0, 3, 1);
    run_block(c, 2);
    wait_ended(a, 400000);
    wait_taken(c, 800000);
    check(b.ended && c.take_cycle >= b.fin_cycle, $sformatf(
          "2 to 1: block %0d entered at %0d, context 1 free at %0d", c.number, c.take_cycle,
          b.fin_cycle));
    wait_drained(800000);

    // 1 to 2 with context 0 busy: the waiting block enters at once
    a = find_block(WANT_DEEP);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 3, 1);
    run_block(a, 2);
    wait_taken(a, 20000);
    run_block(b, 2);
    while (!b.pass_done) @(negedge clk);
    repeat (50) @(negedge clk);
    check(!decoding(b) && !b.ended, "1 to 2: block entered with CONTEXTS = 1");
    @(negedge clk);
    set_contexts(2);
    written = cycle;
    wait_taken(b, 200);
    check(tap_take_cycle - written <= 1 && tap_take_ctx == 1, $sformatf(
          "1 to 2: entry %0d cycles after the write, into context %0d", tap_take_cycle - written,
          tap_take_ctx));
    check(b.dec_ctx == 1, "1 to 2: waiting block not in context 1");
    check(!a.ended, "1 to 2: context 0 was free");
    wait_drained(800000);
    end_test();
  endtask

  // A held block decoded again beside a long first decode, which is kept at a pass boundary
  // until the re-decode has its table: the load waits for the end of the re-pass, and the
  // older first decode keeps the engines once past h = 2.
  task automatic test_redecode_beside();
    tblock a;
    tblock b;
    int young;
    begin_test("redecode_beside_decode");
    default_knobs();
    set_contexts(2);
    col_lat = 20;
    pass_lat = 100;
    cfg.hold_cycles = 24'd100;
    a = find_block(WANT_DEEP);
    b = make_undecoded(maker::next_number(), 40, 12);
    run_block(a, 2);
    wait_pass(a, maker::pick_pass(a, K_COL, 2));
    upd_hold[a.bank] = 1;
    run_block(b, 2);
    young = prio_redecode_young;
    while (!(b.redecoded && b.jobs_seen > 0) && !b.received) @(negedge clk);
    check(decoding(a), "the first decode ended before the re-decode started");
    upd_hold[a.bank] = 0;
    wait_drained(2000000);
    check(b.redecoded && b.load_cycle > b.pass_end_cycle, $sformatf(
          "block %0d: re-decode %0d, table load at %0d, re-pass end at %0d", b.number,
          b.redecoded, b.load_cycle, b.pass_end_cycle));
    $display("  re-pass of block %0d ended at %0d, load at %0d, block %0d ended at %0d", b.number,
             b.pass_end_cycle, b.load_cycle, a.number, a.fin_cycle);
    $display("  %0d priority checks with a younger re-decode below h 2", prio_redecode_young - young);
    check(prio_redecode_young > young, "no priority check with a younger re-decode below h 2");
    cfg.hold_cycles = '0;
    end_test();
  endtask

  // Two first decodes entered back to back: the older wins while both are below h = 2, the
  // younger once the older has passed h = 2.
  task automatic test_arbitration();
    tblock a;
    tblock b;
    int first;
    int order;
    begin_test("arbitration_first_h2_then_order");
    default_knobs();
    set_contexts(2);
    p_colreq = 50;
    p_rowjob = 50;
    col_lat = 10;
    a = find_block(WANT_DEEP);
    b = find_block(WANT_DEEP);
    first = prio_by_first;
    order = prio_by_order;
    run_block(a, 2);
    run_block(b, 2);
    wait_drained(2000000);
    $display("  %0d checks won by the first decode below h 2, %0d by block order",
             prio_by_first - first, prio_by_order - order);
    check(prio_by_first > first && prio_by_order > order, "arbitration rule not exercised");
    end_test();
  endtask

  // An older block, past h = 2, is stopped in the middle of a row pass by a row unit that takes
  // nothing, until a first decode in the other context offers its first row job. Once the row
  // unit takes jobs again, the first decode's jobs must win the input while the older block's
  // jobs are still in flight.
  task automatic test_row_interleave();
    tblock a;
    tblock b;
    int wins_start;
    int contests_start;
    int row_pass;
    longint start;
    begin_test("row_jobs_interleave");
    default_knobs();
    set_contexts(2);
    wins_start = row_first_past_flight;
    contests_start = row_contests;
    a = find_block(WANT_DEEP);
    b = find_block(WANT_ROWS);

    // the longest row pass of the older block past h = 2
    row_pass = -1;
    foreach (a.m.trace[p]) begin
      if (p >= 3 && a.m.trace[p].kind == K_ROW &&
          (row_pass < 0 || a.m.trace[p].jobs.size() > a.m.trace[row_pass].jobs.size()))
        row_pass = p;
    end
    check(row_pass >= 0 && a.m.trace[row_pass].jobs.size() > 8, "no long row pass past h 2");
    run_block(a, 2);
    wait_pass(a, row_pass);
    p_rowjob = 0;
    run_block(b, 2);
    start = cycle;
    while (!dut.row_valid[1] && cycle - start < 200000) @(negedge clk);
    check(dut.row_valid[1] && dut.row_valid[0] && a.last_pass == row_pass, $sformatf(
          "row passes not both waiting: offers %0d %0d, older block in pass %0d of %0d",
          dut.row_valid[0], dut.row_valid[1], a.last_pass, row_pass));
    repeat (10) @(negedge clk);
    p_rowjob = 100;
    wait_drained(2000000);
    check(a.dec_ctx == 0 && b.dec_ctx == 1, $sformatf("contexts %0d and %0d", a.dec_ctx, b.dec_ctx));
    $display("  blocks %0d and %0d: %0d row contests, %0d won by the first decode with the older block's jobs in flight",
             a.number, b.number, row_contests - contests_start, row_first_past_flight - wins_start);
    check(row_first_past_flight > wins_start,
          "no row contest won by a first decode while the other context's row jobs were in flight");
    end_test();
  endtask

  // STATUS.CTX_BUSY follows each context's active flag, one cycle late at most
  task automatic test_busy_status();
    tblock a;
    tblock b;
    begin_test("ctx_busy_status");
    default_knobs();
    set_contexts(2);
    busy_mismatch = 0;
    a = find_block(WANT_ROWS);
    b = maker::make_block(maker::next_number(), '0, '0, 0, 4, 1);
    run_block(a, 2);
    run_block(b, 2);
    wait_drained(400000);
    check(a.dec_ctx == 0 && b.dec_ctx == 1, "blocks not in both contexts");
    check_value(busy_mismatch, 0, "cycles of ctx_busy unlike the context's busy time");
    end_test();
  endtask

  // FLUSH, then a mode change, each with two failed blocks in the contexts
  task automatic test_flush_mode_two();
    tblock blocks[NUM_CTX];
    begin_test("flush_and_mode_two_decoding");
    default_knobs();
    set_contexts(2);
    col_lat = 20;
    cfg.hold_cycles = 24'd1000000;
    for (int step = 0; step < 2; step++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        blocks[c] = make_failed(maker::next_number());
        blocks[c].window_closed = 1;
        run_block(blocks[c], 2);
      end
      wait_taken(blocks[1], 40000);
      check(decoding(blocks[0]) && decoding(blocks[1]), "both blocks decoding");
      if (step == 0) begin
        do_flush();
      end else begin
        @(negedge clk);
        cfg.mode_pending = 1'b1;
      end
      repeat (3) @(negedge clk);
      for (int c = 0; c < NUM_CTX; c++) begin
        check(!slot.stage_open[blocks[c].slot], $sformatf("%s: window of block %0d open",
              step == 0 ? "flush" : "mode change", blocks[c].number));
      end
      while (!(blocks[0].ended && blocks[1].ended)) begin
        @(negedge clk);
        check(!stat.idle, "idle while a context decodes");
      end
      wait_drained(1000000);
      cfg.mode_pending = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) check(blocks[c].released, "staged rows not released");
    end
    cfg.hold_cycles = '0;
    end_test();
  endtask

  // The re-read ends failed beside an older block that keeps the drain's head, so its context
  // takes the next block first. The drain is held until the older block's context is taken
  // again too, so the combine is decided with both contexts busy and the re-read's context
  // reused.
  task automatic test_combine_both_busy();
    int n;
    tblock a;
    tblock r;
    tblock other;
    tblock next;
    tblock last;
    int first_ctx;
    begin_test("combine_both_contexts_busy");
    default_knobs();
    set_contexts(2);
    col_lat = 20;
    cfg.retain_enable = 1'b1;
    n = maker::next_number();
    a = make_failed(n);
    a.staged = '0;
    retain_block(a, "copy");
    cfg.hold_cycles = 24'd1000;
    desc_allow = 0;
    other = find_block(WANT_DEEP);
    run_block(other, 3);
    pulse_arm();
    r = make_failed(n);
    r.staged = '0;
    next = find_block(WANT_DEEP);
    last = find_block(WANT_DEEP);
    decision_seen = 0;
    decision_number = n;
    run_block(r, 3);
    run_block(next, 3);
    run_block(last, 3);
    wait_ended(r, 400000);
    first_ctx = r.dec_ctx;
    wait_taken(next, 100000);
    wait_ended(other, 400000);
    wait_taken(last, 100000);
    check(!decision_seen, "combine decided behind an older block");
    desc_allow = -1;
    wait_drained(2000000);
    check(r.combined && decision_seen, "re-read not combined");
    check(decision_both && decision_ctx_blk[first_ctx] == next, $sformatf(
          "at the decision: both busy %0d, re-read context %0d reused by block %0d",
          decision_both, first_ctx, next.number));
    $display("  re-read block %0d in context %0d, %0d rows taken from the copy", r.number,
             first_ctx, $countones(comb_take));
    end_retention();
    end_test();
  endtask

  // ------------------------------------------------------------------ main

  initial begin
    unit_start("seq");
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("contexts=%d", contexts_default)) contexts_default = 1;
    void'($urandom(seed));
    acc_rng ^= 32'(seed);
    lag_rng ^= 32'(seed);
    flag_rng::seed(seed);
    slot.alloc = 1'b0;
    slot.alloc_block = '0;
    slot.drop = 1'b0;
    slot.drop_block = '0;
    slot.close_valid = 1'b0;
    slot.close_slot = '0;
    slot.close_block = '0;
    slot.close_arrived = '0;
    slot.close_exact = '0;
    slot.close_mask = '0;
    slot.close_erase_off = 1'b0;
    slot.closing = '0;
    cfg.mode_write = 1'b0;
    cfg.dtd_window = 13'(DTD_WINDOW_DEFAULT);
    cfg.dtd_dead_thr = '0;
    cfg.dtd_live_thr = 13'(DTD_LIVE_DEFAULT);
    cfg.flush = 1'b0;
    cfg.dtd_restart = 1'b0;
    cfg.mode_pending = 1'b0;
    cfg.hold_cycles = '0;
    cfg.retain_enable = 1'b0;
    cfg.retain_arm = 1'b0;
    cfg.retain_release = 1'b0;
    slot.open_jump = 1'b0;
    slot.newest_valid = 1'b0;
    slot.newest_block = '0;
    default_knobs();
    clear_tb();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_clean();
    test_errors();
    test_erasures();
    test_undecoded();
    test_post();
    test_deep();
    test_dr3();
    test_dr7_cap();
    test_early();
    test_deadline();
    test_dr8();
    test_preempt_pipeline();
    test_throughput();
    test_stream();
    test_reset();
    test_queue_full();
    test_hold_newest();
    test_hold_close();
    test_hold_flush();
    test_hold_mode();
    test_hold_timer();
    test_hold_slots();
    test_hold_off();
    test_hold_stream();
    test_trail();
    test_flag_limit();
    test_flag_drops();
    test_flag_redecode();
    test_retain_release();
    test_combine_refused();
    test_combine_taken();
    test_release_at_load();
    test_combine_open_last();
    test_combine_open_spare();
    test_combine_end_offer();
    test_combine_taken_hold0();
    test_combine_open_spare_hold0();
    test_combine_end_offer_hold0();
    test_combine_flushed();
    test_deadline_wait();
    test_combine_after_reuse();

    // new two-context cases
    test_two_interleaved();
    test_busy_status();
    test_two_ends();
    test_younger_first();
    test_preempt_two();
    test_deadline_two();
    test_contexts_write();
    test_redecode_beside();
    test_arbitration();
    test_row_interleave();
    test_flush_mode_two();
    test_combine_both_busy();

    // accumulated first passes
    test_accum_handover();
    test_accum_pending();
    test_accum_redecode();

    // cases that allow several blocks at once, again with two contexts
    if (contexts_default == 1) begin
      contexts_default = 2;
      case_suffix = "_ctx2";
      test_errors();
      test_stream();
      test_hold_stream();
      test_trail();
      contexts_default = 1;
      case_suffix = "";
    end

    unit_finish();
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) watchdog_expired();
  end

endmodule
