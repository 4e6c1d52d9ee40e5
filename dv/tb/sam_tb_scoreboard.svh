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

  // counts since the last reset, as the registers hold them
  int reg_blocks;
  int reg_clean;
  int reg_failed;
  int reg_early;
  int reg_preempt;
  int reg_deadline;
  int reg_dropped;
  int reg_erase_off;
  longint reg_row_corr;
  longint reg_col_corr;
  int corr_blocks_checked;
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

  function new(sam_tb_cfg cfg, sam_ingest_model ingest, sam_host_sink host);
    this.cfg = cfg;
    this.ingest = ingest;
    this.host = host;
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
    reg_row_corr = 0;
    reg_col_corr = 0;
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
    text = "";
    g0 = beat_of(got, 0);
    w0 = beat_of(want, 0);
    if (g0[15:0] != w0[15:0]) text = {text, $sformatf(" block %0d/%0d", g0[15:0], w0[15:0])};
    foreach (names[bit_index]) begin
      if (g0[bit_index] != w0[bit_index])
        text = {text, $sformatf(" %s %0d/%0d", names[bit_index], g0[bit_index], w0[bit_index])};
    end
    if (g0[31:25] != w0[31:25]) text = {text, " beat0 unused bits"};
    if (g0[41:32] != w0[41:32]) text = {text, $sformatf(" h %0d/%0d", g0[41:32], w0[41:32])};
    if (g0[47:42] != w0[47:42]) text = {text, $sformatf(" pp %0d/%0d", g0[47:42], w0[47:42])};
    if (g0[63:48] != w0[63:48]) text = {text, $sformatf(" count %0d/%0d", g0[63:48], w0[63:48])};
    if (got[DB_MASK_LSB+:32] != want[DB_MASK_LSB+:32]) begin
      text = {text, $sformatf(" mask %08h/%08h", got[DB_MASK_LSB+:32], want[DB_MASK_LSB+:32])};
    end
    if (got[DB_EPS_LSB+:9] != want[DB_EPS_LSB+:9]) begin
      text = {text, $sformatf(" eps %0d/%0d", got[DB_EPS_LSB+:9], want[DB_EPS_LSB+:9])};
    end
    if (got[DB_MISSING_LSB+:9] != want[DB_MISSING_LSB+:9]) begin
      text = {text, $sformatf(" missing %0d/%0d", got[DB_MISSING_LSB+:9], want[DB_MISSING_LSB+:9])};
    end
    if ({got[127:121], got[111:105]} != {want[127:121], want[111:105]})
      text = {text, " beat1 unused bits"};
    text = {
      text, map_diff("row failing", got[DB_ROW_FAIL_LSB+:256], want[DB_ROW_FAIL_LSB+:256], 256)
    };
    text = {
      text, map_diff("column failing", got[DB_COL_FAIL_LSB+:192], want[DB_COL_FAIL_LSB+:192], 192)
    };
    text = {
      text,
      map_diff("column anchored", got[DB_COL_ANCHOR_LSB+:192], want[DB_COL_ANCHOR_LSB+:192], 192)
    };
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
  function desc_t expected_desc(sam_block_rec rec, desc_t got);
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
    want[DB_MASK_LSB+:32] = rec.mask;
    want[DB_EPS_LSB+:EPS_W] = EPS_W'(sm_eps(handle));
    want[DB_MISSING_LSB+:9] = 9'(popcount256(rec.missing));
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
    else take_block(got, handoff == null ? -1 : handoff.slot, t_desc);
  endfunction

  function void take_drop(desc_t got);
    desc_t want;
    int count;
    int unsigned first;
    sam_block_rec rec;
    first = got[15:0];
    count = got[DB_COUNT_LSB+:16];
    drop_records++;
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
      if (i == 0 && rec.open_index == drop_run_end) begin
        sam_report::fail($sformatf(
                         "blocks dropped back to back are split over drop records (record of block %0d follows the previous one)",
                         first
                         ));
      end
      check_open_order(rec, 1'b1);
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

  function void take_block(desc_t got, int slot, longint unsigned t_desc);
    sam_block_rec rec;
    desc_t want;
    int unsigned number;
    int stop_h;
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

    // reference decode, stopped where the block was ended early
    stop_h = (got[DB_PREEMPT] || got[DB_DEADLINE]) ? int'(got[DB_H_LSB+:HW]) : 0;
    void'(sm_decode_mask(rec.handle, int'(rec.mask), rec.cap, rec.vote, stop_h));
    want = expected_desc(rec, got);
    diff = desc_diff(got, want);
    sam_report::check(got === want, $sformatf("block %0d descriptor (DUT/model):%s", number, diff));
    if (stop_h > 0 && sm_early_end(rec.handle) == 0) begin
      sam_report::fail(
          $sformatf("block %0d ended early at h %0d, the model ends there by itself", number, stop_h
          ));
    end

    // outcome counts
    reg_blocks++;
    if (got[DB_CLEAN]) reg_clean++;
    if (got[DB_FAILED]) reg_failed++;
    if (got[DB_PREEMPT] || got[DB_DEADLINE]) reg_early++;
    if (got[DB_PREEMPT]) reg_preempt++;
    if (got[DB_DEADLINE]) reg_deadline++;
    if (got[DB_ERASE_OFF]) reg_erase_off++;
    reg_row_corr += longint'(sm_row_corrections(rec.handle));
    reg_col_corr += longint'(sm_col_corrections(rec.handle));
    if (got[DB_CLEAN]) clean_blocks++;
    if (got[DB_FAILED]) failed_blocks++;
    if (got[DB_PREEMPT]) preempt_blocks++;
    if (got[DB_DEADLINE]) deadline_blocks++;
    if (got[DB_PREEMPT] || got[DB_DEADLINE]) early_blocks++;
    if (got[DB_DEADLINE] && int'(got[DB_H_LSB+:HW]) > max_early_h)
      max_early_h = int'(got[DB_H_LSB+:HW]);
    if (got[DB_CAP]) cap_blocks++;
    if (got[DB_PP_LSB+:PPW] != 0) pp_blocks++;
    if (got[DB_ERASE_OFF]) erase_off_blocks++;
    if (got[DB_UNDECODED]) undecoded_blocks++;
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

    check_data(rec);
    check_close(rec);
    if (slot >= 0 && slot < NUM_SLOTS) begin
      if (!got[DB_UNDECODED]) begin
        check_syn_words(rec, slot);
        check_row_status(rec, slot);
      end
      check_drain_words(rec, slot);
    end
    check_timing(rec);
    check_expectation(rec);

    sam_report::note($sformatf(
                     "block %0d: %s h %0d pp %0d eps %0d mask %08h%s",
                     number,
                     got[DB_CLEAN] ? string'("clean") : string'("failed"),
                     got[DB_H_LSB+:HW],
                     got[DB_PP_LSB+:PPW],
                     got[DB_EPS_LSB+:EPS_W],
                     rec.mask,
                     stop_h > 0 ? string'(" ended early") : string'("")
                     ));
    sm_block_free(rec.handle);
    rec.handle = -1;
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
    foreach (data.beats[i]) begin
      for (int k = 0; k < 16; k++) begin
        int index;
        int want;
        index = 16 * i + k;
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

  // syndrome pass reads the received words once and zeroes missing rows
  function void check_syn_words(sam_block_rec rec, int slot);
    int bad_count;
    int bad_data;
    string first;
    bad_count = 0;
    bad_data = 0;
    first = "";
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (rec.arrived[row]) begin
          if (hub.syn_reads[slot][row][slice] != 1 || hub.syn_writes[slot][row][slice] != 0)
            bad_count++;
          else begin
            word_t want;
            want = '0;
            for (int k = 0; k < SLICE_COLS; k++) begin
              if (slice * SLICE_COLS + k < NUM_COLS)
                want[8*k+:8] = rec.recv[row][slice*SLICE_COLS+k];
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
        end else if (hub.syn_reads[slot][row][slice] != 0 || hub.syn_writes[slot][row][slice] != 1) begin
          bad_count++;
        end
      end
    end
    sam_report::check(bad_count == 0, $sformatf(
                      "block %0d: %0d buffer words not read exactly once (arrived rows) or zeroed once (missing rows) by the syndrome pass",
                      rec.number,
                      bad_count
                      ));
    sam_report::check(bad_data == 0 && hub.syn_nonzero_writes[slot] == 0, $sformatf(
                      "block %0d: %0d syndrome pass words differ from the received rows, %0d nonzero fills%s",
                      rec.number,
                      bad_data,
                      hub.syn_nonzero_writes[slot],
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
      if (!rec.arrived[row]) begin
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
                      "block %0d: %0d of %0d loaded row syndromes differ from the received rows%s",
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
  function void check_first_syndromes(sam_block_rec rec, sam_decode_info info);
    int bad;
    string first;
    bad   = 0;
    first = "";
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

  // held syndromes at the end against the model, and pass timing
  function void check_timing(sam_block_rec rec);
    sam_decode_info info;
    sam_decode_info list[$];
    logic [NUM_COLS-1:0] col_map;
    logic [NUM_ROWS-1:0] row_map;
    longint unsigned latency;
    if (!hub.decodes.exists(rec.number) || hub.decodes[rec.number].size() == 0) begin
      if (sm_undecoded(rec.handle) == 0)
        sam_report::note($sformatf("block %0d: no decode seen", rec.number));
      return;
    end
    list = hub.decodes[rec.number];
    info = list.pop_front();
    hub.decodes[rec.number] = list;
    if (hub.decodes[rec.number].size() == 0) hub.decodes.delete(rec.number);
    check_first_syndromes(rec, info);

    // bytes corrected by rows and by columns, counted by the sequencer
    sam_report::check(info.row_corr == sm_row_corrections(rec.handle
                      ) && info.col_corr == sm_col_corrections(rec.handle), $sformatf(
                      "block %0d: %0d row and %0d column corrections counted, model %0d and %0d",
                      rec.number,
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
    void'(sm_col_fail_map(rec.handle, col_map));
    sam_report::check(info.col_nz_end == col_map, $sformatf(
                      "block %0d: held column syndromes at the end%s",
                      rec.number,
                      map_diff(
                          " nonzero", 256'(info.col_nz_end), 256'(col_map), NUM_COLS
                      )
                      ));
    void'(sm_row_fail_map(rec.handle, row_map));
    sam_report::check(info.row_nz_end == row_map, $sformatf(
                      "block %0d: held row syndromes at the end%s",
                      rec.number,
                      map_diff(
                          " nonzero", info.row_nz_end, row_map, NUM_ROWS
                      )
                      ));
    latency = info.t_h2 > rec.t_close ? info.t_h2 - rec.t_close : 0;
    h2_latency_sum += latency;
    h2_count++;
    if (latency > h2_latency_max) h2_latency_max = latency;
    if (latency > 10000) h2_over++;
    decode_sum += info.t_end - info.t_start;
    decode_count++;
    if (info.t_end - info.t_start > decode_max) decode_max = info.t_end - info.t_start;
  endfunction

  // what the scenario was built to show
  function void check_expectation(sam_block_rec rec);
    int handle;
    handle = rec.handle;
    case (cfg.expect_kind)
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
      "live": begin
        sam_report::check(rec.mask == 0, $sformatf(
                          "block %0d: no live track declared dead (mask %08h)", rec.number, rec.mask
                          ));
      end
      default: ;
    endcase
  endfunction
endclass
