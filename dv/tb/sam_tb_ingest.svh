// Reference of ingest: open blocks, close rules and dead-track replay

class sam_ingest_model;
  sam_tb_cfg cfg;
  sam_stimulus stimulus;
  sam_block_rec open_blocks[$];
  sam_block_rec opened[$];
  int unsigned newest_number;
  bit newest_valid;
  int open_count;
  int cap;
  int vote;

  // counters as the registers should show them
  int late_rows;
  int dup_rows;
  int malformed_rows;
  int missing_rows;
  int rows_reported;
  int rows_cut_by_flush;
  int cut_copies;
  int flushes;
  int flushes_two_open;

  // detection of dead tracks
  int track_reports[NUM_TRACKS];
  int track_dead_at[NUM_TRACKS];
  logic [31:0] dead_ever;

  // lowest exact count of a live track's window that filled on a row report
  int dtd_window = DTD_WINDOW_DEFAULT;
  int lowest_window_exact;

  function new(sam_tb_cfg cfg, sam_stimulus stimulus);
    this.cfg = cfg;
    this.stimulus = stimulus;
    cap = CAP_DEFAULT;
    vote = VOTE_DEFAULT;
    reset();
  endfunction

  function void dtd_reset(int window, int dead_thr, int live_thr);
    sm_dtd_reset(window, dead_thr, live_thr);
    dtd_window = window;
  endfunction

  // a register write restarts the windows and keeps the states
  function void dtd_config(int window, int dead_thr, int live_thr);
    sm_dtd_config(window, dead_thr, live_thr);
    dtd_window = window;
  endfunction

  function void reset();
    open_blocks.delete();
    newest_valid = 1'b0;
    late_rows = 0;
    dup_rows = 0;
    malformed_rows = 0;
    missing_rows = 0;
    rows_reported = 0;
    cut_copies = 0;
    lowest_window_exact = -1;
    dead_ever = '0;
    for (int t = 0; t < NUM_TRACKS; t++) begin
      track_reports[t] = 0;
      track_dead_at[t] = -1;
    end
  endfunction

  // staging windows of closed blocks end once a block LATE_WINDOW numbers above opens
  function void end_windows(int unsigned above, bit all_blocks);
    foreach (opened[i]) begin
      if (!opened[i].closed || opened[i].t_window_end != 0) continue;
      if (all_blocks || signed_delta(above, opened[i].number) >= LATE_WINDOW)
        opened[i].t_window_end = cycle_now;
    end
  endfunction

  function void open_block(int unsigned number);
    sam_block_rec rec;
    end_windows(number, 1'b0);
    rec = new(number);
    rec.open_index = open_count++;
    rec.flush_epoch = flushes;
    rec.cap = cap;
    rec.vote = vote;
    rec.acc_enable = hub.accum_enable;
    rec.t_open = cycle_now;
    open_blocks.push_back(rec);
    opened.push_back(rec);
    hub.cover_opened(open_blocks.size());
    if (cfg.verbose > 0) sam_report::note($sformatf("ingest: block %0d opens", number));
  endfunction

  // mask frozen first, then the missing rows count as non-exact
  function void close_block(sam_block_rec rec);
    int handle;
    foreach (open_blocks[i]) begin
      if (open_blocks[i] == rec) begin
        open_blocks.delete(i);
        break;
      end
    end
    rec.mask = sm_dtd_mask();
    rec.missing = ~rec.arrived;
    sm_dtd_close_missing(rec.missing);
    missing_rows += popcount256(rec.missing);
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (rec.missing[row]) track_report(row % NUM_TRACKS);
    end
    rec.closed  = 1'b1;
    rec.t_close = cycle_now;

    // received block in the model
    handle = stimulus.handle_for_close(rec.number);
    if (handle >= 0) handle = sm_block_copy(handle);
    else handle = sm_block_new(int'(rec.number));
    rec.handle = handle;
    sm_acc_block(handle, int'(rec.acc_enable), int'(rec.duplicate));
    for (int row = 0; row < NUM_ROWS; row++) begin
      sm_ch_row_flags(handle, row, rec.arrived[row] ? rec.recv_flags[row] : '0);
      if (rec.arrived[row]) begin
        sm_ch_row_state(handle, row, SM_ROW_OK);
        sm_ch_sync_loss(handle, row, int'(rec.sync_flag[row]));
        for (int col = 0; col < NUM_COLS; col++) begin
          if (sm_get_byte(handle, row, col) != int'(rec.recv[row][col]))
            sm_set_byte(handle, row, col, int'(rec.recv[row][col]));
        end
      end else begin
        sm_ch_row_state(handle, row, rec.seen[row] ? SM_ROW_MALFORMED : SM_ROW_MISSING);
      end
    end
    if (cfg.verbose > 0) begin
      sam_report::note($sformatf(
                       "ingest: block %0d closes, mask %08h, %0d missing rows",
                       rec.number,
                       rec.mask,
                       popcount256(
                           rec.missing
                       )
                       ));
    end
  endfunction

  function void track_report(int track);
    track_reports[track]++;
    if (((sm_dtd_mask() >> track) & 1) != 0) begin
      if (!dead_ever[track]) track_dead_at[track] = track_reports[track];
      dead_ever[track] = 1'b1;
    end
  endfunction

  function void close_all();
    while (open_blocks.size() > 0) close_block(open_blocks[0]);
  endfunction

  // A flush also forgets the newest block, so the next row opens its block whatever its number.
  function void flush();
    flushes++;
    if (open_blocks.size() == 2) flushes_two_open++;
    close_all();
    end_windows(0, 1'b1);
    newest_valid = 1'b0;
  endfunction

  // outcome of a row by its block number against the newest block opened, at its first beat
  function sam_block_rec row_begin(int unsigned number);
    int delta;
    foreach (open_blocks[i]) begin
      if (open_blocks[i].number == number) return open_blocks[i];
    end
    if (newest_valid) begin
      delta = signed_delta(number, newest_number);
      if (delta >= 1) begin
        while (open_blocks.size() > 0 &&
               signed_delta(number, open_blocks[0].number) >= 2) begin close_block(open_blocks[0]);
            end
      end else if (delta > -LATE_WINDOW) begin
        return null;
      end else begin
        close_all();
      end
    end
    if (open_blocks.size() == 2) close_block(open_blocks[0]);
    open_block(number);
    newest_number = number;
    newest_valid  = 1'b1;
    return open_blocks[open_blocks.size()-1];
  endfunction

  // late row, kept with the newest closed block of its number for the staging rule
  function void late_row(int unsigned number, int row, bit flag, bit well_formed,
                         ref byte unsigned bytes[NUM_COLS], input flag_map_t flags,
                         input longint unsigned t_first = 0, input int idle_before = -1);
    sam_late_row item;
    late_rows++;
    for (int i = opened.size() - 1; i >= 0; i--) begin
      if (opened[i].number != number) continue;
      if (!opened[i].closed) break;
      item = new();
      item.row = row;
      item.flag = flag;
      item.well_formed = well_formed;
      item.flags = flags;
      item.t_arrive = cycle_now;
      item.t_first = t_first;
      item.idle_before = idle_before;
      if (cfg.verbose > 0 || cfg.behind_at.size() > 0 || cfg.close_malformed_at.size() > 0) begin
        sam_report::note($sformatf(
                         "ingest: late row %0d of block %0d, first beat %0d cycles after the block closed and %0d idle cycles after the previous row",
                         row, number, t_first - opened[i].t_close, idle_before));
      end
      for (int col = 0; col < NUM_COLS; col++) item.data[col] = bytes[col];
      opened[i].late.push_back(item);
      break;
    end
  endfunction

  // A copy cut by a flush is the latest copy of its row and not well-formed, so the row is missing.
  // A cut first copy leaves the row unseen, as before.
  function void row_cut(sam_block_rec rec, int row);
    if (rec.closed || !rec.seen[row]) return;
    dup_rows++;
    cut_copies++;
    rec.duplicate = 1'b1;
    rec.arrived[row] = 1'b0;
    if (cfg.verbose > 0 || cfg.cut_at.size() > 0)
      sam_report::note($sformatf("ingest: copy of row %0d of block %0d cut by a flush", row, rec.number));
  endfunction

  // end of a row that was not late
  function void row_end(sam_block_rec rec, int row, int track, bit flag, bit well_formed,
                        ref byte unsigned bytes[NUM_COLS], input flag_map_t flags);
    byte unsigned syn[2];
    bit exact;
    if (rec == null) begin
      late_rows++;
      return;
    end

    // A flush closed the block while the row was in flight. The row is dropped without a count,
    // and it stays a missing row of the closed block.
    if (rec.closed) begin
      rows_cut_by_flush++;
      return;
    end
    if (cfg.verbose > 1) begin
      sam_report::note($sformatf(
                       "ingest: block %0d row %0d ends %s%s",
                       rec.number,
                       row,
                       well_formed ? string'("well-formed") : string'("malformed"),
                       rec.seen[row] ? string'(", duplicate") : string'("")
                       ));
    end
    if (rec.seen[row]) begin
      dup_rows++;
      rec.duplicate = 1'b1;
    end
    rec.seen[row] = 1'b1;
    if (!well_formed) begin
      malformed_rows++;
      rec.arrived[row] = 1'b0;
    end else begin
      for (int col = 0; col < NUM_COLS; col++) rec.recv[row][col] = bytes[col];
      rec.recv_flags[row] = flags;
      sm_syndromes_row(bytes, syn);
      exact = syn[0] == 0 && syn[1] == 0 && !flag;
      rec.arrived[row] = 1'b1;
      rec.exact[row] = syn[0] == 0 && syn[1] == 0;
      rec.sync_flag[row] = flag;
      rec.t_last_row = cycle_now;
      if (sm_dtd_seen(track) == dtd_window - 1 && !cfg.dead_tracks[track]) begin
        int filled;
        filled = sm_dtd_exact(track) + int'(exact);
        if (lowest_window_exact < 0 || filled < lowest_window_exact) lowest_window_exact = filled;
      end
      sm_dtd_row(track, int'(exact));
      rows_reported++;
      track_report(track);
    end
    if (popcount256(rec.seen) == NUM_ROWS) close_block(rec);
  endfunction
endclass
