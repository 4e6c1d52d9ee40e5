// Scoreboard: descriptors, host data and buffer words against the model

class sam_scoreboard;
  sam_tb_cfg cfg;
  sam_ingest_model ingest;
  sam_host_sink host;
  int next_open;

  // outcome counts
  int descriptors;
  int data_blocks;
  int drop_records;
  int dropped_blocks;
  int clean_blocks;
  int failed_blocks;
  int early_blocks;
  int preempt_blocks;
  int deadline_blocks;
  int cap_blocks;
  int max_early_h;
  int pp_blocks;
  int erase_off_blocks;
  int undecoded_blocks;
  int wrong_clean_blocks;
  int redecoded_blocks;
  int redecoded_clean;
  int held_blocks;
  int staged_rows;
  int store_full_rows;
  int late_discarded;
  int exact_clean_blocks;
  int hold;

  // retained read in the model, and the combined blocks
  int retained_handle = -1;
  int unsigned retained_number;
  int combined_blocks;
  int combined_clean;
  int combined_exact_clean;
  int reread_failed_alone;
  int retained_blocks;
  int combine_taken_total;
  longint unsigned combine_pass_max;
  longint unsigned combine_pass_sum;
  longint unsigned combine_start_max;
  longint unsigned plain_repass_max;
  int combine_expected[int];
  int erase_off_decodes;
  int hold_ends_by_slots;

  // model h and early end of each long-decode block, by block number
  int long_end_h[int unsigned];
  bit long_end_early[int unsigned];
  longint unsigned h2_latency_of[int unsigned];

  // descriptor of each scored block, and its time from the last row to the end of h 2, by block number
  desc_t end_desc[int unsigned];
  longint h2_from_last_row[int unsigned];

  // descriptors and drop records of a run kept in a file, or compared with those of an earlier
  // run of the stream, by the open index of the block (the first block of a drop record)
  int desc_file;
  desc_t other_run[int];
  bit other_combined[int];
  desc_t other_drops[int];
  desc_t other_data[int];
  int compared_data;
  bit other_seen[string];
  int compared_blocks;
  int compare_skipped;
  int compared_drops;

  // C2 syndrome accumulation: the model's deterministic outcomes of the scored blocks, the blocks
  // that the model lets accumulate but that fell back on timing, and the descriptors read with
  // ACCUMULATED, all since the last reset
  int acc_model_yes;
  int acc_model_disabled;
  int acc_model_dup;
  int acc_timing;
  int reg_accum;
  int flag_maps_checked;

  // first decodes: close to the first column job, the 400-cycle rule's start to that job, and close
  // to the end of half-iteration 2, over every block and over the accumulated ones
  longint unsigned job_from_close_max[2];
  longint unsigned job_from_close_sum[2];
  longint unsigned job_from_start_max[2];
  longint unsigned job_from_start_sum[2];
  longint unsigned h2_from_close_max[2];
  longint unsigned h2_from_close_sum[2];
  int job_count[2];
  int rule_checked;
  int rule_over;
  string rule_late;

  // staging store occupancy of scored blocks, from the row's arrival to its release
  longint unsigned stage_start[$];
  longint unsigned stage_end[$];

  // counts since the last reset, as the registers hold them
  int reg_blocks;
  int reg_clean;
  int reg_failed;
  int reg_early;
  int reg_preempt;
  int reg_deadline;
  int reg_dropped;
  int reg_erase_off;
  int reg_staged;
  int reg_redecoded;
  longint reg_row_corr;
  longint reg_col_corr;
  longint reg_flagged;
  longint reg_flag_drop;
  int corr_blocks_checked;

  // byte flags: FLAG_LIMIT in force from each time on, and the figures of the scored blocks
  longint unsigned limit_time[$];
  int limit_value[$];
  longint flagged_total;
  longint dropped_total;
  int flag_blocks;
  int drop_blocks;
  int zero_jobs;
  int choices_checked;
  int choices_bad;
  int max_h;
  longint sum_h;
  desc_t records[$];

  // timing figures
  longint unsigned h2_latency_max;
  longint unsigned h2_latency_sum;
  int h2_count;
  int h2_over;
  longint unsigned decode_max;
  longint unsigned decode_sum;
  int decode_count;
  longint unsigned first_desc_time;
  longint unsigned last_desc_time;
  int drop_run_end = -1;
  int drop_run_epoch;

  // first decodes by context: time from the last row to h 2, and the wait from the end of the
  // syndrome pass to the binding
  longint h2_row_max;
  longint h2_row_sum;
  int h2_row_count;
  int h2_row_over;
  longint unsigned wait_max;
  longint unsigned wait_sum;
  int wait_count;
  int ctx_decodes[NUM_CTX];
  int retained_after_younger;
  string h2_row_late;
  int overlap_register = -1;

  function new(sam_tb_cfg cfg, sam_ingest_model ingest, sam_host_sink host);
    this.cfg = cfg;
    this.ingest = ingest;
    this.host = host;
    hold = cfg.hold >= 0 ? cfg.hold : HOLD_DEFAULT;
    note_limit(FLAG_LIMIT_DEFAULT);
    foreach (cfg.combine_expect[index]) combine_expected[index] = cfg.combine_expect[index];
    open_desc_files();
  endfunction

  function void open_desc_files();
    string path;
    int file;
    int index;
    string kind;
    desc_t value;
    if ($value$plusargs("desc_log=%s", path)) begin
      desc_file = $fopen(path, "w");
      if (desc_file == 0) $fatal(1, "cannot write %s", path);
    end
    if ($value$plusargs("desc_compare=%s", path)) begin
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "no descriptors of the first run in %s", path);
      while ($fscanf(file, "%s %d %h\n", kind, index, value) == 3) begin
        if (kind == "drop") begin
          other_drops[index] = value;
        end else if (kind == "data") begin
          other_data[index] = value;
        end else begin
          other_run[index] = value;
          other_combined[index] = value[DB_COMBINED];
        end
      end
      $fclose(file);
      sam_report::note($sformatf("%0d descriptors and %0d drop records of the first run read from %s",
                                 other_run.size(), other_drops.size(), path));
    end
  endfunction

  // A block combined in either run is left out, and RETAINED and ACCUMULATED may differ. The drained
  // bytes are compared by their digest.
  function void log_descriptor(int index, desc_t got, longint unsigned data_digest);
    desc_t mine;
    desc_t theirs;
    if (desc_file != 0) begin
      $fwrite(desc_file, "block %0d %h\n", index, got);
      $fwrite(desc_file, "data %0d %h\n", index, data_digest);
    end
    if (!comparing()) return;
    other_seen[$sformatf("block %0d", index)] = 1'b1;
    if (!other_run.exists(index)) begin
      sam_report::fail($sformatf("read %0d block %0d: no descriptor in the first run", index, got[15:0]));
      return;
    end
    if (got[DB_COMBINED] || other_combined[index]) begin
      compare_skipped++;
      return;
    end
    mine = got;
    theirs = other_run[index];
    mine[DB_RETAINED] = 1'b0;
    theirs[DB_RETAINED] = 1'b0;
    mine[DB_ACCUMULATED] = 1'b0;
    theirs[DB_ACCUMULATED] = 1'b0;
    if (other_data.exists(index)) begin
      compared_data++;
      sam_report::check(desc_t'(data_digest) === other_data[index], $sformatf(
                        "read %0d block %0d: drained bytes differ from the first run", index, got[15:0]));
    end
    compared_blocks++;
    sam_report::check(mine === theirs, $sformatf("read %0d block %0d: descriptor differs from the first run:%s",
                                                 index, got[15:0], desc_diff(mine, theirs)));
  endfunction

  function bit comparing();
    return other_run.size() > 0 || other_drops.size() > 0;
  endfunction

  // Retention never changes which blocks are dropped, so every drop record matches the first run
  function void log_drop(int index, desc_t got);
    if (desc_file != 0) $fwrite(desc_file, "drop %0d %h\n", index, got);
    if (!comparing()) return;
    other_seen[$sformatf("drop %0d", index)] = 1'b1;
    if (!other_drops.exists(index)) begin
      sam_report::fail($sformatf("drop record from read %0d block %0d: none in the first run", index, got[15:0]));
      return;
    end
    compared_drops++;
    sam_report::check(got === other_drops[index], $sformatf(
                      "drop record from read %0d block %0d differs from the first run:%s", index, got[15:0],
                      desc_diff(got, other_drops[index])));
  endfunction

  // every descriptor and drop record of the first run came again
  function void check_other_seen();
    int missing;
    missing = 0;
    foreach (other_run[index]) begin
      if (other_seen.exists($sformatf("block %0d", index))) continue;
      if (missing == 0)
        sam_report::fail($sformatf("read %0d block %0d: descriptor of the first run not sent again", index,
                                   other_run[index][15:0]));
      missing++;
    end
    foreach (other_drops[index]) begin
      if (other_seen.exists($sformatf("drop %0d", index))) continue;
      if (missing == 0)
        sam_report::fail($sformatf("drop record from read %0d block %0d of the first run not sent again", index,
                                   other_drops[index][15:0]));
      missing++;
    end
    if (missing > 1) sam_report::note($sformatf("%0d records of the first run not sent again", missing));
  endfunction

  // a FLAG_LIMIT value takes effect, as the register stores it
  function void note_limit(int written);
    limit_time.push_back(cycle_now);
    limit_value.push_back(written > FLAG_LIMIT_MAX ? FLAG_LIMIT_MAX : written);
  endfunction

  function int limit_at(longint unsigned when);
    int value;
    value = FLAG_LIMIT_DEFAULT;
    foreach (limit_time[i]) if (limit_time[i] <= when) value = limit_value[i];
    return value;
  endfunction

  // start of the block's next decode seen in the decoder, now when none was seen
  function longint unsigned decode_start(sam_block_rec rec);
    if (hub.decodes.exists(rec.number) && hub.decodes[rec.number].size() > 0)
      return hub.decodes[rec.number][0].t_start;
    return cycle_now;
  endfunction

  // drop everything in flight, as a reset does
  function void reset();
    for (int i = next_open; i < ingest.opened.size(); i++) ingest.opened[i].accounted = 1'b1;
    next_open = ingest.opened.size();
    drop_run_end = -1;
    records.delete();
    reg_blocks = 0;
    reg_clean = 0;
    reg_failed = 0;
    reg_early = 0;
    reg_preempt = 0;
    reg_deadline = 0;
    reg_dropped = 0;
    reg_erase_off = 0;
    reg_staged = 0;
    reg_redecoded = 0;
    stage_start.delete();
    stage_end.delete();
    reg_row_corr = 0;
    reg_col_corr = 0;
    reg_flagged = 0;
    reg_flag_drop = 0;
    acc_model_yes = 0;
    acc_model_disabled = 0;
    acc_model_dup = 0;
    acc_timing = 0;
    reg_accum = 0;
    note_limit(FLAG_LIMIT_DEFAULT);
    if (retained_handle >= 0) sm_block_free(retained_handle);
    retained_handle = -1;
  endfunction

  function int pending();
    return ingest.opened.size() - next_open;
  endfunction

  static function logic [63:0] beat_of(desc_t desc, int beat);
    return desc[64*beat+:64];
  endfunction

  // fields that differ between two descriptors, by name
  static function string desc_diff(desc_t got, desc_t want);
    string text;
    string names[int];
    logic [63:0] g0;
    logic [63:0] w0;
    names[DB_CLEAN] = "CLEAN";
    names[DB_FAILED] = "FAILED";
    names[DB_CAP] = "CAP";
    names[DB_PREEMPT] = "PREEMPT";
    names[DB_DEADLINE] = "DEADLINE";
    names[DB_REREAD] = "REREAD";
    names[DB_DROPPED] = "DROPPED";
    names[DB_ERASE_OFF] = "ERASE_OFF";
    names[DB_UNDECODED] = "UNDECODED";
    names[DB_REDECODED] = "REDECODED";
    names[DB_WRITE] = "WRITE";
    names[DB_RETAINED] = "RETAINED";
    names[DB_COMBINED] = "COMBINED";
    names[DB_ACCUMULATED] = "ACCUMULATED";
    text = "";
    g0 = beat_of(got, 0);
    w0 = beat_of(want, 0);
    if (g0[15:0] != w0[15:0]) text = {text, $sformatf(" block %0d/%0d", g0[15:0], w0[15:0])};
    foreach (names[bit_index]) begin
      if (g0[bit_index] != w0[bit_index])
        text = {text, $sformatf(" %s %0d/%0d", names[bit_index], g0[bit_index], w0[bit_index])};
    end
    if (g0[31:30] != w0[31:30]) text = {text, " beat0 unused bits"};
    if (g0[41:32] != w0[41:32]) text = {text, $sformatf(" h %0d/%0d", g0[41:32], w0[41:32])};
    if (g0[47:42] != w0[47:42]) text = {text, $sformatf(" pp %0d/%0d", g0[47:42], w0[47:42])};
    if (g0[63:48] != w0[63:48]) text = {text, $sformatf(" flagged or dropped-block count %0d/%0d", g0[63:48], w0[63:48])};
    if (got[DB_MASK_LSB+:32] != want[DB_MASK_LSB+:32]) begin
      text = {text, $sformatf(" mask %08h/%08h", got[DB_MASK_LSB+:32], want[DB_MASK_LSB+:32])};
    end
    if (got[DB_EPS_LSB+:9] != want[DB_EPS_LSB+:9]) begin
      text = {text, $sformatf(" eps %0d/%0d", got[DB_EPS_LSB+:9], want[DB_EPS_LSB+:9])};
    end
    if (got[DB_MISSING_LSB+:9] != want[DB_MISSING_LSB+:9]) begin
      text = {text, $sformatf(" missing %0d/%0d", got[DB_MISSING_LSB+:9], want[DB_MISSING_LSB+:9])};
    end
    if (got[DB_REPLACED_LSB+:7] != want[DB_REPLACED_LSB+:7]) begin
      text = {
        text, $sformatf(" replaced %0d/%0d", got[DB_REPLACED_LSB+:7], want[DB_REPLACED_LSB+:7])
      };
    end
    if (got[111:105] != want[111:105]) text = {text, " beat1 unused bits"};
    text = {
      text, map_diff("row failing", got[DB_ROW_FAIL_LSB+:256], want[DB_ROW_FAIL_LSB+:256], 256)
    };
    text = {
      text,
      map_diff("column failing", 256'(got[DB_COL_FAIL_LSB+:NUM_COLS]), 256'(want[DB_COL_FAIL_LSB+:NUM_COLS]),
               NUM_COLS)
    };
    if (got[DB_DROP_COLS_LSB+:DROP_COUNT_W] != want[DB_DROP_COLS_LSB+:DROP_COUNT_W]) begin
      text = {
        text,
        $sformatf(
            " dropped columns %0d/%0d", got[DB_DROP_COLS_LSB+:DROP_COUNT_W], want[DB_DROP_COLS_LSB+:DROP_COUNT_W])
      };
    end
    if (got[DB_COL_FAIL_LSB+NUM_COLS+:DB_DROP_COLS_LSB-DB_COL_FAIL_LSB-NUM_COLS] != '0
        || got[DB_DROP_COLS_LSB+DROP_COUNT_W+:64-48-DROP_COUNT_W] != '0)
      text = {text, " beat8 unused bits"};
    text = {
      text,
      map_diff("column anchored", got[DB_COL_ANCHOR_LSB+:192], want[DB_COL_ANCHOR_LSB+:192], 192)
    };
    if (got[DB_TAKEN_LSB+:TAKEN_W] != want[DB_TAKEN_LSB+:TAKEN_W]) begin
      text = {text, $sformatf(" rows taken %0d/%0d", got[DB_TAKEN_LSB+:TAKEN_W], want[DB_TAKEN_LSB+:TAKEN_W])};
    end
    text = {
      text, map_diff("row exact", got[DB_ROW_EXACT_LSB+:256], want[DB_ROW_EXACT_LSB+:256], 256)
    };
    return text;
  endfunction

  static function string map_diff(string name, logic [255:0] got, logic [255:0] want, int width);
    int count;
    int first;
    count = 0;
    first = -1;
    for (int i = 0; i < width; i++) begin
      if (got[i] !== want[i]) begin
        count++;
        if (first < 0) first = i;
      end
    end
    if (count == 0) return "";
    return $sformatf(
        " %s map differs in %0d bits (first %0d: %0d/%0d)",
        name,
        count,
        first,
        got[first],
        want[first]
    );
  endfunction

  // expected descriptor of a decoded block
  function desc_t expected_desc(sam_block_rec rec, desc_t got, sam_handoff handoff);
    desc_t want;
    logic [255:0] map;
    logic [NUM_COLS-1:0] col_map;
    int handle;
    handle = rec.handle;
    want = '0;
    want[DB_BLOCK_LSB+:16] = 16'(rec.number);
    want[DB_CLEAN] = sm_clean(handle) != 0;
    want[DB_FAILED] = sm_clean(handle) == 0;
    want[DB_CAP] = sm_cap_hit(handle) != 0;
    want[DB_PREEMPT] = got[DB_PREEMPT];
    want[DB_DEADLINE] = got[DB_DEADLINE];
    want[DB_UNDECODED] = sm_undecoded(handle) != 0;
    want[DB_REREAD] = want[DB_PREEMPT] || want[DB_DEADLINE] || want[DB_UNDECODED];
    want[DB_ERASE_OFF] = sm_erase_off(handle) != 0;
    want[DB_H_LSB+:HW] = HW'(sm_h(handle));
    want[DB_PP_LSB+:PPW] = PPW'(sm_pp_rounds(handle));
    want[DB_MASK_LSB+:32] = sm_combined(handle) == 1 ? 32'(sm_mask(handle)) : rec.mask;
    want[DB_RETAINED] = handoff != null ? handoff.retained_want : got[DB_RETAINED];
    want[DB_COMBINED] = sm_combined(handle) == 1;
    want[DB_ACCUMULATED] = sm_accumulated(handle) == 1 ? got[DB_ACCUMULATED] : 1'b0;
    if (sm_combined(handle) == 1) want[DB_TAKEN_LSB+:TAKEN_W] = TAKEN_W'(sm_taken(handle));
    want[DB_EPS_LSB+:EPS_W] = EPS_W'(sm_eps(handle));
    want[DB_MISSING_LSB+:9] = 9'(sm_missing_count(handle));
    want[DB_REDECODED] = sm_redecoded(handle) == 1;
    want[DB_FLAGGED_LSB+:FLAG_COUNT_W] = FLAG_COUNT_W'(sm_flagged_count(handle));
    want[DB_DROP_COLS_LSB+:DROP_COUNT_W] = DROP_COUNT_W'(sm_dropped_count(handle));
    if (sm_redecoded(handle) == 1) want[DB_REPLACED_LSB+:7] = 7'(sm_replaced(handle));
    void'(sm_row_fail_map(handle, map));
    want[DB_ROW_FAIL_LSB+:256] = map;
    void'(sm_col_fail_map(handle, col_map));
    want[DB_COL_FAIL_LSB+:NUM_COLS] = col_map;
    void'(sm_col_anchor_map(handle, col_map));
    want[DB_COL_ANCHOR_LSB+:NUM_COLS] = col_map;
    void'(sm_row_exact_map(handle, map));
    want[DB_ROW_EXACT_LSB+:256] = map;
    return want;
  endfunction

  // one descriptor from sts, in block order
  function void take_descriptor(desc_t got, longint unsigned t_desc);
    logic [63:0] beat0;
    sam_handoff handoff;
    beat0 = beat_of(got, 0);
    descriptors++;
    records.push_back(got);

    // the drain hand-off it came from
    handoff = null;
    if (hub.handoffs.size() > 0) handoff = hub.handoffs.pop_front();
    // the status record pushed for it
    if (hub.rec_pushes.size() == 0) begin
      sam_report::fail($sformatf("descriptor of block %0d without a status record", beat0[15:0]));
    end else begin
      logic [127:0] record;
      record = hub.rec_pushes.pop_front();
      sam_report::check(
          record === got[127:0], $sformatf(
          "status record %032h of block %0d, descriptor %032h", record, beat0[15:0], got[127:0]));
    end

    if (handoff == null)
      sam_report::fail($sformatf(
                       "descriptor of block %0d without a hand-off to the drain", beat0[15:0]));
    else if (handoff.desc !== got || handoff.is_drop != beat0[DB_DROPPED]) begin
      sam_report::fail($sformatf(
                       "descriptor of block %0d differs from its hand-off:%s",
                       beat0[15:0],
                       desc_diff(
                           got, handoff.desc
                       )
                       ));
    end

    if (beat0[DB_DROPPED]) take_drop(got);
    else take_block(got, handoff == null ? -1 : handoff.slot, t_desc, handoff == null ? 0 : handoff.t_handoff, handoff);
  endfunction

  function void take_drop(desc_t got);
    desc_t want;
    int count;
    int unsigned first;
    sam_block_rec rec;
    first = got[15:0];
    count = got[DB_COUNT_LSB+:16];
    drop_records++;
    log_drop(next_open < ingest.opened.size() ? ingest.opened[next_open].open_index : -1, got);
    want = '0;
    want[DB_BLOCK_LSB+:16] = 16'(first);
    want[DB_DROPPED] = 1'b1;
    want[DB_REREAD] = 1'b1;
    want[DB_COUNT_LSB+:16] = 16'(count);
    sam_report::check(got === want, $sformatf(
                      "drop record of block %0d: fields%s", first, desc_diff(got, want)));
    if (count == 0) sam_report::fail($sformatf("drop record of block %0d counts no block", first));
    for (int i = 0; i < count; i++) begin
      if (next_open >= ingest.opened.size()) begin
        sam_report::fail(
            $sformatf("drop record of block %0d covers %0d blocks, only %0d opened", first, count, i
            ));
        break;
      end
      rec = ingest.opened[next_open++];
      // a flush completes a drop record, so the next drop starts a record of its own
      if (i == 0 && rec.open_index == drop_run_end && rec.flush_epoch == drop_run_epoch) begin
        sam_report::fail($sformatf(
                         "blocks dropped back to back are split over drop records (record of block %0d follows the previous one)",
                         first
                         ));
      end
      check_open_order(rec, 1'b1);
      if (i == 0) begin
        sam_cover_item item;
        item = new();
        item.eps = 0;
        item.ending = END_DROPPED;
        hub.cover_block(item);
      end
      rec.dropped   = 1'b1;
      rec.accounted = 1'b1;
      dropped_blocks++;
      reg_dropped++;
      if (i == 0 && rec.number != first) begin
        sam_report::fail(
            $sformatf(
            "drop record starts at block %0d, block %0d was next in order", first, rec.number));
      end
    end
    drop_run_end = next_open > 0 ? ingest.opened[next_open-1].open_index + 1 : -1;
    drop_run_epoch = next_open > 0 ? ingest.opened[next_open-1].flush_epoch : 0;
    sam_report::note($sformatf("drop record: %0d blocks from %0d", count, first));
  endfunction

  // blocks open inside sam_top in the same order, with the same slot outcome
  function void check_open_order(sam_block_rec rec, bit dropped);
    int unsigned number;
    bit dut_dropped;
    if (hub.dut_opens.size() == 0) begin
      sam_report::fail($sformatf("block %0d: ingest never opened it", rec.number));
      return;
    end
    number = hub.dut_opens.pop_front();
    dut_dropped = hub.dut_open_dropped.pop_front();
    sam_report::check(number == rec.number && dut_dropped == dropped, $sformatf(
                      "open order: ingest opened block %0d (dropped %0d), expected block %0d (dropped %0d)",
                      number,
                      dut_dropped,
                      rec.number,
                      dropped
                      ));
  endfunction

  function void take_block(desc_t got, int slot, longint unsigned t_desc,
                            longint unsigned t_handoff, sam_handoff handoff);
    sam_block_rec rec;
    sam_decode_info first;
    sam_decode_info final_info;
    desc_t want;
    int unsigned number;
    int stop_h;
    bit early;
    bit redo;
    bit combine;
    longint unsigned window_end;
    string diff;
    number = got[15:0];

    // next block in open order
    if (next_open >= ingest.opened.size()) begin
      sam_report::fail($sformatf("descriptor of block %0d, but no open block is waiting", number));
      return;
    end
    rec = ingest.opened[next_open];
    if (rec.number != number) begin
      sam_report::fail($sformatf(
                       "descriptor of block %0d, block %0d was next in order", number, rec.number));
      for (int i = next_open + 1; i < ingest.opened.size(); i++) begin
        if (ingest.opened[i].number == number) begin
          next_open = i;
          rec = ingest.opened[i];
          break;
        end
      end
      if (rec.number != number) return;
    end
    next_open++;
    rec.accounted = 1'b1;
    data_blocks++;
    check_open_order(rec, 1'b0);
    if (!rec.closed) begin
      sam_report::fail($sformatf("descriptor of block %0d before the block closed", number));
      return;
    end

    // First decode in the model, stopped where the block was ended early. A re-decoded block's
    // early flags belong to its second decode.
    early = got[DB_PREEMPT] || got[DB_DEADLINE];
    stop_h = early && !got[DB_REDECODED] ? int'(got[DB_H_LSB+:HW]) : 0;
    sm_flag_limit(rec.handle, limit_at(decode_start(rec)));
    void'(sm_decode_mask(rec.handle, int'(rec.mask), rec.cap, rec.vote, stop_h));
    first = next_decode(rec);
    if (first != null) check_decode(rec, first, 1'b1);
    check_first_expectation(rec);
    reg_row_corr += longint'(sm_row_corrections(rec.handle));
    reg_col_corr += longint'(sm_col_corrections(rec.handle));
    final_info = first;

    // staged rewritten rows and the re-decode they call for, or the combine with the retained read
    redo = stage_rows(rec, first, window_end);
    combine = got[DB_COMBINED];
    if (handoff != null && handoff.reread && sm_clean(rec.handle) == 0) reread_failed_alone++;
    if (handoff != null && (handoff.reread || combine)) check_combine_decision(rec, got, handoff, window_end);
    if (combine && retained_handle < 0) begin
      sam_report::fail($sformatf("block %0d: COMBINED with no retained read in the testbench", number));
      combine = 1'b0;
    end
    if (combine) begin
      stop_h = early ? int'(got[DB_H_LSB+:HW]) : 0;
      sm_flag_limit(rec.handle, limit_at(decode_start(rec)));
      void'(sm_combine(rec.handle, retained_handle, rec.cap, rec.vote, stop_h));
      sm_block_free(retained_handle);
      retained_handle = -1;
      final_info = next_decode(rec);
      if (final_info != null) check_decode(rec, final_info, 1'b0);
      else sam_report::fail($sformatf("block %0d: no decode of the combined block seen", number));
      reg_row_corr += longint'(sm_row_corrections(rec.handle));
      reg_col_corr += longint'(sm_col_corrections(rec.handle));
      check_redo(rec, window_end);
      combined_blocks++;
      sam_report::check(hub.retain.combine_checks >= combined_blocks, $sformatf(
                        "block %0d: combine bounds checked for %0d of %0d combined blocks", number,
                        hub.retain.combine_checks, combined_blocks));
      combine_taken_total += sm_taken(rec.handle);
      if (sm_clean(rec.handle) == 1) combined_clean++;
      if (sm_clean(rec.handle) == 1 && sm_bytes_wrong(rec.handle) == 0) combined_exact_clean++;
    end else if (redo) begin
      stop_h = early ? int'(got[DB_H_LSB+:HW]) : 0;
      sm_flag_limit(rec.handle, limit_at(decode_start(rec)));
      void'(sm_redecode(rec.handle, int'(rec.mask), rec.cap, rec.vote, stop_h));
      final_info = next_decode(rec);
      if (final_info != null) check_decode(rec, final_info, 1'b0);
      else sam_report::fail($sformatf("block %0d: no second decode seen", number));
      reg_row_corr += longint'(sm_row_corrections(rec.handle));
      reg_col_corr += longint'(sm_col_corrections(rec.handle));
      check_redo(rec, window_end);
    end else if (sm_clean(rec.handle) == 0 && !early && hold > 0) begin
      // a failed block is held until its window closes, even without staged rows
      held_blocks++;
      sam_report::check(t_handoff + 4 >= window_end || window_end == 0, $sformatf(
                        "block %0d: handed to the drain at %0d, its staging window closes at %0d",
                        number,
                        t_handoff,
                        window_end
                        ));
    end

    check_preempt(rec, got, slot, t_handoff);
    want = expected_desc(rec, got, handoff);
    diff = desc_diff(got, want);
    sam_report::check(got === want, $sformatf("block %0d descriptor (DUT/model):%s", number, diff));
    if (early && sm_early_end(rec.handle) == 0) begin
      sam_report::fail($sformatf(
                       "block %0d ended early at h %0d, the model ends there by itself",
                       number,
                       got[DB_H_LSB+:HW]
                       ));
    end

    // a block reported clean has every syndrome of its buffer content zero
    if (got[DB_CLEAN] && final_info != null && final_info.end_checked) begin
      sam_report::check(final_info.end_nonzero == 0, $sformatf(
                        "block %0d reported clean, %0d codewords of its buffer have nonzero syndromes",
                        number,
                        final_info.end_nonzero
                        ));
    end

    // outcome counts
    reg_blocks++;
    count_accumulation(rec, got);
    if (first != null) first_job_timing(rec, first, got);
    if (got[DB_CLEAN]) reg_clean++;
    if (got[DB_FAILED]) reg_failed++;
    if (early) reg_early++;
    if (got[DB_PREEMPT]) reg_preempt++;
    if (got[DB_DEADLINE]) reg_deadline++;
    if (got[DB_ERASE_OFF]) reg_erase_off++;
    if ($countones(rec.mask) > MAX_DEAD_TRACKS) erase_off_decodes++;
    if (got[DB_REDECODED]) reg_redecoded++;
    reg_flagged += longint'(sm_flagged_count(rec.handle));
    reg_flag_drop += longint'(sm_dropped_count(rec.handle));
    flagged_total += longint'(sm_flagged_count(rec.handle));
    dropped_total += longint'(sm_dropped_count(rec.handle));
    if (sm_flags_enabled(rec.handle) == 1 && sm_flagged_count(rec.handle) > 0) flag_blocks++;
    if (sm_dropped_count(rec.handle) > 0) drop_blocks++;
    if (got[DB_CLEAN]) clean_blocks++;
    if (got[DB_FAILED]) failed_blocks++;
    if (got[DB_PREEMPT]) preempt_blocks++;
    if (got[DB_DEADLINE]) deadline_blocks++;
    if (early) early_blocks++;
    if (got[DB_DEADLINE] && int'(got[DB_H_LSB+:HW]) > max_early_h)
      max_early_h = int'(got[DB_H_LSB+:HW]);
    if (got[DB_CAP]) cap_blocks++;
    if (got[DB_PP_LSB+:PPW] != 0) pp_blocks++;
    if (got[DB_ERASE_OFF]) erase_off_blocks++;
    if (got[DB_UNDECODED]) undecoded_blocks++;
    if (sm_redecoded(rec.handle) == 1) begin
      redecoded_blocks++;
      if (sm_clean(rec.handle) == 1 && sm_bytes_wrong(rec.handle) == 0) redecoded_clean++;
    end
    if (sm_clean(rec.handle) == 1 && sm_bytes_wrong(rec.handle) == 0) exact_clean_blocks++;
    if (sm_clean(rec.handle) != 0 && sm_bytes_wrong(rec.handle) != 0) begin
      wrong_clean_blocks++;
      note_wrong_bytes(rec);
    end
    if (int'(got[DB_H_LSB+:HW]) > max_h) max_h = int'(got[DB_H_LSB+:HW]);
    sum_h += longint'(got[DB_H_LSB+:HW]);
    if (data_blocks == 1) begin
      first_desc_time = t_desc;
    end
    last_desc_time = t_desc;

    if (got[DB_RETAINED]) begin
      retained_blocks++;
      count_younger_ends(number, t_handoff);
    end
    record_cover(got, final_info);
    check_data(rec);
    check_close(rec);
    if (slot >= 0 && slot < NUM_SLOTS) begin
      if (!got[DB_UNDECODED]) begin
        check_syn_words(rec, slot, got[DB_ACCUMULATED]);
        check_row_status(rec, slot);
      end
      check_drain_words(rec, slot);
    end
    check_expectation(rec);
    end_desc[number] = got;

    sam_report::note($sformatf(
                     "block %0d: %s h %0d pp %0d eps %0d mask %08h%s%s%s%s",
                     number,
                     got[DB_CLEAN] ? string'("clean") : string'("failed"),
                     got[DB_H_LSB+:HW],
                     got[DB_PP_LSB+:PPW],
                     got[DB_EPS_LSB+:EPS_W],
                     rec.mask,
                     cfg.flags_on ? $sformatf(
                         ", %0d flagged bytes, %0d dropped columns, limit %0d", got[DB_FLAGGED_LSB+:FLAG_COUNT_W],
                         got[DB_DROP_COLS_LSB+:DROP_COUNT_W], limit_at(t_desc)) : string'(""),
                     early ? string'(" ended early") : string'(""),
                     got[DB_COMBINED] ? $sformatf(
                         ", combined with %0d rows taken and %0d rewritten rows", got[DB_TAKEN_LSB+:TAKEN_W],
                         got[DB_REPLACED_LSB+:7]) : (got[DB_REDECODED] ? $sformatf(
                         ", re-decoded with %0d rewritten rows", got[DB_REPLACED_LSB+:7]) : string'("")),
                     got[DB_RETAINED] ? string'(", retained") : string'("")
                     ));

    log_descriptor(rec.open_index, got, rec.data_digest);

    // the model keeps a retained read for its combine
    if (want[DB_RETAINED]) begin
      if (retained_handle >= 0) sm_block_free(retained_handle);
      retained_handle = rec.handle;
      retained_number = rec.number;
    end else begin
      sm_block_free(rec.handle);
    end
    rec.handle = -1;
  endfunction

  // A block that the model lets accumulate and whose descriptor has ACCUMULATED clear fell back on
  // timing, which the counters CNT_ACC_FB_NONE and CNT_ACC_FB_OVF must add up to.
  function void count_accumulation(sam_block_rec rec, desc_t got);
    int fallback;
    fallback = sm_acc_fallback(rec.handle);
    if (got[DB_ACCUMULATED]) reg_accum++;
    case (fallback)
      SM_ACC_YES: begin
        acc_model_yes++;
        if (!got[DB_ACCUMULATED]) begin
          acc_timing++;
          sam_report::note($sformatf("block %0d: fell back to a syndrome pass on timing", rec.number));
        end
      end
      SM_ACC_DISABLED: acc_model_disabled++;
      SM_ACC_DUPLICATE: acc_model_dup++;
      default: sam_report::fail($sformatf("block %0d: accumulation outcome %0d from the model", rec.number, fallback));
    endcase
  endfunction

  // With DECODE.CONTEXTS 2 and every port ready, the context of an accumulated block requests its
  // first column job within 400 cycles of the rule's start, plus 11 per missing row, 1 per flag word
  // read and 16 per slice with flags. The solvers then take it by the engine priority.
  function void first_job_timing(sam_block_rec rec, sam_decode_info info, desc_t got);
    sam_block_events item;
    longint unsigned from_close;
    longint unsigned from_start;
    longint unsigned h2;
    int allowed;
    int missing;
    int flag_words;
    int flag_slices;
    logic [NUM_SLICES-1:0] slices;
    int kind;
    if (!hub.events.exists(rec.number)) return;
    item = hub.events[rec.number];
    if (!item.first_job_seen || info.redo) return;
    from_close = item.t_first_job > item.t_close ? item.t_first_job - item.t_close : 0;
    from_start = item.t_first_job > item.t_acc_start ? item.t_first_job - item.t_acc_start : 0;
    h2 = info.t_h2 > rec.t_close ? info.t_h2 - rec.t_close : 0;
    for (kind = 0; kind < 2; kind++) begin
      if (kind == 1 && !got[DB_ACCUMULATED]) break;
      job_count[kind]++;
      job_from_close_sum[kind] += from_close;
      job_from_start_sum[kind] += from_start;
      h2_from_close_sum[kind] += h2;
      if (from_close > job_from_close_max[kind]) job_from_close_max[kind] = from_close;
      if (from_start > job_from_start_max[kind]) job_from_start_max[kind] = from_start;
      if (h2 > h2_from_close_max[kind]) h2_from_close_max[kind] = h2;
    end
    if (!got[DB_ACCUMULATED] || !cfg.acc_rule) return;
    if (!item.first_request_seen) begin
      sam_report::fail($sformatf("block %0d: first column job with no column request of its context seen", rec.number));
      return;
    end
    from_start = item.t_first_request > item.t_request_start ? item.t_first_request - item.t_request_start : 0;

    // allowance of the block's missing rows and flags
    missing = popcount256(rec.missing);
    flag_words = 0;
    slices = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (!rec.arrived[row]) continue;
      for (int word = 0; word < FLAG_WORDS; word++) begin
        bit any;
        any = 1'b0;
        for (int k = 0; k < 2 * SLICE_COLS; k++) begin
          int col;
          col = 2 * SLICE_COLS * word + k;
          if (col < NUM_COLS && rec.recv_flags[row][col]) begin
            any = 1'b1;
            slices[col/SLICE_COLS] = 1'b1;
          end
        end
        if (any) flag_words++;
      end
    end
    flag_slices = $countones(slices);
    allowed = 400 + 11 * missing + flag_words + 16 * flag_slices;
    rule_checked++;
    if (from_start > longint'(allowed)) begin
      rule_over++;
      if (rule_over <= 8) rule_late = {rule_late, $sformatf(" %0d (%0d of %0d)", rec.number, from_start, allowed)};
      sam_report::fail($sformatf(
                       "block %0d: first column request %0d cycles after the rule's start (close at %0d, start at %0d), %0d allowed for %0d missing rows, %0d flag words and %0d slices with flags",
                       rec.number, from_start, item.t_close, item.t_request_start, allowed, missing, flag_words,
                       flag_slices));
    end
  endfunction

  function string first_job_summary(string name);
    string text;
    text = $sformatf("first column job (make test-top-%s):", name);
    for (int kind = 0; kind < 2; kind++) begin
      if (job_count[kind] == 0) continue;
      text = {text, $sformatf(
              " %s %0d blocks, close to first job highest %0d mean %.0f, rule start to first job highest %0d mean %.0f, close to h 2 highest %0d mean %.0f cycles;",
              kind == 0 ? string'("all") : string'("accumulated"), job_count[kind], job_from_close_max[kind],
              real'(job_from_close_sum[kind]) / real'(job_count[kind]), job_from_start_max[kind],
              real'(job_from_start_sum[kind]) / real'(job_count[kind]), h2_from_close_max[kind],
              real'(h2_from_close_sum[kind]) / real'(job_count[kind]))};
    end
    if (cfg.acc_rule) text = {text, $sformatf(" 400-cycle rule checked on %0d blocks, %0d over%s", rule_checked, rule_over, rule_late)};
    return text;
  endfunction

  function string accumulation_summary();
    return $sformatf(
        "%0d accumulated, %0d fell back with ACCUM.ENABLE 0, %0d on a duplicate row, %0d on timing",
        reg_accum, acc_model_disabled, acc_model_dup, acc_timing);
  endfunction

  // cover points of a scored block, from its descriptor and its last decode
  function void record_cover(desc_t got, sam_decode_info final_info);
    sam_cover_item item;
    item = new();
    item.eps = int'(got[DB_EPS_LSB+:EPS_W]);
    item.ending = got[DB_UNDECODED] ? END_UNDECODED : got[DB_PREEMPT] ? END_PREEMPT :
        got[DB_DEADLINE] ? END_DEADLINE : got[DB_CAP] ? END_CAP : END_CONVERGED;
    item.redecoded = got[DB_REDECODED];
    if (final_info != null) begin
      item.ext_erased = final_info.ext_erased;
      item.ext_error = final_info.ext_error;
    end
    hub.cover_block(item);
  endfunction

  // next decode of the block seen in the decoder, null when none
  function sam_decode_info next_decode(sam_block_rec rec);
    sam_decode_info info;
    sam_decode_info list[$];
    if (!hub.decodes.exists(rec.number) || hub.decodes[rec.number].size() == 0) begin
      if (sm_undecoded(rec.handle) == 0)
        sam_report::note($sformatf("block %0d: no decode seen", rec.number));
      return null;
    end
    list = hub.decodes[rec.number];
    info = list.pop_front();
    hub.decodes[rec.number] = list;
    if (hub.decodes[rec.number].size() == 0) hub.decodes.delete(rec.number);
    return info;
  endfunction

  // occupancy of the staging store at a time, by the rows of blocks already scored
  function int store_rows_at(longint unsigned when);
    int count;
    count = 0;
    foreach (stage_start[i]) if (stage_start[i] <= when && when < stage_end[i]) count++;
    return count;
  endfunction

  // Late rows of the block that the staging rule keeps, put into the model. Returns 1 when the
  // block is to be decoded again. The window is closed by ingest, flush or mode change (from the
  // ingest reference), by the first decode's end when clean or early, and otherwise by HOLD or by
  // fewer than two free slots after it ended failed.
  function bit stage_rows(sam_block_rec rec, sam_decode_info first, output longint unsigned window_end);
    sam_block_events item;
    longint unsigned t_end;
    longint unsigned short_time;
    longint unsigned window;
    longint unsigned release_time;
    bit failed;
    bit early_first;
    int staged;
    int first_index;
    bit redo;
    byte unsigned bytes[NUM_COLS];
    window_end = 0;
    item = hub.events.exists(rec.number) ? hub.events[rec.number] : null;
    t_end = 0;
    if (item != null) t_end = item.decode_ended ? item.t_decode_end : item.t_pass_done;
    failed = sm_clean(rec.handle) == 0;
    early_first = first != null && first.early;
    window = rec.t_window_end != 0 ? rec.t_window_end : 64'h7FFF_FFFF_FFFF_FFFF;
    if (t_end > 0) begin
      if (!failed || early_first) begin
        if (t_end < window) window = t_end;
      end else begin
        if (hold > 0 && t_end + longint'(hold) < window) window = t_end + longint'(hold);
        short_time = two_free_end(rec, t_end);
        if (short_time > 0 && short_time < window) window = short_time;
      end
    end
    window_end = window == 64'h7FFF_FFFF_FFFF_FFFF ? 0 : window;
    if (hold == 0 || rec.late.size() == 0) return 1'b0;

    staged = 0;
    first_index = stage_start.size();
    foreach (rec.late[i]) begin
      sam_late_row late;
      late = rec.late[i];
      if (late.t_arrive + 4 >= window) begin
        late_discarded++;
        continue;
      end
      if (!late.well_formed || late.flag || sm_staged(rec.handle, late.row) == 1) begin
        late_discarded++;
        continue;
      end
      if (store_rows_at(late.t_arrive) + staged >= STAGE_ROWS) begin
        store_full_rows++;
        continue;
      end
      foreach (bytes[c]) bytes[c] = late.data[c];
      if (sm_stage_row_flagged(rec.handle, late.row, bytes, late.flags) == 0) begin
        late_discarded++;
        continue;
      end
      staged++;
      stage_start.push_back(late.t_arrive);
      stage_end.push_back(0);
    end
    staged_rows += staged;
    reg_staged += staged;

    // rows leave the store when the re-decode pass has copied them, or when the window closes
    redo = 1'b0;
    if (failed && !early_first && staged > 0) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (sm_staged(rec.handle, row) == 1 && sm_row_exact(rec.handle, row) == 0) redo = 1'b1;
      end
    end
    release_time = t_end > window ? t_end : window;
    if (redo && item != null && item.redo_done) release_time = item.t_redo_done;
    for (int i = first_index; i < stage_start.size(); i++) stage_end[i] = release_time;
    return redo;
  endfunction

  // End of a hold by the rule of two free slots, predicted by the retention reference with the
  // retained slot counted as free until a combine takes it. Write blocks take slots that the
  // reference does not see, so after a mode change the STATUS count is taken instead.
  function longint unsigned two_free_end(sam_block_rec rec, longint unsigned t_end);
    longint unsigned predicted;
    longint unsigned status;
    status = hub.slots_short_after(t_end);
    if (hub.slot_check_off) return status;
    predicted = hub.retain.short_after(t_end);
    if (predicted + SENT_STATUS_LAG < status || status + SENT_STATUS_LAG < predicted) begin
      sam_report::note($sformatf("block %0d: hold ends by the two-free-slot rule at %0d, STATUS shows it at %0d",
                                 rec.number, predicted, status));
    end
    if (predicted != 0 && predicted > t_end) hold_ends_by_slots++;
    return predicted;
  endfunction

  // where a block that ends clean differs from what was sent
  function void note_wrong_bytes(sam_block_rec rec);
    int rows;
    string text;
    rows = 0;
    text = "";
    for (int row = 0; row < NUM_ROWS; row++) begin
      int count;
      count = 0;
      for (int col = 0; col < NUM_COLS; col++) begin
        if (sm_out_byte(rec.handle, row, col) != sm_sent_byte(rec.handle, row, col)) count++;
      end
      if (count == 0) continue;
      rows++;
      if (rows <= 4)
        text = {
          text,
          $sformatf(
              " row %0d (%0d bytes, %s)", row, count, rec.arrived[row] ? "arrived" : "missing"
          )
        };
    end
    sam_report::note(
        $sformatf("block %0d ends clean with wrong bytes in %0d rows:%s", rec.number, rows, text));
  endfunction

  // host data against the decoded user bytes
  function void check_data(sam_block_rec rec);
    sam_hout_block data;
    int wrong;
    string first;
    if (host.blocks.size() == 0) begin
      sam_report::fail($sformatf("block %0d: descriptor without host data", rec.number));
      return;
    end
    data = host.blocks.pop_front();
    sam_report::check(data.beats.size() == HOST_BEATS && data.bad_last == 0, $sformatf(
                      "block %0d: %0d host beats with %0d TLAST faults",
                      rec.number,
                      data.beats.size(),
                      data.bad_last
                      ));
    sam_report::check(data.bad_keep == 0, $sformatf(
                      "block %0d: %0d host beats with TKEEP not FFFF", rec.number, data.bad_keep));
    wrong = 0;
    first = "";
    rec.data_digest = 64'hCBF2_9CE4_8422_2325;
    foreach (data.beats[i]) begin
      for (int k = 0; k < 16; k++) begin
        int index;
        int want;
        index = 16 * i + k;
        rec.data_digest = (rec.data_digest ^ 64'(data.beats[i][8*k+:8])) * 64'h0000_0100_0000_01B3;
        if (index >= USER_BYTES) continue;
        want = sm_out_user(rec.handle, index);
        if (int'(data.beats[i][8*k+:8]) != want) begin
          if (wrong == 0) begin
            first = $sformatf(
                " (first at row %0d column %0d: %02h, model %02h)",
                index / NUM_DATA_COLS,
                index % NUM_DATA_COLS,
                data.beats[i][8*k+:8],
                want
            );
          end
          wrong++;
        end
      end
    end
    sam_report::check(wrong == 0, $sformatf(
                      "block %0d: %0d user bytes differ from the model%s", rec.number, wrong, first
                      ));
  endfunction

  // ingest close seen inside sam_top
  function void check_close(sam_block_rec rec);
    sam_close_info info;
    sam_close_info list [$];
    if (!hub.closes.exists(rec.number) || hub.closes[rec.number].size() == 0) begin
      sam_report::fail($sformatf("block %0d: no slot close seen from ingest", rec.number));
      return;
    end
    list = hub.closes[rec.number];
    info = list.pop_front();
    hub.closes[rec.number] = list;
    sam_report::check(
        info.arrived == rec.arrived, $sformatf(
        "block %0d: ingest arrived map%s", rec.number, map_diff("", info.arrived, rec.arrived, 256)
        ));
    sam_report::check(
        info.mask == rec.mask, $sformatf(
        "block %0d: ingest froze mask %08h, expected %08h", rec.number, info.mask, rec.mask));
    sam_report::check(
        info.erase_off == ($countones(rec.mask) > MAX_DEAD_TRACKS), $sformatf(
        "block %0d: ingest erase_off %0d with mask %08h", rec.number, info.erase_off, rec.mask));
    if (hub.closes[rec.number].size() == 0) hub.closes.delete(rec.number);
  endfunction

  // The syndrome pass reads each present row once and zeroes each missing row once. A re-decode
  // pass also writes each replaced row once, and may read it back. The sparse pass of an
  // accumulated block reads no word and zeroes each missing row once.
  function void check_syn_words(sam_block_rec rec, int slot, bit accumulated);
    int bad_count;
    int bad_data;
    int nonzero_fills;
    bit redo;
    string first;
    bad_count = 0;
    bad_data = 0;
    nonzero_fills = 0;
    first = "";
    redo = sm_redecoded(rec.handle) == 1;
    accumulated = accumulated && !redo && sm_combined(rec.handle) != 1;
    for (int row = 0; row < NUM_ROWS; row++) begin
      bit present;
      bit replaced;
      bit taken;
      present  = sm_row_state(rec.handle, row) == SM_ROW_OK;
      replaced = redo && sm_replaced_row(rec.handle, row) == 1;
      taken    = sm_combined(rec.handle) == 1 && sm_source(rec.handle, row) == SM_SRC_RETAINED;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        word_t want;
        want = '0;
        for (int k = 0; k < SLICE_COLS; k++) begin
          if (present && slice * SLICE_COLS + k < NUM_COLS)
            want[8*k+:8] = 8'(sm_get_byte(rec.handle, row, slice * SLICE_COLS + k));
        end
        if (taken) begin
          // a taken row may reach the slot through the buffer's combine port, unseen here
          if (hub.syn_writes[slot][row][slice] > 1 || hub.syn_reads[slot][row][slice] > 1) begin
            bad_count++;
            continue;
          end
          if (want != '0 && hub.syn_writes[slot][row][slice] == 1) nonzero_fills++;
          if (hub.syn_reads[slot][row][slice] == 0) continue;
        end else if (replaced) begin
          if (want != '0) nonzero_fills++;
          if (hub.syn_writes[slot][row][slice] != 1 || hub.syn_reads[slot][row][slice] > 1) begin
            bad_count++;
            continue;
          end
          if (hub.syn_reads[slot][row][slice] == 0) continue;
        end else if (present && accumulated) begin
          if (hub.syn_reads[slot][row][slice] != 0 || hub.syn_writes[slot][row][slice] != 0) bad_count++;
          continue;
        end else if (present) begin
          if (hub.syn_reads[slot][row][slice] != 1 || hub.syn_writes[slot][row][slice] != 0) begin
            bad_count++;
            continue;
          end
        end else begin
          if (hub.syn_reads[slot][row][slice] != 0 || hub.syn_writes[slot][row][slice] != 1)
            bad_count++;
          continue;
        end
        if (hub.syn_word[slot][row][slice] !== want) begin
          if (bad_data == 0) begin
            first = $sformatf(
                " (first row %0d slice %0d: %032h, expected %032h)",
                row,
                slice,
                hub.syn_word[slot][row][slice],
                want
            );
          end
          bad_data++;
        end
      end
    end
    sam_report::check(bad_count == 0, $sformatf(
                      "block %0d: %0d buffer words not read exactly once (present rows), zeroed once (missing rows) or written once (replaced rows) by the syndrome pass%s",
                      rec.number,
                      bad_count,
                      redo ? string'(" of the re-decode") : (accumulated ? string'(" (sparse pass)") : string'(""))
                      ));
    sam_report::check(bad_data == 0 && hub.syn_nonzero_writes[slot] == nonzero_fills, $sformatf(
                      "block %0d: %0d syndrome pass words differ from the block content, %0d nonzero writes (expected %0d)%s",
                      rec.number,
                      bad_data,
                      hub.syn_nonzero_writes[slot],
                      nonzero_fills,
                      first
                      ));
  endfunction

  // drain reads rows 0 to 223 once, with every correction written
  function void check_drain_words(sam_block_rec rec, int slot);
    int bad_count;
    int bad_data;
    string first;
    bad_count = hub.drain_extra[slot];
    bad_data = 0;
    first = "";
    for (int row = 0; row < NUM_DATA_ROWS; row++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (hub.drain_reads[slot][row][slice] != 1) begin
          bad_count++;
          continue;
        end
        for (int k = 0; k < SLICE_COLS; k++) begin
          int col;
          int want;
          col  = slice * SLICE_COLS + k;
          want = col < NUM_COLS ? sm_out_byte(rec.handle, row, col) : 0;
          if (int'(hub.drain_word[slot][row][slice][8*k+:8]) != want) begin
            if (bad_data == 0) begin
              first = $sformatf(
                  " (first row %0d column %0d: %02h, model %02h)",
                  row,
                  col,
                  hub.drain_word[slot][row][slice][8*k+:8],
                  want
              );
            end
            bad_data++;
          end
        end
      end
    end
    sam_report::check(bad_count == 0, $sformatf(
                      "block %0d: %0d drain words not read exactly once", rec.number, bad_count));
    sam_report::check(bad_data == 0, $sformatf(
                      "block %0d: %0d buffer bytes of rows 0 to 223 differ from the model%s",
                      rec.number,
                      bad_data,
                      first
                      ));
  endfunction

  // row syndromes that ingest stored and the decoder loaded, for rows that arrived
  function void check_row_status(sam_block_rec rec, int slot);
    int loaded;
    int bad;
    int stale;
    string first;
    loaded = 0;
    bad = 0;
    stale = 0;
    first = "";
    for (int row = 0; row < NUM_ROWS; row++) begin
      int s1;
      int s2;
      if (hub.row_loads[slot][row] == 0) continue;

      // a missing row is masked by the missing map in the decoder
      if (sm_row_state(rec.handle, row) != SM_ROW_OK) begin
        if (hub.row_s1[slot][row] != 0 || hub.row_s2[slot][row] != 0) stale++;
        continue;
      end
      loaded++;
      s1 = sm_rx_row_syn(rec.handle, row, 1);
      s2 = sm_rx_row_syn(rec.handle, row, 2);
      if (int'(hub.row_s1[slot][row]) != s1 || int'(hub.row_s2[slot][row]) != s2) begin
        if (bad == 0) begin
          first = $sformatf(
              " (first row %0d: %02h %02h, model %02h %02h)",
              row,
              hub.row_s1[slot][row],
              hub.row_s2[slot][row],
              s1,
              s2
          );
        end
        bad++;
      end
    end
    sam_report::check(bad == 0, $sformatf(
                      "block %0d: %0d of %0d loaded row syndromes differ from the block content%s",
                      rec.number,
                      bad,
                      loaded,
                      first
                      ));
    if (stale > 0) begin
      sam_report::note($sformatf(
                       "block %0d: %0d missing rows read nonzero syndromes from the row status table",
                       rec.number,
                       stale
                       ));
    end
  endfunction

  // column syndromes seen by the first column pass
  function void check_first_syndromes(sam_block_rec rec, sam_decode_info info, bit first_decode);
    int bad;
    string first;
    bad   = 0;
    first = "";
    if (first_decode) check_first_flags(rec, info);
    foreach (info.first_syn[col]) begin
      for (int j = 0; j < NUM_CSYN; j++) begin
        if (int'(info.first_syn[col][j]) != sm_rx_col_syn(rec.handle, col, j)) begin
          if (bad == 0) begin
            first = $sformatf(
                " (first column %0d S%0d: %02h, model %02h)",
                col,
                j,
                info.first_syn[col][j],
                sm_rx_col_syn(
                    rec.handle, col, j
                )
            );
          end
          bad++;
        end
      end
    end
    sam_report::check(bad == 0, $sformatf(
                      "block %0d: %0d column syndromes of %0d first-pass jobs differ from the received block%s",
                      rec.number,
                      bad,
                      info.first_syn.size(),
                      first
                      ));
  endfunction

  // Column flag maps that the first column pass of a first decode carried, against the flags of the
  // kept copies of the arrived rows. Only columns with a job are seen here.
  function void check_first_flags(sam_block_rec rec, sam_decode_info info);
    logic [NUM_COLS-1:0] row_flags[NUM_ROWS];
    int bad;
    string first;
    bad = 0;
    first = "";
    if (info.first_flags.size() == 0) return;
    for (int row = 0; row < NUM_ROWS; row++) begin
      row_flags[row] = '0;
      if (sm_row_state(rec.handle, row) == SM_ROW_OK) void'(sm_row_flags(rec.handle, row, row_flags[row]));
    end
    foreach (info.first_flags[col]) begin
      row_map_t want;
      for (int row = 0; row < NUM_ROWS; row++) want[row] = row_flags[row][col];
      if (info.first_flags[col] !== want) begin
        if (bad == 0) begin
          for (int row = 0; row < NUM_ROWS; row++) begin
            if (info.first_flags[col][row] !== want[row]) begin
              first = $sformatf(" (first column %0d row %0d: %0d, model %0d)", col, row, info.first_flags[col][row],
                                want[row]);
              break;
            end
          end
        end
        bad++;
      end
    end
    flag_maps_checked += info.first_flags.size();
    sam_report::check(bad == 0, $sformatf(
                      "block %0d: %0d column flag maps of %0d first-pass jobs differ from the received flags%s",
                      rec.number, bad, info.first_flags.size(), first));
  endfunction

  // Each solver's erasure choice for a column job of the decode against the model's rule for that
  // column, from the same E, flags and limit: below, at or above the limit, the erasure count, the
  // dropped bit, flags inside E and the extension row flagged.
  function void check_choices(sam_block_rec rec, sam_decode_info info, string which);
    int bad;
    string first;
    int want;
    int erasures;
    int in_e;
    int extension;
    bad   = 0;
    first = "";
    foreach (info.choices[i]) begin
      sam_front_choice got;
      got  = info.choices[i];
      want = sm_col_flag_choice(rec.handle, got.col, erasures, in_e, extension);
      if (got.choice != want || got.count != erasures || got.dropped != (want == SM_FLAG_ABOVE)
          || got.in_e != (in_e != 0) || got.extension != (extension != 0)) begin
        if (bad == 0) begin
          first = $sformatf(
              " (first solver %0d column %0d: choice %0d count %0d dropped %0d in_e %0d extension %0d, model %0d %0d %0d %0d %0d)",
              got.solver, got.col, got.choice, got.count, got.dropped, got.in_e, got.extension, want, erasures,
              want == SM_FLAG_ABOVE, in_e, extension);
        end
        bad++;
      end
    end
    choices_checked += info.choices.size();
    choices_bad += bad;
    sam_report::check(bad == 0, $sformatf("block %0d%s: %0d of %0d solver erasure choices differ from the model%s",
                                          rec.number, which, bad, info.choices.size(), first));
  endfunction

  // One decode seen in the decoder against the model's decode of the same content: first-pass
  // syndromes, corrections, held syndromes at the end, invariant checks and pass timing.
  function void check_decode(sam_block_rec rec, sam_decode_info info, bit first);
    logic [NUM_COLS-1:0] col_map;
    logic [NUM_ROWS-1:0] row_map;
    longint unsigned latency;
    string which;
    which = first ? "" : " (re-decode)";
    check_first_syndromes(rec, info, first);

    // a column with zero syndromes never reaches a solver, whatever its flags
    if (cfg.flags_on) begin
      int zero;
      zero = 0;
      foreach (info.first_syn[col]) if (info.first_syn[col] == '0) zero++;
      zero_jobs += zero;
      sam_report::check(zero == 0, $sformatf(
                        "block %0d%s: %0d columns with zero syndromes sent to a solver in the first pass",
                        rec.number, which, zero));
    end

    check_choices(rec, info, which);

    // bytes corrected by rows and by columns, counted by the sequencer
    sam_report::check(info.row_corr == sm_row_corrections(rec.handle
                      ) && info.col_corr == sm_col_corrections(rec.handle), $sformatf(
                      "block %0d%s: %0d row and %0d column corrections counted, model %0d and %0d",
                      rec.number,
                      which,
                      info.row_corr,
                      info.col_corr,
                      sm_row_corrections(
                          rec.handle
                      ),
                      sm_col_corrections(
                          rec.handle
                      )
                      ));
    corr_blocks_checked++;
    if (!info.ended) return;
    if (hub.syn_check_on) begin
      sam_report::check(info.end_checked, $sformatf(
                        "block %0d%s: the syndrome invariant was not checked at the decode end",
                        rec.number,
                        which
                        ));
    end
    void'(sm_col_fail_map(rec.handle, col_map));
    sam_report::check(info.col_nz_end == col_map, $sformatf(
                      "block %0d%s: held column syndromes at the end%s",
                      rec.number,
                      which,
                      map_diff(
                          " nonzero", 256'(info.col_nz_end), 256'(col_map), NUM_COLS
                      )
                      ));
    void'(sm_row_fail_map(rec.handle, row_map));
    sam_report::check(info.row_nz_end == row_map, $sformatf(
                      "block %0d%s: held row syndromes at the end%s",
                      rec.number,
                      which,
                      map_diff(
                          " nonzero", info.row_nz_end, row_map, NUM_ROWS
                      )
                      ));
    if (first) begin
      longint from_row;
      longint unsigned waited;
      from_row = longint'(info.t_h2) - longint'(rec.t_last_row);
      if (from_row > h2_row_max) h2_row_max = from_row;
      h2_row_sum += from_row;
      h2_row_count++;
      if (from_row > 10000) begin
        h2_row_over++;
        h2_row_late = {h2_row_late, $sformatf(" %0d (%0d)", rec.number, from_row)};
      end
      waited = 0;
      if (hub.events.exists(rec.number) && hub.events[rec.number].t_pass_done != 0
          && info.t_bind > hub.events[rec.number].t_pass_done)
        waited = info.t_bind - hub.events[rec.number].t_pass_done;
      if (waited > wait_max) wait_max = waited;
      wait_sum += waited;
      wait_count++;
      if (info.ctx >= 0 && info.ctx < NUM_CTX) ctx_decodes[info.ctx]++;
      latency = info.t_h2 > rec.t_close ? info.t_h2 - rec.t_close : 0;
      h2_latency_of[rec.number] = latency;
      h2_from_last_row[rec.number] = longint'(info.t_h2) - longint'(rec.t_last_row);
      h2_latency_sum += latency;
      h2_count++;
      if (latency > h2_latency_max) h2_latency_max = latency;
      if (latency > 10000) h2_over++;
      // report where a first pass began its reads, always after a wait for a re-pass
      if (hub.events.exists(rec.number) &&
          (hub.events[rec.number].pass_waited || $test$plusargs("pass_delays"))) begin
        sam_block_events item;
        longint unsigned begun;
        item = hub.events[rec.number];
        begun = item.pass_waited ? item.t_pass_launch : item.t_pass_start + 1;
        sam_report::figure($sformatf(
                           "block %0d: syndrome pass reads begun %0d cycles after close%s, half-iteration 2 at %0d cycles after close",
                           rec.number, begun - rec.t_close,
                           !item.pass_waited ? "" : item.pass_yield ?
                           $sformatf(", %0d after the pass was taken in a yield of a re-pass",
                                     item.t_pass_launch - item.t_pass_start) :
                           ", once a re-pass ended",
                           latency));
      end
    end
    decode_sum += info.t_end - info.t_start;
    decode_count++;
    if (info.t_end - info.t_start > decode_max) decode_max = info.t_end - info.t_start;
  endfunction

  // a retained block handed off after a younger failed block ended its decode
  function void count_younger_ends(int unsigned number, longint unsigned t_handoff);
    sam_block_events item;
    if (!hub.events.exists(number) || !hub.events[number].decode_ended) return;
    item = hub.events[number];
    foreach (hub.events[other]) begin
      sam_block_events later;
      later = hub.events[other];
      if (other == number || later.t_close <= item.t_close || !later.decode_ended || later.end_clean) continue;
      if (later.t_decode_end > item.t_decode_end && later.t_decode_end < t_handoff) begin
        retained_after_younger++;
        sam_report::note($sformatf("block %0d retained at %0d, its decode ended at %0d, younger failed block %0d ended at %0d",
                                   number, t_handoff, item.t_decode_end, other, later.t_decode_end));
        return;
      end
    end
  endfunction

  // decode contexts as the first decodes used them
  function string context_summary();
    return $sformatf(
        "decode contexts: first decodes in context 0/1 %0d/%0d, last row to h 2 highest %0d, mean %.0f cycles, %0d past 10000, wait for a context highest %0d, mean %.0f cycles, %0d cycles with both decoding, %0d takes beside a busy context (%0d overlap pulses), %0d decode ends of both contexts within two cycles, %0d younger blocks ending first, %0d contexts taken while corrections of their last block trailed, re-decodes beside a busy context/alone %0d/%0d",
        ctx_decodes[0], ctx_decodes[NUM_CTX-1], h2_row_max,
        h2_row_count > 0 ? real'(h2_row_sum) / real'(h2_row_count) : 0.0, h2_row_over, wait_max,
        wait_count > 0 ? real'(wait_sum) / real'(wait_count) : 0.0, hub.both_decoding_cycles, hub.overlap_expected, hub.overlap_pulses,
        hub.ends_together, hub.younger_ends_first, hub.reused_trailing, hub.redo_beside_busy, hub.redo_alone);
  endfunction

  // the figures of a stream run for the two contexts
  function void context_figure(string name);
    sam_report::figure($sformatf(
        "decode contexts (make test-top-%s): last row to h 2 highest %0d, mean %.0f cycles, %0d of %0d first decodes past 10000%s, wait for a context highest %0d cycles, %0d preempted, %0d at the deadline, CNT_OVERLAP %s, %0d takes beside a busy context",
        name, h2_row_max, h2_row_count > 0 ? real'(h2_row_sum) / real'(h2_row_count) : 0.0, h2_row_over,
        h2_row_count, h2_row_late == "" ? string'("") : {" (block and cycles:", h2_row_late, ")"}, wait_max,
        preempt_blocks, deadline_blocks, overlap_register >= 0 ? $sformatf("%0d", overlap_register) : string'("not read"),
        hub.overlap_expected));
  endfunction

  // Expectations on the decode contexts at the end of a run, 0 for a name not handled here
  function bit context_expectation(string name);
    case (name)
      "scored":
      sam_report::check(data_blocks == cfg.blocks && dropped_blocks == 0, $sformatf(
                        "%0d of %0d blocks decoded and matched to the model, %0d dropped", data_blocks, cfg.blocks,
                        dropped_blocks));
      "reuse_trail":
      sam_report::check(hub.reused_trailing > 0, $sformatf(
                        "%0d contexts taken while corrections of their last block trailed", hub.reused_trailing));
      "redo_busy":
      sam_report::check(hub.redo_beside_busy > 0, $sformatf(
                        "%0d re-decodes started while the other context was busy", hub.redo_beside_busy));
      "redo_idle":
      sam_report::check(hub.redo_alone > 0, $sformatf(
                        "%0d re-decodes started while the other context was idle", hub.redo_alone));
      "younger_first":
      sam_report::check(hub.younger_ends_first > 0, $sformatf(
                        "%0d younger blocks ended their decode before an older one", hub.younger_ends_first));
      "h2_row":
      sam_report::check(h2_row_over == 0 && h2_row_count > 0, $sformatf(
                        "h 2 within 10000 cycles of the last row: %0d of %0d first decodes past it, highest %0d",
                        h2_row_over, h2_row_count, h2_row_max));
      "reused_decide":
      sam_report::check(hub.reused_before_decide > 0, $sformatf(
                        "%0d of %0d combine decisions taken after the re-read's context took another block",
                        hub.reused_before_decide, hub.decisions_seen));
      "retained_younger":
      sam_report::check(retained_after_younger > 0 && combined_blocks > 0, $sformatf(
                        "%0d retained blocks handed off after a younger failed block ended, %0d combined",
                        retained_after_younger, combined_blocks));
      "row_first": begin
        string text;
        text = $sformatf(
            "%0d row passes of a first decode below h 2 began in the middle of the other context's row pass (%0d while it still offered jobs, %0d taking their first job ahead of its unanswered jobs), with %0d jobs, and %0d jobs of the other context were taken during them. The first job was taken at most %0d cycles after its offer. %0d contests during first-decode row passes, %0d jobs of the other context taken without a held offer",
            hub.row_races, hub.row_races_offering, hub.row_races_ahead, hub.row_race_jobs,
            hub.row_race_other_jobs, hub.row_race_wait_max, hub.row_first_contests, hub.row_first_unheld);
        sam_report::figure({"row job races: ", text, ".", hub.row_race_list});
        sam_report::check(hub.row_first_contests > 0 && hub.row_first_unheld == 0, text);
      end
      "no_early":
      sam_report::check(early_blocks == 0, $sformatf(
                        "no early end: %0d preempted, %0d at the deadline", preempt_blocks, deadline_blocks));
      "ends_together":
      sam_report::figure($sformatf(
                         "decode ends of both contexts within two cycles: %0d (%s)", hub.ends_together,
                         hub.ends_together > 0 ? "seen" : "not seen"));
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // PREEMPT against the slot rules of the retention reference. A predicted preemption may still
  // find the decode ending by itself at the next pass boundary, or later when post-processing had
  // started.
  function void check_preempt(sam_block_rec rec, desc_t got, int slot, longint unsigned t_handoff);
    sam_preempt_call call;
    int h;
    call = hub.retain.preempt_call(rec.number, slot, t_handoff);
    if (call == null || call.uncertain) return;
    h = int'(got[DB_H_LSB+:HW]);
    if (got[DB_PREEMPT]) begin
      sam_report::check(call.predicted, $sformatf(
                        "block %0d: PREEMPT at h %0d, but no block took the last free slot while it was the oldest decoding",
                        rec.number, h));
      return;
    end
    if (!call.predicted || got[DB_DEADLINE]) return;
    sam_report::check(h <= call.h_predicted + 1 || got[DB_PP_LSB+:PPW] != 0, $sformatf(
                      "block %0d: not preempted, but block %0d took the last free slot at %0d while it decoded at h %0d, and it ran to h %0d",
                      rec.number, call.opener, call.t_predicted, call.h_predicted, h));
  endfunction

  // The combine of a re-read as the retention reference decided it, taken in the sequencer's
  // decision cycle, which must not come before the staging window closed. Where the test fixes
  // the slots the decision is checked against the test too.
  function void check_combine_decision(sam_block_rec rec, desc_t got, sam_handoff handoff,
                                       longint unsigned window_end);
    int index;
    sam_report::check(got[DB_COMBINED] == handoff.combine_allowed, $sformatf(
                      "block %0d: COMBINED %0d, the retention reference gives %0d (retained %0d block %0d, re-read %0d, decided at %0d%s)",
                      rec.number, got[DB_COMBINED], handoff.combine_allowed, handoff.retained_valid,
                      handoff.retained_number, handoff.reread, handoff.t_decide,
                      handoff.combine_from_dut ? string'(", as the sequencer chose") : string'("")));
    if (handoff.t_decide != 0 && window_end != 0) begin
      sam_report::check(handoff.t_decide + 4 >= window_end, $sformatf(
                        "block %0d: combine decided at %0d, its staging window closes at %0d", rec.number,
                        handoff.t_decide, window_end));
    end
    index = rec.open_index;
    if (combine_expected.exists(index)) begin
      sam_report::check(got[DB_COMBINED] == combine_expected[index], $sformatf(
                        "block %0d (read %0d): COMBINED %0d, the slots of the test give %0d", rec.number, index,
                        got[DB_COMBINED], combine_expected[index]));
    end
  endfunction

  // the re-decode pass: rows it replaced, and its start against the close of the window
  function void check_redo(sam_block_rec rec, longint unsigned window_end);
    sam_block_events item;
    logic [255:0] want;
    longint unsigned latest;
    want = '0;
    for (int row = 0; row < NUM_ROWS; row++) want[row] = sm_replaced_row(rec.handle, row) == 1;
    if (!hub.events.exists(rec.number) || !hub.events[rec.number].redo_started) begin
      sam_report::fail($sformatf("block %0d: no re-decode syndrome pass seen", rec.number));
      return;
    end
    item = hub.events[rec.number];
    if (sm_combined(rec.handle) == 1) begin
      sam_report::check(item.redo_done, $sformatf("block %0d: combine pass ended", rec.number));
      // leave out the cycles the combine pass held for yields to first passes
      if (item.redo_done) begin
        longint unsigned length;
        length = item.t_redo_done - item.t_redo_start;
        if (hub.retain.combine_yielded.exists(rec.number)) length -= hub.retain.combine_yielded[rec.number];
        combine_pass_sum += length;
        if (length > combine_pass_max) combine_pass_max = length;
        if (item.t_redo_start > window_end && item.t_redo_start > item.t_decode_end
            && item.t_redo_start - (window_end > item.t_decode_end ? window_end : item.t_decode_end) > combine_start_max)
          combine_start_max = item.t_redo_start - (window_end > item.t_decode_end ? window_end : item.t_decode_end);
      end
    end else begin
      if (item.redo_done && item.t_redo_done - item.t_redo_start > plain_repass_max)
        plain_repass_max = item.t_redo_done - item.t_redo_start;
    end
    sam_report::check(item.redo_done && (item.replaced == want || sm_combined(rec.handle) == 1), $sformatf(
                      "block %0d: re-decode pass replaced rows%s",
                      rec.number,
                      map_diff(
                          "", item.replaced, want, 256
                      )
                      ));
    latest = window_end > item.t_decode_end ? window_end : item.t_decode_end;

    // The re-pass goes ahead of every in-order pass that starts after the window closed, except one
    // taken in a yield of another re-pass, which ran while this one waited.
    foreach (hub.events[number]) begin
      sam_block_events other;
      other = hub.events[number];
      if (number == rec.number || !other.pass_started || other.pass_yield) continue;
      if (other.t_pass_start > latest + 8 && other.t_pass_start < item.t_redo_start) begin
        sam_report::fail($sformatf(
                         "block %0d: in-order pass of block %0d at %0d went ahead of the re-pass at %0d (window closed at %0d)",
                         rec.number, number, other.t_pass_start, item.t_redo_start, window_end));
      end
    end
    sam_report::check(
        window_end == 0 || (item.t_redo_start + 4 >= window_end && item.t_redo_start <= latest + 4 * BLOCK_PERIOD),
        $sformatf(
        "block %0d: re-decode pass at %0d, staging window closes at %0d, first decode ended at %0d",
        rec.number,
        item.t_redo_start,
        window_end,
        item.t_decode_end
        ));
    sam_report::note($sformatf(
                     "block %0d: first decode ended at %0d, window closed at %0d, re-decode pass %0d to %0d",
                     rec.number,
                     item.t_decode_end,
                     window_end,
                     item.t_redo_start,
                     item.t_redo_done
                     ));
  endfunction

  // the first decode of a block with rows fixed in one column: anchored, then failed elsewhere
  function void check_first_expectation(sam_block_rec rec);
    if (cfg.rowfix_col < 0 || !cfg.bad_block(rec.open_index)) return;
    sam_report::check(
        sm_clean(rec.handle) == 0 && sm_col_anchor(rec.handle, cfg.rowfix_col) == 1
        && sm_row_corrections(rec.handle) >= cfg.rowfix_rows, $sformatf(
        "block %0d: first decode fails with column %0d anchored after %0d row corrections (model)",
        rec.number,
        cfg.rowfix_col,
        sm_row_corrections(
            rec.handle
        )
        ));
  endfunction

  // what the scenario was built to show, names separated by commas
  function void check_expectation(sam_block_rec rec);
    int start;
    start = 0;
    for (int i = 0; i <= cfg.expect_kind.len(); i++) begin
      if (i == cfg.expect_kind.len() || cfg.expect_kind[i] == ",") begin
        if (i > start) check_named(rec, cfg.expect_kind.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function void check_named(sam_block_rec rec, string name);
    int handle;
    int count;
    handle = rec.handle;
    case (name)
      "rewrite": begin
        if (cfg.rewrite_moment(rec.open_index, count) >= 0) begin
          sam_report::check(
              sm_redecoded(handle) == 1 && sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0,
              $sformatf(
              "block %0d: re-decoded with rewritten rows and clean (model re-decoded %0d, clean %0d, %0d wrong bytes)",
              rec.number,
              sm_redecoded(
                  handle
              ),
              sm_clean(
                  handle
              ),
              sm_bytes_wrong(
                  handle
              )
              ));
        end
      end
      "no_redecode": begin
        sam_report::check(sm_redecoded(handle) != 1, $sformatf(
                          "block %0d: not re-decoded", rec.number));
      end
      "exact_clean": begin
        sam_report::check(sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0, $sformatf(
                          "block %0d: clean with the data written (model clean %0d, %0d wrong bytes)",
                          rec.number,
                          sm_clean(
                              handle
                          ),
                          sm_bytes_wrong(
                              handle
                          )
                          ));
      end
      "clean": begin
        sam_report::check(
            sm_clean(handle) != 0 && sm_h(handle) == 2 && sm_pp_rounds(handle) == 0, $sformatf(
            "block %0d: a clean block ends clean at h 2 (model h %0d)", rec.number, sm_h(handle)));
      end
      "stall_clears": begin
        sam_report::check(sm_clean(handle) != 0 && sm_pp_rounds(handle) > 0 && sm_bytes_wrong(handle
                          ) == 0, $sformatf(
                          "block %0d: the stall step clears the pattern (model clean %0d, pp %0d)",
                          rec.number,
                          sm_clean(
                              handle
                          ),
                          sm_pp_rounds(
                              handle
                          )
                          ));
      end
      "stall_fails": begin
        sam_report::check(sm_clean(handle) == 0 && sm_eps(handle) == MAX_ERASURES, $sformatf(
                          "block %0d: a 2x2 stall at eps 32 ends failed (model clean %0d, eps %0d)",
                          rec.number,
                          sm_clean(
                              handle
                          ),
                          sm_eps(
                              handle
                          )
                          ));
      end
      "vote": begin
        sam_report::check(sm_clean(handle) != 0 && sm_pp_rounds(handle) > 0 && sm_bytes_wrong(handle
                          ) == 0, $sformatf(
                          "block %0d: the vote undoes the planted miscorrection (model clean %0d, pp %0d)",
                          rec.number,
                          sm_clean(
                              handle
                          ),
                          sm_pp_rounds(
                              handle
                          )
                          ));
      end
      "eps32": begin
        if (rec.open_index > 0) begin
          sam_report::check(
              sm_eps(handle) == MAX_ERASURES && sm_four_track(handle) != 0, $sformatf(
              "block %0d: four dead tracks give eps 32 (model eps %0d)", rec.number, sm_eps(handle)
              ));
        end
      end
      "no_drop": begin
        sam_report::check(sm_dropped_count(handle) == 0 && sm_flagged_count(handle) > 0, $sformatf(
                          "block %0d: flagged (%0d bytes) with no dropped column (model %0d)", rec.number,
                          sm_flagged_count(handle), sm_dropped_count(handle)));
      end
      "limit0": begin
        sam_report::check(sm_flags_enabled(handle) == 0 && sm_dropped_count(handle) == 0 && sm_flagged_count(handle) > 0,
                          $sformatf("block %0d: limit 0 turns the flags off, %0d flagged bytes counted",
                                    rec.number, sm_flagged_count(handle)));
      end
      "twopass": begin
        sam_report::check(sm_dropped_count(handle) > 0 && sm_clean(handle) == 1, $sformatf(
                          "block %0d: %0d dropped columns, clean %0d (model)", rec.number,
                          sm_dropped_count(handle), sm_clean(handle)));
      end
      "not_wrong_clean": begin
        sam_report::check(sm_clean(handle) == 0 || sm_bytes_wrong(handle) == 0, $sformatf(
                          "block %0d: not clean with wrong bytes (model clean %0d, %0d wrong bytes, pp %0d)",
                          rec.number, sm_clean(handle), sm_bytes_wrong(handle), sm_pp_rounds(handle)));
      end
      "combined_safe": begin
        if (sm_combined(handle) == 1) begin
          sam_report::check(sm_clean(handle) == 0 || sm_bytes_wrong(handle) == 0, $sformatf(
                            "block %0d: combined block not clean with wrong bytes (model clean %0d, %0d wrong bytes)",
                            rec.number, sm_clean(handle), sm_bytes_wrong(handle)));
        end
      end
      "longdec", "concurrent", "concurrent1", "deadchain", "deadwait": begin
        if (cfg.long_block(rec.open_index)) begin
          long_end_h[rec.number] = sm_h(handle);
          long_end_early[rec.number] = sm_early_end(handle) != 0;
        end
        if (name == "longdec") begin
          sam_report::check(sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0 && rec.mask == 0, $sformatf(
                            "block %0d: clean with the data written at mask 0 (model clean %0d, %0d wrong bytes, mask %08h)",
                            rec.number, sm_clean(handle), sm_bytes_wrong(handle), rec.mask));
        end
      end
      "live": begin
        sam_report::check(rec.mask == 0, $sformatf(
                          "block %0d: no live track declared dead (mask %08h)", rec.number, rec.mask
                          ));
      end
      default: ;
    endcase
  endfunction
endclass
