// Block generator and stream scheduler

typedef enum int {
  MARK_NONE,
  MARK_FLUSH,
  MARK_RESET,
  MARK_DEADLINE,
  MARK_HOST_STALL,
  MARK_BLOCK_START,
  MARK_DTD,
  MARK_WAIT_EVENT,
  MARK_REWRITE_SENT,
  MARK_MODE,
  MARK_FLAG_LIMIT,
  MARK_FIRMWARE,
  MARK_END
} marker_e;

class sam_stream_entry;
  marker_e marker = MARK_NONE;
  int value;
  int values[$];
  string text;
  sam_row_item item;
  longint stamp;
endclass

localparam longint RELEASE_ALL = 64'h0000_7FFF_FFFF_FFFF;

class sam_stimulus;
  sam_tb_cfg cfg;
  virtual sam_tb_if vif;
  int serial;
  sam_stream_entry queue[$];
  sam_stream_entry pending[$];
  int sent_handle[int unsigned];
  int read_handles[int unsigned][$];
  int retired_handles[$];
  int skew_of_track[NUM_TRACKS];
  int dead_rows_before[NUM_TRACKS];
  int track_rows_made[NUM_TRACKS];
  int form_serial;
  bit own_rand;
  longint unsigned stream_state;
  int long_h[int];

  function new(sam_tb_cfg cfg, virtual sam_tb_if vif);
    this.cfg = cfg;
    this.vif = vif;
    for (int t = 0; t < NUM_TRACKS; t++) begin
      skew_of_track[t] = cfg.skew_rows > 0 ? sam_rand::range(0, cfg.skew_rows) : 0;
      dead_rows_before[t] = -1;
    end

    // A stream with its own random source is the same whatever the timing of the run, so two runs
    // with different register settings see the same blocks.
    own_rand = $test$plusargs("stream_rand");
    stream_state = sam_rand::state ^ 64'h5DEE_CE66_D1CE_4E5B;
  endfunction

  function int unsigned number_of(int index);
    int value;
    if (cfg.reread_src.exists(index)) return number_of(cfg.reread_src[index]);
    value = cfg.first_block + index - cfg.rereads_before(index);
    if (cfg.jump_block >= 0 && index >= cfg.jump_block) value += cfg.jump_by;
    if (cfg.jump2_block >= 0 && index >= cfg.jump2_block) value += cfg.jump2_by;
    value += 5000 * cfg.resets_before(index);
    return (value % 65536 + 65536) % 65536;
  endfunction

  // dead tracks of one read, a re-read has its own
  function logic [31:0] dead_mask_of(int index);
    if (cfg.long_block(index)) return '0;
    if (cfg.dead_at.exists(index)) return cfg.dead_at[index];
    if (cfg.reread_src.exists(index) && cfg.reread_dead >= 0) return cfg.reread_dead;
    return cfg.dead_tracks;
  endfunction

  function void add_read_handle(int unsigned number, int handle);
    read_handles[number].push_back(handle);
  endfunction

  // handle of the read that closes next with this number, the latest when only one is left
  function int handle_for_close(int unsigned number);
    int handle;
    if (!read_handles.exists(number) || read_handles[number].size() == 0) return -1;
    if (read_handles[number].size() == 1) return read_handles[number][0];
    handle = read_handles[number].pop_front();
    retired_handles.push_back(handle);
    return handle;
  endfunction

  function bit track_dead(int index, int row);
    logic [31:0] dead;
    dead = dead_mask_of(index);
    if (!dead[row%NUM_TRACKS]) return 1'b0;
    if (cfg.reread_src.exists(index) || cfg.dead_at.exists(index)) return 1'b1;
    if (cfg.revive_block >= 0 && index >= cfg.revive_block) return 1'b0;
    if (index > cfg.dead_block) return 1'b1;
    return index == cfg.dead_block && row >= cfg.dead_row;
  endfunction

  // channel of one block
  function int make_block(int index);
    int handle;
    int unsigned number;
    int live_tracks;
    int rows[$];
    int col;
    int other;
    logic [31:0] dead;

    number = number_of(index);
    handle = sm_block_new(int'(number));
    if (handle < 0) $fatal(1, "model refused a new block");

    // long-decode block on its own channel
    if (cfg.long_block(index)) begin
      if (cfg.long_erased != 0)
        long_h[index] = sm_ch_long_decode_erased(handle, cfg.long_links, cfg.long_exact, cfg.dead_tracks,
                                                 cfg.long_erased);
      else
        long_h[index] = sm_ch_long_decode(handle, cfg.long_links, cfg.long_exact, cfg.dead_tracks);
      if (long_h[index] == 0) $fatal(1, "long-decode pattern of %0d links refused", cfg.long_links);

      // Flags change the chain, so the built h no longer holds and only the model's result counts.
      if (cfg.long_flags && cfg.flags_on) flag_channel(handle, index, -1);
      sent_handle[number] = handle;
      add_read_handle(number, handle);
      return handle;
    end

    // dead tracks and sync loss
    dead = dead_mask_of(index);
    for (int t = 0; t < NUM_TRACKS; t++) begin
      if (!dead[t] || (cfg.revive_block >= 0 && index >= cfg.revive_block)) continue;
      if (cfg.reread_src.exists(index) || cfg.dead_at.exists(index)) void'(sm_ch_dead_track(handle, t, 0));
      else if (index == cfg.dead_block) void'(sm_ch_dead_track(handle, t, cfg.dead_row));
      else if (index > cfg.dead_block) void'(sm_ch_dead_track(handle, t, 0));
    end
    if (cfg.sync_dead) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (track_dead(index, row) && sam_rand::chance(50)) sm_ch_sync_loss(handle, row, 1);
      end
    end
    live_tracks = ~dead;
    if ((index < cfg.dead_block && !cfg.reread_src.exists(index) && !cfg.dead_at.exists(index)) || (cfg.revive_block >= 0 && index >= cfg.revive_block))
      live_tracks = -1;

    // sync loss on live rows, which still carry good data
    if (cfg.sync_live_pct > 0 || cfg.sync_tracks != 0) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (track_dead(index, row)) continue;
        if (cfg.sync_tracks[row%NUM_TRACKS] || (cfg.sync_live_pct > 0 && sam_rand::chance(
                cfg.sync_live_pct
            )))
          sm_ch_sync_loss(handle, row, 1);
      end
    end

    // random bit flips on live tracks
    if (cfg.bsc > 0.0) void'(sm_ch_bsc(handle, cfg.bsc, live_tracks, 0, NUM_ROWS - 1));

    // exactly one flipped bit in each of a number of live rows
    if (cfg.live_flips > 0) begin
      sam_rand::pick_rows(cfg.live_flips, 0, NUM_ROWS - 1, ~live_tracks, rows);
      foreach (rows[k]) begin
        sm_ch_flip_bit(handle, rows[k], sam_rand::range(0, NUM_COLS - 1), sam_rand::range(0, 7));
      end
    end

    // rows of whole tracks written over a defect, and single-bit rows in one column elsewhere
    if (cfg.bad_block(index)) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (!cfg.bad_tracks[row%NUM_TRACKS]) continue;
        for (int c = 0; c < NUM_COLS; c++) begin
          if (c != cfg.bad_keep_col) sm_set_byte(handle, row, c, sam_rand::range(0, 255));
        end
      end
      if (cfg.rowfix_col >= 0) begin
        sam_rand::pick_rows(cfg.rowfix_rows, 0, EXT_ROW - 1, cfg.bad_tracks | ~live_tracks, rows);
        foreach (rows[k]) sm_ch_flip_bit(handle, rows[k], cfg.rowfix_col, sam_rand::range(0, 7));
      end
    end

    // errors spread over a few columns, or over the columns of one buffer bank in turn
    for (int i = 0; i < cfg.colerr_cols; i++) begin
      col = sam_rand::range(0, NUM_COLS - 1);
      if (cfg.colerr_bank >= 0) col = (cfg.colerr_bank * SLICE_COLS + i % SLICE_COLS) % NUM_COLS;
      sam_rand::pick_rows(sam_rand::range(cfg.colerr_min, cfg.colerr_max), 0, NUM_ROWS - 1, ~live_tracks,
                          rows);
      foreach (rows[k]) sm_ch_add_error(handle, rows[k], col, int'(sam_rand::nonzero_byte()));
    end

    // failing columns whose rows each carry one single-bit error
    for (int i = 0; i < cfg.colfail_cols; i++) begin
      col = sam_rand::range(0, NUM_COLS - 1);
      sam_rand::pick_rows(cfg.colfail_rows, 0, NUM_ROWS - 2, ~live_tracks, rows);
      foreach (rows[k]) sm_ch_flip_bit(handle, rows[k], col, sam_rand::range(0, 7));
    end

    // extension row errors
    if (cfg.row255) begin
      case (index % 3)
        0: begin
          for (int i = 0; i < 20; i++) begin
            col = sam_rand::range(0, NUM_COLS - 1);
            sm_ch_add_error(handle, EXT_ROW, col, int'(sam_rand::nonzero_byte()));
            if (i % 4 == 0)
              sm_ch_add_error(handle, sam_rand::range(0, 254), col, int'(sam_rand::nonzero_byte()));
          end
        end
        1: void'(sm_ch_ext(handle, int'(sam_rand::nonzero_byte())));
        default: begin
          sm_ch_row_state(handle, EXT_ROW, SM_ROW_MISSING);
          for (int i = 0; i < 12; i++) begin
            sm_ch_add_error(handle, sam_rand::range(0, 254), sam_rand::range(0, NUM_COLS - 1),
                            int'(sam_rand::nonzero_byte()));
          end
        end
      endcase
    end

    // stall pattern on two columns
    if (cfg.stall_rows > 0) begin
      col   = sam_rand::range(0, NUM_COLS - 1);
      other = (col + sam_rand::range(1, NUM_COLS - 1)) % NUM_COLS;
      if (sm_ch_stall(handle, col, other, cfg.stall_rows, ~live_tracks) == 0)
        $fatal(1, "stall pattern refused");
    end

    // planted C2 miscorrection
    if (cfg.miscorrect) begin
      col = sam_rand::range(0, NUM_COLS - 1);
      void'(sm_ch_miscorrect(handle, col, ~live_tracks, 0, index % 2));
    end

    // two planted miscorrections on disjoint track halves, so no row carries both
    if (cfg.miscorrect_two) begin
      col   = sam_rand::range(0, NUM_COLS - 1);
      other = (col + sam_rand::range(1, NUM_COLS - 1)) % NUM_COLS;
      if (sm_ch_miscorrect(handle, col, ~live_tracks | 32'hffff_0000, 0, 0) == 0 ||
          sm_ch_miscorrect(handle, other, ~live_tracks | 32'h0000_ffff, 0, 0) == 0)
        $fatal(1, "miscorrection refused");
    end

    // live row with two errors
    if (cfg.dr1) begin
      sam_rand::pick_rows(1, 0, EXT_ROW - 1, ~live_tracks, rows);
      col   = sam_rand::range(0, NUM_COLS - 1);
      other = (col + sam_rand::range(1, NUM_COLS - 1)) % NUM_COLS;
      if (index % 2 == 0) begin
        sm_ch_flip_bit(handle, rows[0], col, sam_rand::range(0, 7));
        sm_ch_flip_bit(handle, rows[0], other, sam_rand::range(0, 7));
      end else begin
        sm_ch_add_error(handle, rows[0], col, int'(sam_rand::nonzero_byte()));
        sm_ch_add_error(handle, rows[0], other, int'(sam_rand::nonzero_byte()));
      end
    end

    if (cfg.flags_on) flag_channel(handle, index, live_tracks);

    // rows that never arrive or arrive malformed
    sam_rand::pick_rows(index == cfg.undecoded_block ? 40 : cfg.missing, 0, NUM_ROWS - 1, 0, rows);
    foreach (rows[k]) sm_ch_row_state(handle, rows[k], SM_ROW_MISSING);
    sam_rand::pick_rows(cfg.malformed, 0, NUM_ROWS - 1, 0, rows);
    foreach (rows[k]) begin
      if (sm_row_state(handle, rows[k]) == SM_ROW_OK)
        sm_ch_row_state(handle, rows[k], SM_ROW_MALFORMED);
    end
    for (int i = 0; i + 1 < cfg.missing_at.size(); i += 2) begin
      if (cfg.missing_at[i] == index) sm_ch_row_state(handle, cfg.missing_at[i+1], SM_ROW_MISSING);
    end
    if (cfg.lost_tracks != '0) begin
      for (int row = 0; row < NUM_ROWS; row++)
        if (cfg.lost_tracks[row%NUM_TRACKS]) sm_ch_row_state(handle, row, SM_ROW_MISSING);
    end
    for (int i = 0; i + 1 < cfg.malformed_at.size(); i += 2) begin
      if (cfg.malformed_at[i] == index) sm_ch_row_state(handle, cfg.malformed_at[i+1], SM_ROW_MALFORMED);
    end
    if (cfg.withheld_tracks.exists(index)) begin
      for (int row = 0; row < NUM_ROWS; row++)
        if (cfg.withheld_tracks[index][row%NUM_TRACKS]) sm_ch_row_state(handle, row, SM_ROW_MISSING);
    end

    // chosen byte errors as entry:row:column:value
    for (int i = 0; i + 3 < cfg.byte_errors.size(); i += 4) begin
      if (cfg.byte_errors[i] == index) sm_ch_add_error(handle, cfg.byte_errors[i+1], cfg.byte_errors[i+2], cfg.byte_errors[i+3]);
    end

    // Flagged rows 96 to 111 over slices 2 and 3 with row 100 wrong in both, or, in the
    // next entry, 24 missing rows and four errors in column 45 below the flagged rows
    if (cfg.bank_flags) begin
      if (index % 2 == 0) begin
        for (int row = 96; row < 112; row++) begin
          for (int c = 2 * SLICE_COLS; c < 4 * SLICE_COLS; c++) sm_ch_flag(handle, row, c, 1);
        end
        for (int c = 2 * SLICE_COLS; c < 4 * SLICE_COLS; c += 3)
          sm_ch_add_error(handle, 100, c, int'(sam_rand::nonzero_byte()));
      end else begin
        for (int row = 0; row < 24; row++) sm_ch_row_state(handle, row, SM_ROW_MISSING);
        for (int k = 0; k < 4; k++) sm_ch_add_error(handle, 140 + 10 * k, 45, heavy_error(k));
      end
    end

    // two flipped bits in one live row, beyond the row code
    for (int i = 0; i + 1 < cfg.flip2_at.size(); i += 2) begin
      if (cfg.flip2_at[i] != index) continue;
      sm_ch_flip_bit(handle, cfg.flip2_at[i+1], (cfg.flip2_col + 13 * index) % NUM_COLS, 1);
      sm_ch_flip_bit(handle, cfg.flip2_at[i+1], (cfg.flip2_col + 13 * index + 60) % NUM_COLS, 6);
    end

    // an earlier read of the number stays with ingest until it closes
    sent_handle[number] = handle;
    add_read_handle(number, handle);
    return handle;
  endfunction

  function sam_row_item row_of(int handle, int index, int row);
    sam_row_item item;
    item = new(number_of(index), row);
    item.block_index = index;
    for (int c = 0; c < NUM_COLS; c++) item.data[c] = 8'(sm_get_byte(handle, row, c));
    item.flag = sm_row_sync(handle, row) != 0;
    item.pad = sam_rand::chance(50) ? sam_rand::nonzero_byte() : 8'h00;
    item.packed_beats = cfg.packed_rows || sam_rand::chance(50);
    if (cfg.flags_on) begin
      void'(sm_row_flags(handle, row, item.flags));
      add_junk_flags(item);
    end
    return item;
  endfunction

  // Random flags on lane 15 of beat 10 and on beats past a long row's end, set on lane 15 of
  // beat 10 in every row of the B1 case
  function void add_junk_flags(sam_row_item item);
    item.junk_flags.delete();
    for (int i = 0; i < 4; i++) item.junk_flags.push_back(16'(sam_rand::next()));
    if (cfg.flag_b1) item.junk_flags[0][SLICE_COLS-1] = 1'b1;
  endfunction

  static function flag_map_t random_flags(int percent);
    flag_map_t value;
    for (int c = 0; c < NUM_COLS; c++) value[c] = sam_rand::chance(percent);
    return value;
  endfunction

  // errors of weight three, beyond the row filter
  static function int heavy_error(int k);
    return 7 << (k % 6);
  endfunction

  // the detector's flags, and the errors that go with them
  function void flag_channel(int handle, int index, int live_tracks);
    int rows[$];
    int col;
    int limit;
    bit used[NUM_ROWS];

    // marginal tracks flagged on every byte, a few of their rows wrong on every byte
    if (cfg.flag_tracks != 0) begin
      sam_rand::pick_rows(cfg.flag_track_bad, 0, NUM_ROWS - 1, ~cfg.flag_tracks, rows);
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (!cfg.flag_tracks[row%NUM_TRACKS]) continue;
        for (int c = 0; c < NUM_COLS; c++) sm_ch_flag(handle, row, c, 1);
      end
      foreach (rows[k]) void'(sm_ch_burst(handle, rows[k], 0, NUM_COLS, 100));
    end

    // flags on the rows of dead tracks, inside E
    if (cfg.flag_dead_pct > 0) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (!track_dead(index, row)) continue;
        for (int c = 0; c < NUM_COLS; c++) if (sam_rand::chance(cfg.flag_dead_pct)) sm_ch_flag(handle, row, c, 1);
      end
    end

    if (cfg.flag_bursts > 0) begin
      void'(sm_ch_flag_bursts(handle, cfg.flag_bursts, cfg.flag_len_min, cfg.flag_len_max, cfg.flag_pct,
                              ~live_tracks));
    end
    if (cfg.flag_spread.size() >= 5) begin
      if (sm_ch_flag_spread(handle, cfg.flag_spread[0], cfg.flag_spread[1], cfg.flag_spread[2], cfg.flag_spread[3],
                            cfg.flag_spread[4], ~live_tracks) == 0)
        $fatal(1, "spread bursts refused");
    end

    // flagged errors on the extension row
    if (cfg.flag_ext > 0 && !track_dead(index, EXT_ROW))
      void'(sm_ch_burst(handle, EXT_ROW, sam_rand::range(0, NUM_COLS - 1), cfg.flag_ext, 100));

    // byte 3 of beat 4 of row 40
    if (cfg.flag_b1) void'(sm_ch_burst(handle, 40, 4 * SLICE_COLS + 3, 1, 100));

    // Columns over the limit that a second pass decodes: 15 heavy errors, and single bits up to one
    // past the limit, which the row pass fixes, every one flagged
    if (cfg.flag_twopass > 0) begin
      limit = cfg.flag_limit < 0 ? FLAG_LIMIT_DEFAULT : (cfg.flag_limit > FLAG_LIMIT_MAX ? FLAG_LIMIT_MAX : cfg.flag_limit);
      for (int n = 0; n < cfg.flag_twopass; n++) begin
        col = (n * 58 + sam_rand::range(0, 24)) % NUM_COLS;
        for (int k = 0; k <= limit; k++) begin
          int row;
          do row = sam_rand::range(0, EXT_ROW - 1); while (used[row] || !live_tracks[row%NUM_TRACKS]);
          used[row] = 1'b1;
          if (k < 15) sm_ch_add_error(handle, row, col, heavy_error(k));
          else sm_ch_flip_bit(handle, row, col, sam_rand::range(0, 7));
          sm_ch_flag(handle, row, col, 1);
        end
      end
    end

    // columns with exactly as many flagged heavy errors as the limit
    if (cfg.flag_at > 0) begin
      limit = cfg.flag_limit < 0 ? FLAG_LIMIT_DEFAULT : (cfg.flag_limit > FLAG_LIMIT_MAX ? FLAG_LIMIT_MAX : cfg.flag_limit);
      for (int n = 0; n < cfg.flag_at; n++) begin
        col = (n * 58 + 30 + sam_rand::range(0, 24)) % NUM_COLS;
        for (int k = 0; k < limit; k++) begin
          int row;
          do row = sam_rand::range(0, EXT_ROW - 1); while (used[row] || !live_tracks[row%NUM_TRACKS]);
          used[row] = 1'b1;
          sm_ch_add_error(handle, row, col, heavy_error(k));
          sm_ch_flag(handle, row, col, 1);
        end
      end
    end

    // columns with no wrong byte but more flags than the limit
    for (int n = 0; n < cfg.flag_zero; n++) begin
      bit wrong;
      for (int tries = 0; tries < 50; tries++) begin
        col = sam_rand::range(0, NUM_COLS - 1);
        wrong = 1'b0;
        for (int row = 0; row < NUM_ROWS; row++) wrong |= sm_get_byte(handle, row, col) != sm_sent_byte(handle, row, col);
        if (!wrong) break;
      end
      if (wrong) continue;
      sam_rand::pick_rows(FLAG_LIMIT_MAX + 1, 0, NUM_ROWS - 1, ~live_tracks, rows);
      foreach (rows[k]) sm_ch_flag(handle, rows[k], col, 1);
    end

    if (cfg.false_flags > 0) void'(sm_ch_false_flags(handle, cfg.false_flags, 0));
  endfunction

  function void malform(sam_row_item item);
    item.form = row_form_e'(sam_rand::range(int'(FORM_BAD_KEEP), int'(FORM_TUSER_CHANGE)));
    if (cfg.malform_forms.size() > 0) begin
      item.form = cfg.malform_forms[form_serial%cfg.malform_forms.size()];
      form_serial++;
    end
    item.form_beat   = sam_rand::range(0, BEATS_PER_ROW - 1);
    item.extra_beats = sam_rand::range(1, 3);
    if (item.form == FORM_SHORT && item.form_beat == BEATS_PER_ROW - 1) item.form_beat = 4;
    if (item.form == FORM_TUSER_CHANGE && item.form_beat == 0) item.form_beat = 5;
    if (item.form == FORM_BAD_TRACK)
      item.track = (item.row + sam_rand::range(1, NUM_TRACKS - 1)) % NUM_TRACKS;
  endfunction

  function void add_row(sam_row_item item, longint stamp);
    sam_stream_entry entry;
    entry = new();
    entry.item = item;
    entry.stamp = stamp * 4096 + longint'(serial % 4096);
    serial++;
    pending.push_back(entry);
  endfunction

  function void add_marker(marker_e marker, int value);
    sam_stream_entry entry;
    entry = new();
    entry.marker = marker;
    entry.value = value;
    queue.push_back(entry);
  endfunction

  // marker sorted into the rows, behind every row stamped up to this row position of a block
  function sam_stream_entry add_marker_at(marker_e marker, int value, int index, int row);
    sam_stream_entry entry;
    entry = new();
    entry.marker = marker;
    entry.value = value;
    entry.stamp = (longint'(index) * NUM_ROWS + longint'(row) + 1) * 4096 - 1;
    pending.push_back(entry);
    return entry;
  endfunction

  // flushes and detector settings placed by block index and row position
  function void add_stream_markers(int index);
    sam_stream_entry entry;
    for (int i = 0; i + 2 < cfg.flush_at.size(); i += 3) begin
      if (cfg.flush_at[i] == index)
        void'(add_marker_at(MARK_FLUSH, cfg.flush_at[i+2], index, cfg.flush_at[i+1]));
    end
    for (int i = 0; i + 2 < cfg.flag_limit_at.size(); i += 3) begin
      if (cfg.flag_limit_at[i] == index)
        void'(add_marker_at(MARK_FLAG_LIMIT, cfg.flag_limit_at[i+2], index, cfg.flag_limit_at[i+1]));
    end
    for (int i = 0; i + 4 < cfg.dtd_at.size(); i += 5) begin
      if (cfg.dtd_at[i] != index) continue;
      entry = add_marker_at(MARK_DTD, 0, index, cfg.dtd_at[i+1]);
      for (int k = 2; k < 5; k++) entry.values.push_back(cfg.dtd_at[i+k]);
    end
  endfunction

  // rows of one block with arrival stamps
  function void schedule_block(int index);
    int handle;
    longint base;
    longint stamp;
    int dup_rows[$];
    sam_row_item item;
    sam_row_item copy;
    int last_row;
    logic [31:0] dead;

    handle = make_block(index);
    dead = dead_mask_of(index);
    base = longint'(index) * NUM_ROWS;
    last_row = NUM_ROWS;
    if (cfg.reset_row_of(index) >= 0) last_row = cfg.reset_row_of(index);
    sam_rand::pick_rows(cfg.dups, 0, 150, 0, dup_rows);

    for (int row = 0; row < last_row; row++) begin
      int state;
      state = sm_row_state(handle, row);
      stamp = base + row + skew_of_track[row%NUM_TRACKS];
      if (listed(cfg.reverse_at, index)) stamp = base + (NUM_ROWS - 1 - row);

      // The second half goes beside the same rows of the next entry, each one first.
      if (listed(cfg.interleave_at, index) && row >= NUM_ROWS / 2) stamp = base + NUM_ROWS + row;
      if (row == cfg.last_row_of(index)) stamp = base + NUM_ROWS + cfg.skew_rows;
      if (dead[row%NUM_TRACKS] && dead_rows_before[row%NUM_TRACKS] < 0 && track_dead(
              index, row
          )) begin
        dead_rows_before[row%NUM_TRACKS] = track_rows_made[row%NUM_TRACKS];
      end
      track_rows_made[row%NUM_TRACKS]++;
      if (state == SM_ROW_MISSING || close_malformed_kind(index, row) >= 0) continue;
      item = row_of(handle, index, row);
      if (state == SM_ROW_MALFORMED) malform(item);
      add_row(item, stamp);
    end

    // the row cut by a reset
    if (cfg.reset_row_of(index) >= 0) begin
      item = row_of(handle, index, last_row);
      item.cut_beats = 5;
      add_row(item, base + NUM_ROWS + 64);
    end

    add_copies(handle, index, base, last_row);
    add_close_copies(handle, index, base);

    // Duplicates, either a stray copy first or a malformed copy last. With flags the copies carry
    // other flags, and a third kind is a well-formed copy with other flags last, whose flags are kept.
    foreach (dup_rows[k]) begin
      int row;
      int kind;
      row = dup_rows[k];
      if (row >= last_row || sm_row_state(handle, row) != SM_ROW_OK) continue;
      stamp = base + row + skew_of_track[row%NUM_TRACKS];
      copy  = row_of(handle, index, row);
      kind  = cfg.flag_dups ? k % 3 : k % 2;
      if (cfg.flag_dups) copy.flags = random_flags(10);
      if (kind == 0) begin
        for (int c = 0; c < NUM_COLS; c++) copy.data[c] = 8'(sam_rand::range(0, 255));
        add_row(copy, stamp - sam_rand::range(1, 20));
      end else if (kind == 1) begin
        malform(copy);
        if (copy.form == FORM_BAD_TRACK) copy.form = FORM_BAD_KEEP;
        add_row(copy, stamp + sam_rand::range(1, 20));
      end else begin
        add_row(copy, stamp + sam_rand::range(1, 20));
      end
    end
  endfunction

  static function bit listed(int entries[$], int index);
    foreach (entries[k]) if (entries[k] == index) return 1'b1;
    return 1'b0;
  endfunction

  // Chosen copies: 0 an exact copy after the row, 1 a malformed copy after it, 2 a well-formed
  // copy with other bytes before it
  function void add_copies(int handle, int index, longint base, int last_row);
    sam_row_item copy;
    longint stamp;
    int row;
    for (int i = 0; i + 2 < cfg.dup_at.size(); i += 3) begin
      if (cfg.dup_at[i] != index) continue;
      row = cfg.dup_at[i+1];
      if (row >= last_row) continue;
      stamp = base + row + skew_of_track[row%NUM_TRACKS];
      if (listed(cfg.reverse_at, index)) stamp = base + (NUM_ROWS - 1 - row);
      copy = row_of(handle, index, row);
      case (cfg.dup_at[i+2])
        0: add_row(copy, stamp + 2);
        1: begin
          malform(copy);
          if (copy.form == FORM_BAD_TRACK) copy.form = FORM_BAD_KEEP;
          add_row(copy, stamp + 2);
        end
        default: begin
          for (int c = 0; c < NUM_COLS; c++) copy.data[c] = 8'(sam_rand::range(0, 255));
          add_row(copy, stamp - 2);
        end
      endcase
    end
  endfunction

  function int close_malformed_kind(int index, int row);
    for (int i = 0; i + 2 < cfg.close_malformed_at.size(); i += 3) begin
      if (cfg.close_malformed_at[i] == index && cfg.close_malformed_at[i+1] == row) return cfg.close_malformed_at[i+2];
    end
    return -1;
  endfunction

  // row item placed at a full stamp, ahead of the serial rule of add_row
  function void add_row_at(sam_row_item item, longint full_stamp);
    sam_stream_entry entry;
    entry = new();
    entry.item = item;
    entry.stamp = full_stamp;
    serial++;
    pending.push_back(entry);
  endfunction

  // Copies placed against the close of a block. The stream is assumed in row order without skew,
  // so the block's own rows end at stamp base + 255 and the next entries follow.
  function void add_close_copies(int handle, int index, longint base);
    sam_row_item copy;
    sam_stream_entry entry;
    int row;
    int kind;
    longint after_rows;
    after_rows = (base + NUM_ROWS) * 4096;

    // Copy with other bytes behind the block's rows, cut by a flush at a chosen beat
    for (int i = 0; i + 3 < cfg.cut_at.size(); i += 4) begin
      if (cfg.cut_at[i] != index) continue;
      row = cfg.cut_at[i+1];
      copy = row_of(handle, index, row);
      for (int c = 0; c < NUM_COLS; c++) copy.data[c] = 8'(sam_rand::range(0, 255));
      copy.packed_beats = 1'b1;
      entry = new();
      entry.marker = MARK_FLUSH;
      entry.value = cfg.cut_at[i+2];
      entry.values.push_back(cfg.cut_at[i+3]);
      entry.stamp = after_rows - 3;
      pending.push_back(entry);
      add_row_at(copy, after_rows - 2);
    end

    // The withheld row sent last and malformed closes the block, and a well-formed copy follows at once
    for (int i = 0; i + 2 < cfg.close_malformed_at.size(); i += 3) begin
      if (cfg.close_malformed_at[i] != index) continue;
      row = cfg.close_malformed_at[i+1];
      kind = cfg.close_malformed_at[i+2];
      copy = row_of(handle, index, row);
      copy.packed_beats = 1'b1;
      case (kind)
        0: begin
          copy.form = FORM_BAD_KEEP;
          copy.form_beat = BEATS_PER_ROW - 1;
        end
        1: begin
          copy.form = FORM_BAD_KEEP;
          copy.form_beat = 3;
          copy.keep_value = 16'hFFF0;
        end
        default: begin
          copy.form = FORM_SHORT;
          copy.form_beat = 5;
        end
      endcase
      add_row_at(copy, after_rows - 2);
      copy = row_of(handle, index, row);
      copy.packed_beats = 1'b1;
      copy.gap_before = 0;
      add_row_at(copy, after_rows - 1);
    end

    // Exact copy a chosen number of idle cycles behind the row that closes the block: its 256th
    // row, or the first row of the entry two on when a row is withheld
    for (int i = 0; i + 2 < cfg.behind_at.size(); i += 3) begin
      bit whole;
      if (cfg.behind_at[i] != index) continue;
      row = cfg.behind_at[i+1];
      copy = new(number_of(index), row);
      copy.block_index = index;
      for (int c = 0; c < NUM_COLS; c++) copy.data[c] = 8'(sm_sent_byte(handle, row, c));
      copy.packed_beats = 1'b1;
      copy.gap_before = cfg.behind_at[i+2];
      whole = 1'b1;
      for (int r = 0; r < NUM_ROWS; r++) if (sm_row_state(handle, r) == SM_ROW_MISSING) whole = 1'b0;
      add_row_at(copy, whole ? after_rows - 1 : (base + 2 * NUM_ROWS) * 4096 + 4095);
    end
  endfunction

  // release rows that no later block can precede, late copies after the first row of a block
  function void release_rows(longint limit, int late_for);
    sam_stream_entry ready[$];
    sam_stream_entry keep[$];
    bit late_done;
    foreach (pending[i]) begin
      if (pending[i].stamp < limit * 4096) ready.push_back(pending[i]);
      else keep.push_back(pending[i]);
    end
    ready.sort() with (item.stamp);
    pending   = keep;
    late_done = 1'b0;
    foreach (ready[i]) begin
      queue.push_back(ready[i]);
      if (!late_done && ready[i].item != null && ready[i].item.block_index == late_for) begin
        add_late_rows(late_for);
        late_done = 1'b1;
      end
    end
  endfunction

  // copies of rows of the block two numbers back, which has closed
  function void add_late_rows(int index);
    int handle;
    sam_row_item item;
    int unsigned number;
    if (cfg.late_rows == 0 || index < 2) return;
    if (cfg.jump_block >= 0 && index - 2 < cfg.jump_block && index >= cfg.jump_block) return;
    if (cfg.jump2_block >= 0 && index - 2 < cfg.jump2_block && index >= cfg.jump2_block) return;
    foreach (cfg.reset_blocks[i]) begin
      if (index - 2 <= cfg.reset_blocks[i] && index > cfg.reset_blocks[i]) return;
    end
    number = number_of(index - 2);
    if (!sent_handle.exists(number)) return;
    handle = sent_handle[number];
    for (int i = 0; i < cfg.late_rows; i++) begin
      item = row_of(handle, index - 2, sam_rand::range(0, NUM_ROWS - 1));
      queue.push_back(entry_of(item));
    end
  endfunction

  // Copies of rows of this block and of the block three back, sent when no block is open.
  // Both are late against the newest block opened and must not reopen a block.
  function void add_tail_late_rows(int index);
    int unsigned number;
    for (int back = 0; back <= 3 && back <= index; back += 3) begin
      number = number_of(index - back);
      if (!sent_handle.exists(number)) continue;
      queue.push_back(entry_of(row_of(sent_handle[number], index - back, 5 + back)));
    end
  endfunction

  static function sam_stream_entry entry_of(sam_row_item item);
    sam_stream_entry entry;
    entry = new();
    entry.item = item;
    return entry;
  endfunction

  // Exact copies of the bad rows of a block, sent after its close at the chosen moment, and the
  // mode change that follows when asked for
  function void add_rewrites(int index);
    int count;
    int moment;
    int rows[$];
    sam_stream_entry entry;
    sam_row_item item;
    int handle;
    moment = cfg.rewrite_moment(index, count);
    if (moment >= 0 && sent_handle.exists(number_of(index))) begin
      handle = sent_handle[number_of(index)];
      for (int row = 0; row < NUM_ROWS; row++) if (cfg.bad_tracks[row%NUM_TRACKS]) rows.push_back(row);
      for (int i = rows.size() - 1; i > 0; i--) begin
        int other;
        int keep;
        other = sam_rand::range(0, i);
        keep = rows[i];
        rows[i] = rows[other];
        rows[other] = keep;
      end
      entry = new();
      entry.marker = MARK_WAIT_EVENT;
      entry.value = index;
      entry.values.push_back(moment);
      queue.push_back(entry);
      for (int i = 0; i < count && i < rows.size(); i++) begin
        item = new(number_of(index), rows[i]);
        item.block_index = index;
        for (int c = 0; c < NUM_COLS; c++) item.data[c] = 8'(sm_sent_byte(handle, rows[i], c));
        item.packed_beats = 1'b1;
        if (cfg.flags_on) begin
          item.flags = random_flags(cfg.flag_rewrite_pct);
          add_junk_flags(item);
        end
        queue.push_back(entry_of(item));
      end
      entry = new();
      entry.marker = MARK_REWRITE_SENT;
      entry.value = index;
      entry.values.push_back(moment);
      queue.push_back(entry);
    end
    if (index == cfg.mode_block) add_marker(MARK_MODE, index);
  endfunction

  // whole stream, a block ahead of the driver
  task run();
    for (int index = 0; index < cfg.blocks; index++) begin
      bit after_reset;
      longint unsigned saved_state;
      after_reset = cfg.resets_before(index) != cfg.resets_before(index - 1);
      wait_room();
      saved_state = sam_rand::state;
      if (own_rand) sam_rand::state = stream_state;
      if ((cfg.jump_block >= 0 && index == cfg.jump_block) || (cfg.jump2_block >= 0 && index == cfg.jump2_block)
          || after_reset || (cfg.flush_block >= 0 && index == cfg.flush_block + 1)
          || cfg.reread_src.exists(index) || cfg.fw_ops.exists(index)) begin
        release_rows(RELEASE_ALL, -1);
      end
      if (cfg.fw_ops.exists(index)) begin
        foreach (cfg.fw_ops[index][k]) begin
          sam_stream_entry entry;
          entry = new();
          entry.marker = MARK_FIRMWARE;
          entry.value = index;
          entry.text = cfg.fw_ops[index][k];
          queue.push_back(entry);
        end
      end
      if (cfg.flush_block >= 0 && index == cfg.flush_block + 1) add_marker(MARK_FLUSH, 0);
      if (after_reset) add_marker(MARK_RESET, 0);
      add_marker(MARK_BLOCK_START, index);
      if (cfg.deadline_cycle.size() > 0)
        add_marker(MARK_DEADLINE, cfg.deadline_cycle[index%cfg.deadline_cycle.size()]);
      if (index == cfg.stall_block) add_marker(MARK_HOST_STALL, cfg.stall_cycles);
      add_stream_markers(index);
      schedule_block(index);
      release_rows(longint'(index + 1) * NUM_ROWS, index);
      if (index == cfg.tail_late_block) add_tail_late_rows(index);
      add_rewrites(index);
      if (own_rand) begin
        stream_state = sam_rand::state;
        sam_rand::state = saved_state;
      end
    end
    release_rows(RELEASE_ALL, -1);
    if (cfg.fw_ops.exists(cfg.blocks)) begin
      foreach (cfg.fw_ops[cfg.blocks][k]) begin
        sam_stream_entry entry;
        entry = new();
        entry.marker = MARK_FIRMWARE;
        entry.value = cfg.blocks;
        entry.text = cfg.fw_ops[cfg.blocks][k];
        queue.push_back(entry);
      end
    end
    add_marker(MARK_END, 0);
  endtask

  // keep about two blocks of rows queued
  task wait_room();
    while (queue.size() > 2 * NUM_ROWS) @(posedge vif.clk);
  endtask

  function void free_all();
    foreach (read_handles[number]) foreach (read_handles[number][k]) sm_block_free(read_handles[number][k]);
    foreach (retired_handles[k]) sm_block_free(retired_handles[k]);
    read_handles.delete();
    retired_handles.delete();
    sent_handle.delete();
  endfunction
endclass
