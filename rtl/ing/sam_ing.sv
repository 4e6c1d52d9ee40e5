// Ingest

module sam_ing
  import sam_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  rd_tvalid,
    output logic                                  rd_tready,
    input  word_t                                 rd_tdata,
    input  logic                 [          15:0] rd_tkeep,
    input  logic                                  rd_tlast,
    input  logic                 [RD_TUSER_W-1:0] rd_tuser,
           sam_bufport_if.client                  buf_port,
           sam_rstrd_if.server                    rst_rd,
           sam_rstwr_if.server                    rst_wr,
           sam_stage_if.server                    stage,
           sam_rflag_if.server                    rflag,
           sam_slot_if.ingest                     slot,
           sam_dtd_if.ingest                      dtd,
           sam_cfg_if.sink                        cfg,
           sam_stat_if.ingest                     stat,
           sam_accin_if.ingest                    acc_out
);

  // Four block records cover two open blocks and two waiting for their close walk. A block
  // that opens while none is free is dropped and its missing rows go unreported, which only
  // a run of short malformed rows of changing block numbers can cause.
  localparam int NUM_ENTRIES = 4;
  localparam int ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int BEAT_W = 4;
  localparam int COUNT_W = 9;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(NUM_SLICES - 1);
  localparam logic [BEAT_W-1:0] PAST_BEAT = BEAT_W'(NUM_SLICES);
  localparam logic [15:0] KEEP_FULL = 16'hffff;
  localparam logic [15:0] KEEP_LAST = 16'h7fff;
  localparam word_t LAST_BEAT_BYTES_MASK = {8'h00, {(8 * LAST_BEAT_BYTES) {1'b1}}};

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic row_end;
    logic well_formed;
    logic flag;
    logic store;
    logic tracked;
    entry_t entry;
    slot_t slot;
    row_t row;
    track_t track;
    logic close_a;
    entry_t entry_a;
    logic close_b;
    entry_t entry_b;
    logic stage_end;
    stage_idx_t stage_entry;
  } event_t;

  // input register
  logic                     in_beat;
  logic                     in_write_mode;
  logic                     in_valid;
  logic                     discard;
  word_t                    in_data;
  logic       [       15:0] in_keep;
  logic                     in_last;
  logic       [TUSER_W-1:0] in_user;
  logic                     flush_pending;
  track_t                   in_track;
  row_t                     in_row;
  blk_t                     in_block;

  // open blocks, two positions
  logic       [        1:0] open_valid;
  logic       [        1:0] open_valid_next;
  blk_t                     open_block        [2];
  row_map_t                 open_seen         [2];
  count_t                   open_count        [2];
  logic       [        1:0] open_store;
  slot_t                    open_slot         [2];
  logic       [        1:0] open_tracked;
  entry_t                   open_entry        [2];
  logic                     older_pos;
  logic                     newest_valid;
  blk_t                     newest_block;

  // row in progress
  logic                     row_active;
  beat_t                    row_beat;
  logic       [TUSER_W-1:0] row_user;
  logic                     row_bad;
  logic                     row_take;
  logic                     row_pos;
  logic                     row_completes;
  logic                     row_stage;
  stage_idx_t               row_stage_entry;

  // decision
  logic       [        1:0] open_live;
  logic                     newest_live;
  logic                     first_beat;
  beat_t                    beat;
  logic       [        1:0] hit;
  logic                     head_hit;
  logic                     hit_pos;
  blk_t                     gap               [2];
  logic       [        1:0] gap_close;
  blk_t                     distance;
  blk_t                     port_block;
  blk_t                     port_from_row;
  logic                     advance;
  logic                     late_window;
  logic                     head_open;
  logic                     head_late;
  logic       [        1:0] head_close;
  logic       [        1:0] pre_close;
  logic                     new_pos;
  logic                     new_tracked;
  logic                     new_store;
  logic                     open_event;
  logic                     take_beat;
  logic                     cur_pos;
  logic                     cur_store;
  slot_t                    cur_slot;
  logic                     cur_tracked;
  entry_t                   cur_entry;
  row_t                     cur_row;
  logic                     seen_hit;
  logic                     completes_now;
  logic                     keep_ok;
  logic                     last_ok;
  logic                     user_ok;
  logic                     row_bad_now;
  logic                     row_end;
  logic                     row_cut;
  logic                     post_close;
  logic                     first_close_pos;

  // staging
  logic                     stage_hit;
  slot_t                    stage_slot;
  logic                     stage_claim;
  logic                     claim_taken;
  stage_idx_t               claim_index;
  logic                     stage_now;
  stage_idx_t               stage_entry;
  logic                     stage_beat;
  logic                     stage_write;
  stage_idx_t               stage_write_entry;
  slice_t                   stage_write_slice;
  logic                     stage_commit;
  logic                     stage_busy;
  logic                     walk_busy;
  logic                     idle_now;

  // pipeline
  event_t                   ev_next;
  event_t                   ev1;
  event_t                   ev2;
  event_t                   ev3;
  logic                     beat_take;
  logic                     s1_beat;
  logic                     s1_first;
  word_t                    s1_data;
  gf_t                      syn1;
  gf_t                      syn2;
  logic                     syn_zero;
  logic                     report;
  logic                     flag_write;
  flag_word_t               pair_flags;
  lane_map_t                held_flags;
  logic                     acc_take;

  // block records
  logic                     free_any;
  entry_t                   free_index;
  entry_t                   read_index;
  row_map_t                 read_arrived;
  row_map_t                 read_exact;
  blk_t                     read_block;
  slot_t                    read_slot;
  logic                     read_store;
  logic                     release_valid;
  entry_t                   release_index;

  // capture beats, the port is never back-pressured
  assign rd_tready = rst_n;

  // Capture the mode with each beat, to keep the mode register's fan-out off the block-open
  // path. The mode changes only while ingest reports idle, which needs a cycle with no beat on
  // the port, so the captured mode is the one in force when the beat is handled.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat       <= 1'b0;
      in_write_mode <= 1'b0;
      flush_pending <= 1'b0;
    end else begin
      in_beat       <= rd_tvalid;
      in_write_mode <= cfg.mode_write;
      flush_pending <= cfg.flush;
    end
  end

  // Write mode discards each beat in the cycle it is handled
  assign in_valid = in_beat && !in_write_mode;
  assign discard  = in_beat && in_write_mode;

  always_ff @(posedge clk) begin
    if (rd_tvalid) begin
      in_data <= rd_tdata;
      in_keep <= rd_tkeep;
      in_last <= rd_tlast;
      in_user <= rd_tuser[TUSER_W-1:0];
    end
  end

  assign in_track    = in_user[TU_TRACK_LSB+:$bits(track_t)];
  assign in_row      = in_user[TU_ROW_LSB+:$bits(row_t)];
  assign in_block    = in_user[TU_BLOCK_LSB+:$bits(blk_t)];

  // A flush closes every open block ahead of the beat of its cycle, and the rest of a row
  // in flight is discarded.
  assign open_live   = flush_pending ? 2'b00 : open_valid;
  assign newest_live = newest_valid && !flush_pending;
  assign first_beat  = !row_active;
  assign beat        = first_beat ? '0 : row_beat;

  // compare the row's block with the open ones
  for (genvar p = 0; p < 2; p++) begin : g_position
    assign hit[p] = open_live[p] && open_block[p] == in_block;
    assign gap_close[p] = open_live[p] && !gap[p][15] && gap[p][14:1] != '0;
  end

  assign head_hit    = |hit;
  assign hit_pos     = hit[1];
  assign advance     = !distance[15] && distance != '0;
  assign late_window = distance == '0 || distance >= 16'hfffd;

  // classify a row by its block number
  always_comb begin
    head_open  = 1'b0;
    head_late  = 1'b0;
    head_close = 2'b00;
    if (!head_hit) begin
      if (!newest_live) begin
        head_open = 1'b1;
      end else if (advance) begin
        head_open  = 1'b1;
        head_close = gap_close;
        if ((open_live & ~gap_close) == 2'b11) begin
          head_close[older_pos] = 1'b1;
        end
      end else if (late_window) begin
        head_late = 1'b1;
      end else begin
        head_open  = 1'b1;
        head_close = open_live;
      end
    end
  end

  assign open_event = in_valid && first_beat && head_open;
  assign pre_close = flush_pending ? open_valid : (in_valid && first_beat) ? head_close : 2'b00;
  assign new_pos = open_live[0] && !head_close[0];
  assign new_tracked = free_any;
  assign new_store = new_tracked && slot.free_ok;

  // slot request, the sequencer moves free_slot on in the next cycle
  assign slot.alloc = open_event && new_store;
  assign slot.alloc_block = in_block;
  assign slot.drop = open_event && !new_store;
  assign slot.drop_block = in_block;
  assign slot.open_jump = open_event && newest_live && !advance && !late_window;

  // target of the current beat
  assign take_beat = first_beat ? (head_hit || head_open) : (row_take && !flush_pending);
  assign cur_pos = first_beat ? (head_hit ? hit_pos : new_pos) : row_pos;
  assign cur_row = first_beat ? in_row : row_user[TU_ROW_LSB+:$bits(row_t)];

  always_comb begin
    if (first_beat && !head_hit) begin
      cur_store   = new_store;
      cur_slot    = slot.free_slot;
      cur_tracked = new_tracked;
      cur_entry   = free_index;
    end else begin
      cur_store   = open_store[cur_pos];
      cur_slot    = open_slot[cur_pos];
      cur_tracked = open_tracked[cur_pos];
      cur_entry   = open_entry[cur_pos];
    end
  end

  assign seen_hit = open_seen[hit_pos][in_row];
  assign completes_now = first_beat ?
      (head_hit && !seen_hit && open_count[hit_pos] == count_t'(NUM_ROWS - 1)) : row_completes;

  // row format checks
  assign keep_ok = (beat == LAST_BEAT) ? in_keep == KEEP_LAST :
      (beat < LAST_BEAT && in_keep == KEEP_FULL);
  assign last_ok = in_last == (beat == LAST_BEAT);
  assign user_ok = first_beat ? in_track == in_row[$bits(track_t)-1:0] : in_user == row_user;
  assign row_bad_now = (!first_beat && row_bad) || !keep_ok || !last_ok || !user_ok;
  assign row_end = in_valid && in_last && take_beat;
  assign post_close = row_end && completes_now;

  // A row cut by a flush is its row's latest copy and not well-formed, so it ends beside the
  // closes of the flush, as a missing row. The mode test keeps a take left over from read mode
  // off write-mode rows.
  assign row_cut = flush_pending && row_active && row_take && !in_write_mode;

  // Name the slots that close with this beat, ahead of the close walk, so that the sequencer can
  // open their staging windows for a late row on the next beat. A flush opens no window.
  always_comb begin
    slot.closing = '0;
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (open_store[p] && open_slot[p] == slot_t'(s) &&
            ((pre_close[p] && !flush_pending) || (post_close && cur_pos == 1'(p)))) begin
          slot.closing[s] = 1'b1;
        end
      end
    end
  end

  // update the open blocks
  always_comb begin
    open_valid_next = open_valid & ~pre_close;
    if (open_event) begin
      open_valid_next[new_pos] = 1'b1;
    end
    if (post_close) begin
      open_valid_next[cur_pos] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid   <= '0;
      newest_valid <= 1'b0;
      older_pos    <= 1'b0;
    end else begin
      open_valid <= open_valid_next;
      if (open_event) begin
        newest_valid <= 1'b1;
        older_pos    <= !new_pos;
      end else if (flush_pending) begin
        newest_valid <= 1'b0;
      end
    end
  end

  // Keep the distances of the row's block from the newest and the open blocks in registers,
  // formed from the port and from the block numbers of the next cycle, so that the classification
  // of a row starts at registers rather than at three subtractions.
  assign port_block = rd_tuser[TU_BLOCK_LSB+:$bits(blk_t)];
  assign port_from_row = port_block - in_block;

  always_ff @(posedge clk) begin
    if (rd_tvalid) begin
      distance <= open_event ? port_from_row : port_block - newest_block;
    end else if (open_event) begin
      distance <= '0;
    end
    for (int p = 0; p < 2; p++) begin
      if (rd_tvalid) begin
        gap[p] <= (open_event && new_pos == 1'(p)) ? port_from_row : port_block - open_block[p];
      end else if (open_event && new_pos == 1'(p)) begin
        gap[p] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_event) begin
      newest_block <= in_block;
    end
    for (int p = 0; p < 2; p++) begin
      if (open_event && new_pos == 1'(p)) begin
        open_block[p]   <= in_block;
        open_seen[p]    <= row_map_t'(1) << in_row;
        open_count[p]   <= count_t'(1);
        open_store[p]   <= new_store;
        open_slot[p]    <= slot.free_slot;
        open_tracked[p] <= new_tracked;
        open_entry[p]   <= free_index;
      end else if (in_valid && first_beat && head_hit && hit_pos == 1'(p)) begin
        open_seen[p][in_row] <= 1'b1;
        if (!seen_hit) begin
          open_count[p] <= open_count[p] + count_t'(1);
        end
      end
    end
  end

  // row framing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_active    <= 1'b0;
      row_beat      <= '0;
      row_bad       <= 1'b0;
      row_take      <= 1'b0;
      row_stage     <= 1'b0;
      row_pos       <= 1'b0;
      row_completes <= 1'b0;
    end else begin
      if (in_beat) begin
        row_active <= !in_last;
      end
      if (in_valid) begin
        row_beat  <= (beat == PAST_BEAT) ? PAST_BEAT : beat + beat_t'(1);
        row_bad   <= row_bad_now;
        row_take  <= take_beat;
        row_stage <= stage_now;
        if (first_beat) begin
          row_pos         <= cur_pos;
          row_completes   <= completes_now;
          row_stage_entry <= claim_index;
        end
      end else if (flush_pending) begin
        row_take  <= 1'b0;
        row_stage <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && first_beat) begin
      row_user <= in_user;
    end
  end

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.late_row      <= 1'b0;
      stat.dup_row       <= 1'b0;
      stat.malformed_row <= 1'b0;
      stat.rd_discard    <= 1'b0;
      stat.staged        <= 1'b0;
      stat.rd_idle       <= 1'b0;
    end else begin
      stat.late_row      <= in_valid && first_beat && head_late;
      stat.dup_row       <= in_valid && first_beat && head_hit && seen_hit;
      stat.malformed_row <= row_end && row_bad_now;
      stat.rd_discard    <= discard;
      stat.staged        <= stage_commit;
      stat.rd_idle       <= idle_now;
    end
  end

  // closes of this cycle, older block first, then the event of the row end
  assign first_close_pos = (pre_close == 2'b11) ? older_pos : pre_close[1];

  always_comb begin
    ev_next = '0;
    ev_next.row_end = row_end || row_cut;
    ev_next.well_formed = !row_bad_now && !row_cut;
    ev_next.flag = first_beat ? in_user[TU_FLAG_BIT] : row_user[TU_FLAG_BIT];
    ev_next.store = cur_store;
    ev_next.tracked = cur_tracked;
    ev_next.entry = cur_entry;
    ev_next.slot = cur_slot;
    ev_next.row = cur_row;
    ev_next.track = cur_row[$bits(track_t)-1:0];
    ev_next.entry_a = open_entry[first_close_pos];
    ev_next.entry_b = open_entry[!first_close_pos];
    ev_next.stage_end = in_valid && in_last && stage_now;
    ev_next.stage_entry = stage_entry;
    if (pre_close != 2'b00) begin
      if (open_tracked[first_close_pos]) begin
        ev_next.close_a = 1'b1;
        ev_next.close_b = pre_close == 2'b11 && open_tracked[!first_close_pos];
      end else if (pre_close == 2'b11 && open_tracked[!first_close_pos]) begin
        ev_next.close_a = 1'b1;
        ev_next.entry_a = open_entry[!first_close_pos];
      end
    end else if (post_close && cur_tracked) begin
      ev_next.close_a = 1'b1;
      ev_next.entry_a = cur_entry;
    end
  end

  // buffer write and syndrome beat
  assign beat_take = in_valid && take_beat && beat <= LAST_BEAT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_port.req_valid <= 1'b0;
      s1_beat            <= 1'b0;
      ev1                <= '0;
      ev2                <= '0;
      ev3                <= '0;
    end else begin
      buf_port.req_valid <= beat_take && cur_store;
      s1_beat            <= beat_take || stage_beat;
      ev1                <= ev_next;
      ev2                <= ev1;
      ev3                <= ev2;
    end
  end

  always_ff @(posedge clk) begin
    // Load on every handled beat to keep the late-row decision off this wide enable. Each
    // user of the word qualifies it with its own valid.
    if (in_valid) begin
      s1_first <= beat == '0;
      s1_data  <= (beat == LAST_BEAT) ? in_data & LAST_BEAT_BYTES_MASK : in_data;
    end
    if (beat_take) begin
      buf_port.req_slot  <= cur_slot;
      buf_port.req_slice <= slice_t'(beat);
      buf_port.req_row   <= cur_row;
    end
  end

  assign buf_port.req_write = 1'b1;
  assign buf_port.req_wdata = s1_data;

  // row syndromes, two stages
  sam_ing_syn u_syn (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(s1_beat),
      .beat_first(s1_first),
      .beat_data(s1_data),
      .syn1(syn1),
      .syn2(syn2)
  );

  assign syn_zero = syn1 == '0 && syn2 == '0;
  assign report   = ev3.row_end && ev3.well_formed;

  // row status table
  sam_ing_rst u_rst (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(report && ev3.store),
      .write_slot(ev3.slot),
      .write_row(ev3.row),
      .write_s1(syn1),
      .write_s2(syn2),
      .rd(rst_rd),
      .wr(rst_wr)
  );

  // Write each flag word beside the buffer write of its pair's second beat, or of beat 10 for
  // word 5, so the table follows the buffer. The latest copy of a duplicate row wins, and a
  // malformed copy leaves its row missing, whose flags the syndrome pass ignores.
  assign flag_write = buf_port.req_valid &&
      (buf_port.req_slice[0] || buf_port.req_slice == slice_t'(LAST_BEAT));

  sam_ing_flag u_flag (
      .clk(clk),
      .rst_n(rst_n),
      .port_valid(rd_tvalid),
      .port_flags(rd_tuser[TU_BYTE_FLAG_LSB+:SLICE_COLS]),
      .beat_odd(beat[0]),
      .beat_last(beat == LAST_BEAT),
      .pair_flags(pair_flags),
      .held_flags(held_flags),
      .write_valid(flag_write),
      .write_slot(buf_port.req_slot),
      .write_row(buf_port.req_row),
      .write_word(flag_idx_t'(buf_port.req_slice[$bits(slice_t)-1:1])),
      .rflag(rflag)
  );

  // accumulation events of slot-holding blocks
  assign acc_take = in_valid && take_beat && cur_store;

  sam_ing_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cfg.accum_enable),
      .open_valid(slot.alloc),
      .open_slot(slot.free_slot),
      .flush(flush_pending),
      .pre_close(pre_close),
      .older_pos(older_pos),
      .pos_store(open_store),
      .pos_slot(open_slot),
      .post_close(post_close),
      .take_valid(acc_take),
      .take_first(first_beat),
      .take_last(in_last),
      .take_bad(row_bad_now),
      .take_dup(head_hit && seen_hit),
      .take_slot(cur_slot),
      .take_keep(in_keep),
      .take_flags(held_flags),
      .write_valid(buf_port.req_valid),
      .write_slot(buf_port.req_slot),
      .write_row(buf_port.req_row),
      .write_slice(buf_port.req_slice),
      .write_data(s1_data),
      .acc_out(acc_out)
  );

  // block records
  sam_ing_pool #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .free_any(free_any),
      .free_index(free_index),
      .alloc_valid(open_event && new_tracked),
      .alloc_index(free_index),
      .alloc_block(in_block),
      .alloc_store(new_store),
      .alloc_slot(slot.free_slot),
      .mark_valid(ev3.row_end && ev3.tracked),
      .mark_index(ev3.entry),
      .mark_row(ev3.row),
      .mark_arrived(ev3.well_formed),
      .mark_exact(ev3.well_formed && syn_zero),
      .release_valid(release_valid),
      .release_index(release_index),
      .read_index(read_index),
      .read_arrived(read_arrived),
      .read_exact(read_exact),
      .read_block(read_block),
      .read_slot(read_slot),
      .read_store(read_store)
  );

  // reports in stream order and close events
  sam_ing_walk #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(report || ev3.close_a),
      .push_report(report),
      .push_track(ev3.track),
      .push_exact(syn_zero && !ev3.flag),
      .push_close_a(ev3.close_a),
      .push_entry_a(ev3.entry_a),
      .push_close_b(ev3.close_b),
      .push_entry_b(ev3.entry_b),
      .read_index(read_index),
      .read_arrived(read_arrived),
      .read_exact(read_exact),
      .read_block(read_block),
      .read_slot(read_slot),
      .read_store(read_store),
      .release_valid(release_valid),
      .release_index(release_index),
      .row_valid(dtd.row_valid),
      .row_track(dtd.row_track),
      .row_exact(dtd.row_exact),
      .miss_valid(dtd.miss_valid),
      .miss_tracks(dtd.miss_tracks),
      .dead(dtd.dead),
      .close_valid(slot.close_valid),
      .close_slot(slot.close_slot),
      .close_block(slot.close_block),
      .close_arrived(slot.close_arrived),
      .close_exact(slot.close_exact),
      .close_mask(slot.close_mask),
      .close_erase_off(slot.close_erase_off),
      .active(walk_busy)
  );

  // newest block, the reference of the late-row rule
  assign slot.newest_valid = newest_valid;
  assign slot.newest_block = newest_block;

  // a late row of a block whose staging window is open, lowest slot first
  always_comb begin
    stage_hit  = 1'b0;
    stage_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot.stage_open[s] && slot.stage_block[s] == in_block) begin
        stage_hit  = 1'b1;
        stage_slot = slot_t'(s);
      end
    end
  end

  assign stage_claim = in_valid && first_beat && head_late && stage_hit;
  assign stage_now   = first_beat ? claim_taken : (row_stage && !flush_pending);
  assign stage_entry = first_beat ? claim_index : row_stage_entry;
  assign stage_beat  = in_valid && stage_now && beat <= LAST_BEAT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_write <= 1'b0;
    end else begin
      stage_write <= stage_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_beat) begin
      stage_write_entry <= stage_entry;
      stage_write_slice <= slice_t'(beat);
    end
  end

  sam_ing_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .window_open(slot.stage_open),
      .release_valid(slot.release_valid),
      .release_slot(slot.release_slot),
      .flush(flush_pending),
      .claim_valid(stage_claim),
      .claim_slot(stage_slot),
      .claim_row(in_row),
      .claim_taken(claim_taken),
      .claim_index(claim_index),
      .abort_valid(flush_pending && row_active && row_stage),
      .abort_index(row_stage_entry),
      .write_valid(stage_write),
      .write_index(stage_write_entry),
      .write_slice(stage_write_slice),
      .write_data(s1_data),
      .write_flags(pair_flags),
      .end_valid(ev3.stage_end),
      .end_index(ev3.stage_entry),
      .end_index_next(ev2.stage_entry),
      .end_ok(ev3.well_formed && !ev3.flag && syn_zero),
      .commit(stage_commit),
      .busy(stage_busy),
      .stage(stage)
  );

  // idle for a mode change: nothing open, in flight or being walked, and no beat arriving
  assign idle_now = !rd_tvalid && !in_beat && !row_active && open_valid == '0 &&
      !(ev1.row_end || ev1.close_a || ev1.stage_end) &&
      !(ev2.row_end || ev2.close_a || ev2.stage_end) &&
      !(ev3.row_end || ev3.close_a || ev3.stage_end) && !walk_busy && !stage_busy;

  logic unused_cfg;
  assign unused_cfg = ^{cfg.cap, cfg.deadline, cfg.vote_thr, cfg.dtd_window,
                        cfg.dtd_dead_thr, cfg.dtd_live_thr, cfg.dtd_restart, cfg.mode_pending,
                        cfg.wr_block, cfg.wr_block_we, cfg.retry_limit, cfg.vfy_timeout,
                        cfg.hold_cycles, buf_port.req_ready, buf_port.rsp_valid,
                        buf_port.rsp_rdata, cfg.flag_limit};

endmodule
