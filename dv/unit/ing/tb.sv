// Ingest unit testbench

interface sam_ing_tb_port_if (
    input logic clk
);
  import sam_pkg::*;

  logic                   rst_n;
  logic                   tvalid;
  logic                   tready;
  word_t                  tdata;
  logic  [          15:0] tkeep;
  logic                   tlast;
  logic  [RD_TUSER_W-1:0] tuser;
endinterface

module tb;
  import sam_pkg::*;
  import sam_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int CLOSE_SPACING = 48;
  localparam int SETTLE_CYCLES = 48;
  localparam int DTD_SEED = 32'h1234_5678;
  localparam int HOOK_CLOSE = 1;
  localparam int HOOK_RELEASE = 2;
  localparam int STAGE_GAP = 6;
  // the window must still be open at the fourth rising edge after the last beat's transfer
  localparam int DECIDE_EDGES = 4;

  typedef enum int {
    ROW_WELL,
    ROW_SHORT,
    ROW_LONG,
    ROW_KEEP,
    ROW_LAST_KEEP,
    ROW_TRACK,
    ROW_USER
  } row_kind_e;

  // byte flags drawn for each beat of a row
  typedef enum int {
    FLAGS_RANDOM,
    FLAGS_ONES,
    FLAGS_NONE,
    FLAGS_LANE15,
    FLAGS_GIVEN
  } flag_mode_e;

  // a row's flags as its six table words, word k at bits 32k to 32k+31
  typedef logic [FLAG_WORDS*FLAG_WORD_W-1:0] padded_flags_t;
  typedef logic [FLAG_WORDS-1:0] word_map_t;

  typedef enum int {
    SLOT_FREE,
    SLOT_OPEN,
    SLOT_CLOSED
  } slot_state_e;

  typedef struct {
    bit alloc;
    bit jump;
    int block;
  } slot_event_t;

  typedef struct {
    bit         miss;
    int         track;
    bit         exact;
    track_map_t tracks;
  } report_t;

  class CloseExpect;
    int            slot;
    int            block;
    row_map_t      arrived;
    row_map_t      exact;
    int            report_index;
    int            table_value  [NUM_ROWS];
    padded_flags_t flags        [NUM_ROWS];
    word_map_t     flags_known  [NUM_ROWS];
  endclass

  class ModelBlock;
    int       block;
    row_map_t seen;
    int       count;
    bit       store;
    int       slot;
    row_map_t arrived;
    row_map_t exact;
    int       table_value[NUM_ROWS];
  endclass

  class ReadJob;
    int       slot;
    row_map_t check;
    int       table_value[NUM_ROWS];
    int       next_row;
  endclass

  typedef struct {
    longint cycle;
    int     row;
    bit     check;
    int     value;
  } read_pending_t;

  class StageRow;
    int            slot;
    int            row;
    word_t         words [NUM_SLICES];
    padded_flags_t flags;
  endclass

  typedef struct {
    int         index;
    int         slice;
    word_t      data;
    flag_word_t flags;
  } stage_read_t;

  typedef struct {
    longint     cycle;
    word_t      data;
    flag_word_t flags;
  } stage_pending_t;

  // Reads of one flag table, row by row and each row's six words in order, each word checked
  // where the model knows it. A read is kept as row * FLAG_WORDS + word.
  class FlagJob;
    int            slot;
    int            reads       [       $];
    padded_flags_t flags       [NUM_ROWS];
    word_map_t     known       [NUM_ROWS];
    bit            eager;
    longint        ready_cycle;
  endclass

  typedef struct {
    longint     cycle;
    int         slot;
    int         row;
    int         word;
    bit         check;
    flag_word_t flags;
  } flag_pending_t;

  typedef struct {
    int         slot;
    int         row;
    int         word;
    flag_word_t flags;
  } flag_write_t;

  typedef struct {
    int slot;
    int row;
    int value;
  } write_back_t;

  // accumulation events as the model expects them
  typedef struct {
    int slot;
    bit enable;
  } acc_open_t;

  typedef struct {
    int        slot;
    int        row;
    int        slice;
    word_t     data;
    lane_map_t flags;
  } acc_beat_t;

  typedef struct {
    int slot;
    bit accept;
    bit duplicate;
  } acc_end_t;

  // model, stand-ins and stimulus
  class IngEnv;
    virtual sam_ing_tb_port_if port;
    virtual sam_bufport_if buf_port;
    virtual sam_rstrd_if rst_rd;
    virtual sam_slot_if slot;
    virtual sam_dtd_if dtd;
    virtual sam_cfg_if cfg;
    virtual sam_stat_if stat;
    virtual sam_stage_if stage;
    virtual sam_rstwr_if rst_wr;
    virtual sam_rflag_if rflag;
    virtual sam_accin_if acc;
    int queue_peak = 0;

    function new(virtual sam_ing_tb_port_if port, virtual sam_bufport_if buf_port,
                 virtual sam_rstrd_if rst_rd, virtual sam_slot_if slot, virtual sam_dtd_if dtd,
                 virtual sam_cfg_if cfg, virtual sam_stat_if stat);
      this.port = port;
      this.buf_port = buf_port;
      this.rst_rd = rst_rd;
      this.slot = slot;
      this.dtd = dtd;
      this.cfg = cfg;
      this.stat = stat;
    endfunction

    bit strict = 1'b1;

    function int signed16(input int value);
      int low;
      low = value & 'hffff;
      return low >= 'h8000 ? low - 'h10000 : low;
    endfunction

    function int lowest(input bit [NUM_SLOTS-1:0] map);
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (map[i]) begin
          return i;
        end
      end
      return 0;
    endfunction

    // expectations, filled by the model as beats are driven
    slot_event_t exp_slot_events[$];
    report_t exp_reports[$];
    CloseExpect exp_closes[$];
    // slots named as closing, by the cycle in which the unit handles the closing beat
    bit [NUM_SLOTS-1:0] exp_closing[longint];
    int count_closing = 0;

    // reference model of ingest
    ModelBlock m_open[$];
    bit m_ref_valid;
    int m_ref_block;
    bit m_row_active;
    int m_beat_index;
    bit [TUSER_W-1:0] m_user;
    bit m_bad;
    bit m_take;
    bit m_completes;
    ModelBlock m_target;
    row_bytes_t m_bytes;
    bit [NUM_SLOTS-1:0] m_free;
    bit [NUM_SLOTS-1:0] m_closed;
    int m_reports;
    int m_late = 0;
    int m_dup = 0;
    int m_malformed = 0;

    // accumulation events of slot-holding blocks
    acc_open_t exp_acc_open[$];
    acc_beat_t exp_acc_beat[$];
    acc_end_t exp_acc_end[$];
    int exp_acc_close[$];
    bit m_row_dup;
    int count_acc_open = 0;
    int count_acc_beat = 0;
    int count_acc_accept = 0;
    int count_acc_reject = 0;
    int count_acc_dup = 0;
    int count_acc_close = 0;

    function void m_acc_end(input bit accept);
      exp_acc_end.push_back('{m_target.slot, accept && !m_row_dup, m_row_dup});
    endfunction
    bit m_written[NUM_SLOTS][NUM_SLICES][NUM_ROWS];
    word_t m_word[NUM_SLOTS][NUM_SLICES][NUM_ROWS];

    // flag tables as the model expects them, and the flags of the row in progress
    flag_mode_e flag_mode = FLAGS_RANDOM;
    lane_map_t given_flags[NUM_SLICES];
    padded_flags_t m_row_flags = '0;
    padded_flags_t m_table[NUM_SLOTS][NUM_ROWS];
    word_map_t m_table_known[NUM_SLOTS][NUM_ROWS];

    // staging windows as driven, staged rows and the late row in flight
    bit w_open[NUM_SLOTS];
    int w_block[NUM_SLOTS];
    StageRow m_staged[$];
    bit m_stage_cand = 1'b0;
    bit m_stage_lost;
    int m_stage_slot;
    word_t m_stage_words[NUM_SLICES];
    int m_stage_commits = 0;
    int m_discard = 0;
    bit release_pending = 1'b0;

    function int m_stage_find(input int slot_index, input int row);
      foreach (m_staged[i]) begin
        if (m_staged[i].slot == slot_index && m_staged[i].row == row) begin
          return i;
        end
      end
      return -1;
    endfunction

    // a late row takes an entry when its block has an open window and the store has room
    function void m_stage_try(input int number);
      m_stage_cand = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (w_open[s] && w_block[s] == (number & 'hffff)) begin
          m_stage_cand = m_staged.size() < STAGE_ROWS;
          m_stage_slot = s;
          m_stage_lost = 1'b0;
          return;
        end
      end
    endfunction

    function void m_stage_end(input int row);
      StageRow entry;
      int syndromes;
      syndromes = c1_syndromes(m_bytes);
      m_stage_cand = 1'b0;
      if (m_bad || syndromes != 0 || m_user[TU_FLAG_BIT] || m_stage_lost || m_stage_find(
              m_stage_slot, row
          ) >= 0) begin
        return;
      end
      entry = new();
      entry.slot = m_stage_slot;
      entry.row = row;
      entry.words = m_stage_words;
      entry.flags = m_row_flags;
      m_staged.push_back(entry);
      m_stage_commits++;
    endfunction

    // window and release drives, seen by the unit from the next edge
    function void set_window(input int slot_index, input bit open, input int number);
      slot.stage_open[slot_index] = open;
      slot.stage_block[slot_index] = blk_t'(number);
      w_open[slot_index] = open;
      w_block[slot_index] = number & 'hffff;
      if (!open && m_stage_cand && m_stage_slot == slot_index) begin
        m_stage_lost = 1'b1;
      end
    endfunction

    function void release_stage(input int slot_index);
      StageRow kept[$];
      release_pending   = 1'b1;
      slot.release_slot = slot_t'(slot_index);
      foreach (m_staged[i]) begin
        if (m_staged[i].slot != slot_index) begin
          kept.push_back(m_staged[i]);
        end
      end
      m_staged = kept;
      if (m_stage_cand && m_stage_slot == slot_index) begin
        m_stage_lost = 1'b1;
      end
    endfunction

    function void m_push_report(input report_t report);
      exp_reports.push_back(report);
      m_reports++;
    endfunction

    function void m_close(input ModelBlock block, input bit by_flush = 1'b0);
      CloseExpect expect_close;
      int index;
      index = m_reports;
      for (int i = 0; i < m_open.size(); i++) begin
        if (m_open[i] == block) begin
          m_open.delete(i);
          break;
        end
      end
      for (int k = 0; k < ROWS_PER_TRACK; k++) begin
        report_t report;
        report.miss   = 1'b1;
        report.track  = 0;
        report.exact  = 1'b0;
        report.tracks = ~block.arrived[NUM_TRACKS*k+:NUM_TRACKS];
        m_push_report(report);
      end
      if (block.store) begin
        expect_close = new();
        expect_close.slot = block.slot;
        exp_acc_close.push_back(block.slot);
        expect_close.block = block.block;
        expect_close.arrived = block.arrived;
        expect_close.exact = block.exact;
        expect_close.report_index = index;
        expect_close.table_value = block.table_value;
        for (int r = 0; r < NUM_ROWS; r++) begin
          expect_close.flags[r] = m_table[block.slot][r];
          expect_close.flags_known[r] = m_table_known[block.slot][r];
        end
        exp_closes.push_back(expect_close);
        m_closed[block.slot] = 1'b1;
        if (!by_flush) begin
          exp_closing[cycle+1] |= NUM_SLOTS'(1) << block.slot;
        end
      end
    endfunction

    function ModelBlock m_open_block(input int number, input bit jump = 1'b0);
      ModelBlock   block;
      slot_event_t event_record;
      block = new();
      block.block = number;
      block.seen = '0;
      block.count = 0;
      block.arrived = '0;
      block.exact = '0;
      event_record.block = number;
      event_record.jump = jump;
      if (m_free != '0) begin
        block.store = 1'b1;
        block.slot = lowest(m_free);
        m_free[block.slot] = 1'b0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int r = 0; r < NUM_ROWS; r++) begin
            m_written[block.slot][s][r] = 1'b0;
          end
        end
        event_record.alloc = 1'b1;
      end else begin
        block.store = 1'b0;
        block.slot = 0;
        event_record.alloc = 1'b0;
      end
      exp_slot_events.push_back(event_record);
      if (block.store) begin
        exp_acc_open.push_back('{block.slot, cfg.accum_enable});
      end
      m_ref_valid = 1'b1;
      m_ref_block = number;
      m_open.push_back(block);
      return block;
    endfunction

    function void m_flush();
      if (m_row_active && m_take && m_target.store) begin
        m_acc_end(1'b0);
      end
      // a row cut by the flush is its row's latest copy, and missing
      if (m_row_active && m_take) begin
        m_target.arrived[int'(m_user[12:5])] = 1'b0;
        m_target.exact[int'(m_user[12:5])]   = 1'b0;
      end
      while (m_open.size() > 0) begin
        m_close(m_open[0], 1'b1);
      end
      m_ref_valid = 1'b0;
      if (m_row_active) begin
        m_take = 1'b0;
        m_stage_cand = 1'b0;
      end
    endfunction

    // first beat of a row: find or open its block
    function void m_head(input int number, input int row);
      ModelBlock hit_block;
      ModelBlock closing[$];
      int distance;
      bit jump;
      hit_block = null;
      jump = 1'b0;
      m_completes = 1'b0;
      m_stage_cand = 1'b0;
      m_row_dup = 1'b0;
      foreach (m_open[i]) begin
        if (m_open[i].block == number) begin
          hit_block = m_open[i];
        end
      end
      if (hit_block != null) begin
        m_take = 1'b1;
        m_target = hit_block;
        m_row_dup = hit_block.seen[row];
        if (hit_block.seen[row]) begin
          m_dup++;
        end else begin
          hit_block.seen[row] = 1'b1;
          hit_block.count++;
          m_completes = hit_block.count == NUM_ROWS;
        end
        return;
      end
      if (m_ref_valid) begin
        distance = signed16(number - m_ref_block);
        if (distance >= 1) begin
          foreach (m_open[i]) begin
            if (signed16(number - m_open[i].block) >= 2) begin
              closing.push_back(m_open[i]);
            end
          end
          foreach (closing[i]) begin
            m_close(closing[i]);
          end
          if (m_open.size() == 2) begin
            m_close(m_open[0]);
          end
        end else if (distance > -4) begin
          m_take = 1'b0;
          m_late++;
          m_stage_try(number);
          return;
        end else begin
          while (m_open.size() > 0) begin
            m_close(m_open[0]);
          end
          jump = 1'b1;
        end
      end
      m_target = m_open_block(number, jump);
      m_target.seen[row] = 1'b1;
      m_target.count = 1;
      m_take = 1'b1;
    endfunction

    function void m_beat(input word_t data, input bit [15:0] keep, input bit last,
                         input bit [TUSER_W-1:0] user, input lane_map_t flags);
      int beat;
      int row;
      if (!m_row_active) begin
        m_user = user;
        m_bad  = int'(user[4:0]) != int'(user[12:5]) % NUM_TRACKS;
        beat   = 0;
        m_head(int'(user[28:13]), int'(user[12:5]));
      end else begin
        beat = m_beat_index;
        if (user != m_user) begin
          m_bad = 1'b1;
        end
      end
      row = int'(m_user[12:5]);
      if (beat < NUM_SLICES - 1) begin
        m_bad |= keep != 16'hffff;
      end else if (beat == NUM_SLICES - 1) begin
        m_bad |= keep != 16'h7fff;
      end else begin
        m_bad = 1'b1;
      end
      m_bad |= last != (beat == NUM_SLICES - 1);
      if (beat < NUM_SLICES) begin
        for (int k = 0; k < SLICE_COLS; k++) begin
          if (SLICE_COLS * beat + k < NUM_COLS) begin
            m_row_flags[SLICE_COLS*beat+k] = flags[k];
          end
        end
      end
      if ((m_take || m_stage_cand) && beat < NUM_SLICES) begin
        word_t word;
        word = data;
        if (beat == NUM_SLICES - 1) begin
          word[127:120] = 8'h00;
        end
        for (int k = 0; k < SLICE_COLS; k++) begin
          if (SLICE_COLS * beat + k < NUM_COLS) begin
            m_bytes[SLICE_COLS*beat+k] = int'(word[8*k+:8]);
          end
        end
        m_stage_words[beat] = word;
        if (m_take && m_target.store) begin
          acc_beat_t acc_beat;
          acc_beat.slot  = m_target.slot;
          acc_beat.row   = row;
          acc_beat.slice = beat;
          acc_beat.data  = word;
          acc_beat.flags = flags;
          for (int k = 0; k < SLICE_COLS; k++) begin
            if (!keep[k] || SLICE_COLS * beat + k >= NUM_COLS) begin
              acc_beat.data[8*k+:8] = 8'h00;
              acc_beat.flags[k] = 1'b0;
            end
          end
          exp_acc_beat.push_back(acc_beat);
          m_written[m_target.slot][beat][row] = 1'b1;
          m_word[m_target.slot][beat][row] = word;
          // the table takes a word with the second beat of its pair, word 5 with beat 10
          if (beat % 2 == 1 || beat == NUM_SLICES - 1) begin
            m_table[m_target.slot][row][FLAG_WORD_W*(beat/2)+:FLAG_WORD_W] =
                m_row_flags[FLAG_WORD_W*(beat/2)+:FLAG_WORD_W];
            m_table_known[m_target.slot][row][beat/2] = 1'b1;
          end
        end
      end
      m_beat_index = beat >= NUM_SLICES ? NUM_SLICES : beat + 1;
      m_row_active = !last;
      if (last && m_stage_cand) begin
        m_stage_end(row);
      end
      if (last && m_take && m_target.store) begin
        m_acc_end(!m_bad);
      end
      if (last && m_take) begin
        if (m_bad) begin
          m_malformed++;
          m_target.arrived[row] = 1'b0;
          m_target.exact[row]   = 1'b0;
        end else begin
          report_t report;
          int syndromes;
          syndromes = c1_syndromes(m_bytes);
          report.miss = 1'b0;
          report.track = row % NUM_TRACKS;
          report.exact = syndromes == 0 && !m_user[TU_FLAG_BIT];
          report.tracks = '0;
          m_push_report(report);
          m_target.arrived[row] = 1'b1;
          m_target.exact[row] = syndromes == 0;
          m_target.table_value[row] = syndromes;
        end
        if (m_completes) begin
          m_close(m_target);
        end
      end
    endfunction

    // would the first beat of this row close a block
    function bit m_would_close(input int number, input int row);
      int distance;
      foreach (m_open[i]) begin
        if (m_open[i].block == number) begin
          return !m_open[i].seen[row] && m_open[i].count == NUM_ROWS - 1;
        end
      end
      if (!m_ref_valid || m_open.size() == 0) begin
        return 1'b0;
      end
      distance = signed16(number - m_ref_block);
      if (distance >= 1) begin
        if (m_open.size() == 2) begin
          return 1'b1;
        end
        return signed16(number - m_open[0].block) >= 2;
      end
      return distance <= -4;
    endfunction

    function void m_reset();
      m_open.delete();
      m_ref_valid = 1'b0;
      m_row_active = 1'b0;
      m_take = 1'b0;
      m_free = '1;
      m_closed = '0;
      m_reports = 0;
      m_staged.delete();
      m_stage_cand = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int r = 0; r < NUM_ROWS; r++) begin
          m_table_known[s][r] = '0;
        end
      end
      exp_slot_events.delete();
      exp_reports.delete();
      exp_closes.delete();
      exp_closing.delete();
      exp_acc_open.delete();
      exp_acc_beat.delete();
      exp_acc_end.delete();
      exp_acc_close.delete();
    endfunction

    // dead-track stand-in: registered, and its map moves with every report it takes
    int unsigned dtd_state;
    track_map_t dead_history[$];
    int seen_rows = 0;
    int seen_misses = 0;
    int seen_erase_off = 0;
    int seen_exact = 0;


    function track_map_t dead_of(input int unsigned state);
      track_map_t map;
      int count;
      map   = '0;
      count = int'(state[27:25]);
      for (int i = 0; i < count; i++) begin
        map[(state>>(4*i))&31] = 1'b1;
      end
      return map;
    endfunction

    function void dtd_take(input int unsigned mix);
      dtd_state = dtd_state * 1103515245 + 12345 + mix;
      dead_history.push_back(dead_of(dtd_state));
    endfunction

    // sequencer and buffer stand-ins
    slot_state_e slot_state[NUM_SLOTS];
    bit [NUM_SLOTS-1:0] tb_free;
    bit [NUM_SLOTS-1:0] release_mask = '0;
    bit tb_written[NUM_SLOTS][NUM_SLICES][NUM_ROWS];
    word_t tb_word[NUM_SLOTS][NUM_SLICES][NUM_ROWS];
    int count_alloc = 0;
    int count_drop = 0;
    int count_close = 0;
    int count_writes = 0;
    int count_late = 0;
    int count_dup = 0;
    int count_malformed = 0;

    // row unit stand-in reading the table
    ReadJob read_jobs[$];
    read_pending_t read_pending[$];
    int count_table_reads = 0;
    int count_table_stalls = 0;

    function void check_buffer(input int slot_index, input int block);
      int bad_words;
      bad_words = 0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int r = 0; r < NUM_ROWS; r++) begin
          if (tb_written[slot_index][s][r] != m_written[slot_index][s][r] ||
              (m_written[slot_index][s][r] && tb_word[slot_index][s][r] != m_word[slot_index][s][r]))
              begin
            bad_words++;
            if (bad_words <= 3) begin
              $display("ing: slot %0d slice %0d row %0d written %0d/%0d data %h expected %h",
                       slot_index, s, r, tb_written[slot_index][s][r], m_written[slot_index][s][r],
                       tb_word[slot_index][s][r], m_word[slot_index][s][r]);
            end
          end
        end
      end
      check(bad_words == 0, $sformatf(
            "buffer of block %0d has %0d wrong words at close", block, bad_words));
    endfunction

    function void on_close();
      CloseExpect expect_close;
      int index;
      ReadJob job;
      count_close++;
      check(slot_state[slot.close_slot] == SLOT_OPEN, $sformatf(
            "close of slot %0d that is not open", slot.close_slot));
      slot_state[slot.close_slot] = SLOT_CLOSED;
      check(slot.close_erase_off == ($countones(slot.close_mask) > MAX_DEAD_TRACKS),
            "erase_off agrees with the mask");
      seen_erase_off += int'(slot.close_erase_off);
      if (!strict) begin
        return;
      end
      if (exp_closes.size() == 0) begin
        check(1'b0, $sformatf("unexpected close of block %0d", slot.close_block));
        return;
      end
      expect_close = exp_closes.pop_front();
      index = expect_close.report_index;
      check(
          int'(slot.close_block) == expect_close.block && int'(slot.close_slot) == expect_close.slot,
          $sformatf(
          "close block %0d slot %0d, expected block %0d slot %0d",
          slot.close_block,
          slot.close_slot,
          expect_close.block,
          expect_close.slot
          ));
      check(slot.close_arrived == expect_close.arrived, $sformatf(
            "arrived map of block %0d", expect_close.block));
      check(slot.close_exact == expect_close.exact, $sformatf(
            "exact map of block %0d", expect_close.block));
      if (index < dead_history.size()) begin
        check(slot.close_mask == dead_history[index], $sformatf(
              "mask of block %0d is %h, expected %h after %0d reports",
              expect_close.block,
              slot.close_mask,
              dead_history[index],
              index
              ));
      end else begin
        check(1'b0, "close came before the reports ahead of it");
      end
      check_buffer(int'(slot.close_slot), expect_close.block);
      job = new();
      job.slot = expect_close.slot;
      job.check = expect_close.arrived;
      job.table_value = expect_close.table_value;
      job.next_row = 0;
      read_jobs.push_back(job);
      flag_jobs.push_back(close_flag_job(expect_close));
    endfunction

    // read the flags of a closed block, eagerly from its last row when a test asks
    function FlagJob close_flag_job(input CloseExpect expect_close);
      FlagJob job;
      job = new();
      job.slot = expect_close.slot;
      job.flags = expect_close.flags;
      job.known = expect_close.flags_known;
      job.eager = eager_first >= 0;
      job.ready_cycle = cycle;
      if (job.eager) begin
        push_row_reads(job, eager_first);
      end
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (r != eager_first) begin
          push_row_reads(job, r);
        end
      end
      return job;
    endfunction

    function FlagJob table_flag_job(input int slot_index, input int first, input int count);
      FlagJob job;
      job = new();
      job.slot = slot_index;
      job.eager = 1'b0;
      job.ready_cycle = cycle;
      for (int r = 0; r < NUM_ROWS; r++) begin
        job.flags[r] = m_table[slot_index][r];
        job.known[r] = m_table_known[slot_index][r];
      end
      for (int r = first; r < first + count; r++) begin
        push_row_reads(job, r);
      end
      return job;
    endfunction

    function void push_row_reads(input FlagJob job, input int row);
      for (int k = 0; k < FLAG_WORDS; k++) begin
        job.reads.push_back(row * FLAG_WORDS + k);
      end
    endfunction

    function flag_word_t word_of(input padded_flags_t flags, input int word);
      return flags[FLAG_WORD_W*word+:FLAG_WORD_W];
    endfunction

    function void on_report();
      report_t expect_report;
      int unsigned mix;
      check(!(dtd.row_valid && dtd.miss_valid), "row report and miss vector in one cycle");
      if (dtd.row_valid) begin
        seen_rows++;
        seen_exact += int'(dtd.row_exact);
        mix = {dtd.row_track, dtd.row_exact};
      end else begin
        seen_misses++;
        mix = dtd.miss_tracks ^ 32'h5555_0000;
      end
      dtd_take(mix);
      if (!strict) begin
        return;
      end
      if (exp_reports.size() == 0) begin
        check(1'b0, "unexpected dead-track report");
        return;
      end
      expect_report = exp_reports.pop_front();
      if (dtd.row_valid) begin
        check(
            !expect_report.miss && int'(dtd.row_track) == expect_report.track &&
                  dtd.row_exact == expect_report.exact,
            $sformatf(
            "row report track %0d exact %0d, expected miss %0d track %0d exact %0d",
            dtd.row_track,
            dtd.row_exact,
            expect_report.miss,
            expect_report.track,
            expect_report.exact
            ));
      end else begin
        check(expect_report.miss && dtd.miss_tracks == expect_report.tracks, $sformatf(
              "miss vector %h, expected miss %0d vector %h",
              dtd.miss_tracks,
              expect_report.miss,
              expect_report.tracks
              ));
      end
    endfunction

    // A slot is named in the cycle that handles its closing beat, never for a flush. The storm
    // of one-beat rows runs past the model, so only the slot state is judged there.
    function void on_closing();
      bit [NUM_SLOTS-1:0] expect_map;
      expect_map = exp_closing.exists(cycle) ? exp_closing[cycle] : '0;
      exp_closing.delete(cycle);
      count_closing += $countones(slot.closing);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        check(!slot.closing[s] || slot_state[s] == SLOT_OPEN, $sformatf(
              "slot %0d named as closing while not open", s));
      end
      if (!strict) begin
        return;
      end
      check(slot.closing == expect_map, $sformatf("closing slots %b, expected %b", slot.closing,
                                                  expect_map));
    endfunction

    function void on_slot_event();
      slot_event_t expect_event;
      check(!(slot.alloc && slot.drop), "alloc and drop in one cycle");
      if (slot.alloc) begin
        count_alloc++;
        check(slot.free_ok && tb_free[slot.free_slot], "alloc without a free slot");
        tb_free[slot.free_slot] = 1'b0;
        slot_state[slot.free_slot] = SLOT_OPEN;
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int r = 0; r < NUM_ROWS; r++) begin
            tb_written[slot.free_slot][s][r] = 1'b0;
          end
        end
      end
      if (slot.drop) begin
        count_drop++;
      end
      check(!slot.open_jump || slot.alloc || slot.drop, "open jump without an alloc or drop");
      if (!strict || !(slot.alloc || slot.drop)) begin
        return;
      end
      if (exp_slot_events.size() == 0) begin
        check(1'b0, "unexpected alloc or drop");
        return;
      end
      expect_event = exp_slot_events.pop_front();
      check(slot.open_jump == expect_event.jump, $sformatf(
            "open jump %0d at block %0d, expected %0d",
            slot.open_jump,
            expect_event.block,
            expect_event.jump
            ));
      if (slot.alloc) begin
        check(expect_event.alloc && int'(slot.alloc_block) == expect_event.block, $sformatf(
              "alloc of block %0d, expected alloc %0d of block %0d",
              slot.alloc_block,
              expect_event.alloc,
              expect_event.block
              ));
      end else begin
        check(!expect_event.alloc && int'(slot.drop_block) == expect_event.block, $sformatf(
              "drop of block %0d, expected alloc %0d of block %0d",
              slot.drop_block,
              expect_event.alloc,
              expect_event.block
              ));
      end
    endfunction

    function void on_write();
      int slot_index;
      slot_index = int'(buf_port.req_slot);
      count_writes++;
      if (!(buf_port.req_write && slot_index < NUM_SLOTS && int'(buf_port.req_slice) < NUM_SLICES))
          begin
        check(1'b0, "malformed buffer request");
        return;
      end
      if (slot_state[slot_index] != SLOT_OPEN) begin
        check(1'b0, $sformatf("buffer write to slot %0d that is not filling", slot_index));
      end
      tb_written[slot_index][buf_port.req_slice][buf_port.req_row] = 1'b1;
      tb_word[slot_index][buf_port.req_slice][buf_port.req_row] = buf_port.req_wdata;
    endfunction

    function void on_table();
      read_pending_t pending;
      ReadJob job;
      bit accepted;
      if (rst_rd.rsp_valid) begin
        if (read_pending.size() == 0) begin
          check(1'b0, "table response without a request");
        end else begin
          pending = read_pending.pop_front();
          check(cycle == pending.cycle + RST_RD_LAT, "table response latency");
          if (pending.check) begin
            check({rst_rd.rsp_s2, rst_rd.rsp_s1} == 16'(pending.value), $sformatf(
                  "table row %0d holds %h, expected %h",
                  pending.row,
                  {
                    rst_rd.rsp_s2, rst_rd.rsp_s1
                  },
                  pending.value
                  ));
          end
          count_table_reads++;
        end
      end

      // record an accepted request
      accepted = rst_rd.req_valid && rst_rd.req_ready;
      if (rst_rd.req_valid && !rst_rd.req_ready) begin
        count_table_stalls++;
      end
      if (accepted) begin
        job = read_jobs[0];
        pending.cycle = cycle;
        pending.row = int'(rst_rd.req_row);
        pending.check = job.check[rst_rd.req_row];
        pending.value = job.table_value[rst_rd.req_row];
        read_pending.push_back(pending);
        job.next_row++;
        if (job.next_row == NUM_ROWS) begin
          void'(read_jobs.pop_front());
        end
      end

      // hold a refused request, otherwise maybe issue the next row
      if (rst_rd.req_valid && !accepted) begin
        return;
      end
      if (read_jobs.size() > 0 && ($urandom % 4) != 0) begin
        job = read_jobs[0];
        rst_rd.req_valid <= 1'b1;
        rst_rd.req_slot  <= slot_t'(job.slot);
        rst_rd.req_row   <= row_t'(job.next_row);
      end else begin
        rst_rd.req_valid <= 1'b0;
      end
    endfunction

    // staging read port stand-in
    stage_read_t stage_reads[$];
    stage_pending_t stage_pending[$];
    int count_stage_reads = 0;
    int count_stage_stalls = 0;
    int count_staged = 0;
    int count_discard = 0;

    function void on_stage();
      stage_pending_t pending;
      if (stage.rsp_valid) begin
        if (stage_pending.size() == 0) begin
          check(1'b0, "staging response without a request");
        end else begin
          pending = stage_pending.pop_front();
          check(cycle == pending.cycle + STAGE_RD_LAT, "staging response latency");
          check(stage.rsp_data == pending.data, $sformatf(
                "staged word %h, expected %h", stage.rsp_data, pending.data));
          check(stage.rsp_flags == pending.flags, $sformatf(
                "staged flags %h, expected %h", stage.rsp_flags, pending.flags));
          count_stage_reads++;
        end
      end
      if (stage.rd_valid && stage.rd_ready) begin
        pending.cycle = cycle;
        pending.data  = stage_reads[0].data;
        pending.flags = stage_reads[0].flags;
        void'(stage_reads.pop_front());
        stage_pending.push_back(pending);
      end else if (stage.rd_valid) begin
        count_stage_stalls++;
        return;
      end
      if (stage_reads.size() > 0 && ($urandom % 4) != 0) begin
        stage.rd_valid <= 1'b1;
        stage.rd_index <= stage_idx_t'(stage_reads[0].index);
        stage.rd_slice <= slice_t'(stage_reads[0].slice);
      end else begin
        stage.rd_valid <= 1'b0;
      end
    endfunction

    // syndrome write-back stand-in
    write_back_t backs[$];
    int count_backs = 0;
    int count_back_stalls = 0;

    function void on_back();
      if (rst_wr.req_valid && rst_wr.req_ready) begin
        void'(backs.pop_front());
        count_backs++;
      end else if (rst_wr.req_valid) begin
        count_back_stalls++;
        return;
      end
      if (backs.size() > 0 && ($urandom % 3) != 0) begin
        rst_wr.req_valid <= 1'b1;
        rst_wr.req_slot  <= slot_t'(backs[0].slot);
        rst_wr.req_row   <= row_t'(backs[0].row);
        rst_wr.req_s1    <= gf_t'(backs[0].value);
        rst_wr.req_s2    <= gf_t'(backs[0].value >> 8);
      end else begin
        rst_wr.req_valid <= 1'b0;
      end
    endfunction

    // flag table stand-in of the syndrome pass: reads, and writes of the re-pass copy
    FlagJob flag_jobs[$];
    flag_pending_t flag_pending[$];
    flag_write_t flag_writes[$];
    int eager_first = -1;
    int count_flag_reads = 0;
    int count_flag_checked = 0;
    int count_flag_stalls = 0;
    int count_flag_busy_waits = 0;
    int count_flag_writes = 0;
    int count_flag_write_stalls = 0;
    longint eager_delay_max = 0;

    function void on_rflag();
      flag_pending_t pending;
      FlagJob job;
      bit accepted;
      if (rflag.rsp_valid) begin
        if (flag_pending.size() == 0) begin
          check(1'b0, "flag response without a request");
        end else begin
          pending = flag_pending.pop_front();
          check(cycle == pending.cycle + RFLAG_RD_LAT, "flag response latency");
          if (pending.check) begin
            check(rflag.rsp_flags == pending.flags, $sformatf(
                  "flags of slot %0d row %0d word %0d are %h, expected %h",
                  pending.slot,
                  pending.row,
                  pending.word,
                  rflag.rsp_flags,
                  pending.flags
                  ));
            count_flag_checked++;
          end
          count_flag_reads++;
        end
      end

      // record an accepted read
      accepted = rflag.rd_valid && rflag.rd_ready;
      if (rflag.rd_valid) begin
        check(!rflag.wr_busy[rflag.rd_slot] || !accepted,
              "flag read accepted while its table is busy");
      end
      if (rflag.rd_valid && !rflag.rd_ready) begin
        count_flag_stalls++;
      end
      if (accepted) begin
        job = flag_jobs[0];
        pending.cycle = cycle;
        pending.slot = job.slot;
        pending.row = job.reads[0] / FLAG_WORDS;
        pending.word = job.reads[0] % FLAG_WORDS;
        pending.check = job.known[pending.row][pending.word];
        pending.flags = word_of(job.flags[pending.row], pending.word);
        flag_pending.push_back(pending);
        if (job.eager && job.reads.size() == NUM_ROWS * FLAG_WORDS) begin
          if (cycle - job.ready_cycle > eager_delay_max) begin
            eager_delay_max = cycle - job.ready_cycle;
          end
        end
        void'(job.reads.pop_front());
        if (job.reads.size() == 0) begin
          void'(flag_jobs.pop_front());
        end
      end

      // hold a refused read, else issue the next one unless its table is busy
      if (!(rflag.rd_valid && !accepted)) begin
        if (flag_jobs.size() > 0 && rflag.wr_busy[flag_jobs[0].slot]) begin
          count_flag_busy_waits++;
          rflag.rd_valid <= 1'b0;
        end else if (flag_jobs.size() > 0 && (flag_jobs[0].eager || ($urandom % 8) != 0)) begin
          rflag.rd_valid <= 1'b1;
          rflag.rd_slot  <= slot_t'(flag_jobs[0].slot);
          rflag.rd_row   <= row_t'(flag_jobs[0].reads[0] / FLAG_WORDS);
          rflag.rd_word  <= flag_idx_t'(flag_jobs[0].reads[0] % FLAG_WORDS);
        end else begin
          rflag.rd_valid <= 1'b0;
        end
      end

      // writes of the re-pass copy go into the model once accepted
      if (rflag.wr_valid && rflag.wr_ready) begin
        m_table[flag_writes[0].slot][flag_writes[0].row][FLAG_WORD_W*flag_writes[0].word+:
                                                         FLAG_WORD_W] = flag_writes[0].flags;
        m_table_known[flag_writes[0].slot][flag_writes[0].row][flag_writes[0].word] = 1'b1;
        void'(flag_writes.pop_front());
        count_flag_writes++;
      end else if (rflag.wr_valid) begin
        count_flag_write_stalls++;
        return;
      end
      if (flag_writes.size() > 0 && ($urandom % 8) != 0) begin
        rflag.wr_valid <= 1'b1;
        rflag.wr_slot  <= slot_t'(flag_writes[0].slot);
        rflag.wr_row   <= row_t'(flag_writes[0].row);
        rflag.wr_word  <= flag_idx_t'(flag_writes[0].word);
        rflag.wr_flags <= flag_writes[0].flags;
      end else begin
        rflag.wr_valid <= 1'b0;
      end
    endfunction

    // accumulation events against the model, each kind in its own order
    function void on_acc();
      if (acc.open_valid) begin
        count_acc_open++;
        if (strict) begin
          if (exp_acc_open.size() == 0) begin
            check(1'b0, $sformatf("unexpected accumulation open of slot %0d", acc.open_slot));
          end else begin
            acc_open_t expect_open;
            expect_open = exp_acc_open.pop_front();
            check(int'(acc.open_slot) == expect_open.slot && acc.open_enable == expect_open.enable,
                  $sformatf(
                  "accumulation open slot %0d enable %0d, expected slot %0d enable %0d",
                  acc.open_slot,
                  acc.open_enable,
                  expect_open.slot,
                  expect_open.enable
                  ));
          end
        end
      end
      if (acc.beat_valid) begin
        count_acc_beat++;
        if (strict) begin
          if (exp_acc_beat.size() == 0) begin
            check(1'b0, $sformatf(
                  "unexpected accumulation beat of slot %0d row %0d", acc.beat_slot, acc.beat_row));
          end else begin
            acc_beat_t expect_beat;
            expect_beat = exp_acc_beat.pop_front();
            check(
                int'(acc.beat_slot) == expect_beat.slot && int'(acc.beat_row) == expect_beat.row &&
                      int'(acc.beat_slice) == expect_beat.slice &&
                      acc.beat_data == expect_beat.data && acc.beat_flags == expect_beat.flags,
                $sformatf(
                "accumulation beat slot %0d row %0d slice %0d data %h flags %h, expected %0d %0d %0d %h %h",
                acc.beat_slot,
                acc.beat_row,
                acc.beat_slice,
                acc.beat_data,
                acc.beat_flags,
                expect_beat.slot,
                expect_beat.row,
                expect_beat.slice,
                expect_beat.data,
                expect_beat.flags
                ));
          end
        end
      end
      if (acc.end_valid) begin
        count_acc_accept += int'(acc.end_accept);
        count_acc_reject += int'(!acc.end_accept);
        count_acc_dup += int'(acc.end_duplicate);
        if (strict) begin
          if (exp_acc_end.size() == 0) begin
            check(1'b0, $sformatf("unexpected accumulation end of slot %0d", acc.end_slot));
          end else begin
            acc_end_t expect_end;
            expect_end = exp_acc_end.pop_front();
            check(
                int'(acc.end_slot) == expect_end.slot && acc.end_accept == expect_end.accept &&
                      acc.end_duplicate == expect_end.duplicate,
                $sformatf(
                "accumulation end slot %0d accept %0d duplicate %0d, expected %0d %0d %0d",
                acc.end_slot,
                acc.end_accept,
                acc.end_duplicate,
                expect_end.slot,
                expect_end.accept,
                expect_end.duplicate
                ));
          end
        end
      end
      if (acc.close_valid) begin
        count_acc_close++;
        if (strict) begin
          if (exp_acc_close.size() == 0) begin
            check(1'b0, $sformatf("unexpected accumulation close of slot %0d", acc.close_slot));
          end else begin
            int expect_slot;
            expect_slot = exp_acc_close.pop_front();
            check(int'(acc.close_slot) == expect_slot, $sformatf(
                  "accumulation close of slot %0d, expected slot %0d", acc.close_slot, expect_slot
                  ));
          end
        end
      end
    endfunction

    // every monitor samples at the rising edge, close before writes

    function void sample ();
      if (cycle > WATCHDOG_CYCLES) watchdog_expired();
      if (!port.rst_n) begin
        check(port.tready == 1'b0, "rd_tready low in reset");
        for (int i = 0; i < NUM_SLOTS; i++) begin
          slot_state[i] = SLOT_FREE;
        end
        tb_free = '1;
        release_mask = '0;
        slot.free_ok   <= 1'b1;
        slot.free_slot <= '0;
        read_jobs.delete();
        read_pending.delete();
        rst_rd.req_valid <= 1'b0;
        stage_reads.delete();
        stage_pending.delete();
        stage.rd_valid <= 1'b0;
        backs.delete();
        rst_wr.req_valid <= 1'b0;
        flag_jobs.delete();
        flag_pending.delete();
        flag_writes.delete();
        rflag.rd_valid <= 1'b0;
        rflag.wr_valid <= 1'b0;
        check(!rflag.rd_ready && !rflag.wr_ready, "flag ports ready in reset");
        check(!rst_wr.req_ready, "write-back port ready in reset");
        dtd_state = DTD_SEED;
        dead_history.delete();
        dead_history.push_back(dead_of(dtd_state));
        dtd.dead <= dead_of(dtd_state);
      end else begin
        check(port.tready == 1'b1, "rd_tready high out of reset");
        on_acc();
        on_closing();
        if (slot.close_valid) begin
          on_close();
        end
        if (buf_port.req_valid) begin
          on_write();
        end
        on_slot_event();
        if (dtd.row_valid || dtd.miss_valid) begin
          on_report();
          dtd.dead <= dead_of(dtd_state);
        end
        count_late += int'(stat.late_row);
        count_dup += int'(stat.dup_row);
        count_malformed += int'(stat.malformed_row);
        count_staged += int'(stat.staged);
        count_discard += int'(stat.rd_discard);
        on_table();
        on_stage();
        on_back();
        on_rflag();
        for (int i = 0; i < NUM_SLOTS; i++) begin
          if (release_mask[i]) begin
            tb_free[i] = 1'b1;
            slot_state[i] = SLOT_FREE;
          end
        end
        release_mask = '0;
        slot.free_ok   <= tb_free != '0;
        slot.free_slot <= slot_t'(lowest(tb_free));
      end
      cycle++;
    endfunction


    // stimulus, applied after the falling edge
    longint last_close_cycle = 0;

    function void apply(input bit valid, input word_t data, input bit [15:0] keep, input bit last,
                        input bit [TUSER_W-1:0] user, input bit flush, input lane_map_t flags = '0);
      port.tvalid = valid;
      port.tdata = data;
      port.tkeep = keep;
      port.tlast = last;
      port.tuser = {flags, user};
      cfg.flush = flush;
      slot.release_valid = release_pending;
      release_pending = 1'b0;
      if (flush) begin
        m_flush();
      end
      if (valid && cfg.mode_write) begin
        m_discard++;
      end else if (valid) begin
        m_beat(data, keep, last, user, flags);
      end
    endfunction

    task drive(input bit valid, input word_t data, input bit [15:0] keep, input bit last,
               input bit [TUSER_W-1:0] user, input bit flush, input lane_map_t flags = '0);
      @(negedge port.clk);
      apply(valid, data, keep, last, user, flush, flags);
    endtask

    task idle(input int cycles);
      repeat (cycles) begin
        drive(1'b0, random_word(), 16'($urandom), 1'($urandom), TUSER_W'($urandom), 1'b0,
              lane_map_t'($urandom));
      end
    endtask

    // flags of one beat in the current mode
    function lane_map_t beat_flags(input int beat);
      lane_map_t flags;
      case (flag_mode)
        FLAGS_ONES: flags = '1;
        FLAGS_NONE: flags = '0;
        FLAGS_GIVEN: flags = beat < NUM_SLICES ? given_flags[beat] : lane_map_t'($urandom);
        FLAGS_LANE15: begin
          flags = lane_map_t'($urandom);
          if (beat == NUM_SLICES - 1) begin
            flags[SLICE_COLS-1] = 1'b1;
          end
        end
        default: flags = lane_map_t'($urandom);
      endcase
      return flags;
    endfunction

    task flush_now();
      drive(1'b0, random_word(), 16'h0, 1'b0, '0, 1'b1);
      last_close_cycle = cycle;
    endtask

    function bit [TUSER_W-1:0] make_user(input int number, input int row, input int track,
                                         input bit flag);
      bit [TUSER_W-1:0] user;
      user = '0;
      user[4:0] = 5'(track);
      user[12:5] = 8'(row);
      user[28:13] = 16'(number);
      user[TU_FLAG_BIT] = flag;
      return user;
    endfunction

    // a C1 codeword with the given number of byte errors
    function void make_row(output row_bytes_t bytes, input int errors);
      bytes = random_c1_row();
      for (int e = 0; e < errors; e++) begin
        bytes[$urandom%NUM_COLS] ^= 1 + int'($urandom % 255);
      end
    endfunction

    // one row on the read port, in any of its malformed forms
    task send_row(input int number, input int row, input row_kind_e kind = ROW_WELL,
                  input int errors = 0, input bit flag = 1'b0, input int gap_percent = 0,
                  input int short_beats = 0, input int flush_beat = -1, input int hook_beat = -1,
                  input int hook_kind = 0, input int hook_slot = 0, input int keep_beat = -1);
      row_bytes_t bytes;
      word_t beats[$];
      bit [15:0] keeps[$];
      bit lasts[$];
      bit [TUSER_W-1:0] users[$];
      lane_map_t flags[$];
      bit [TUSER_W-1:0] user;
      int count;
      int pick;
      make_row(bytes, errors);
      user = make_user(number, row, row % NUM_TRACKS, flag);
      if (kind == ROW_TRACK) begin
        user[4:0] = 5'((row + 1 + int'($urandom % 31)) % NUM_TRACKS);
      end
      for (int b = 0; b < NUM_SLICES; b++) begin
        word_t word;
        word = random_word();
        for (int k = 0; k < SLICE_COLS; k++) begin
          if (SLICE_COLS * b + k < NUM_COLS) begin
            word[8*k+:8] = 8'(bytes[SLICE_COLS*b+k]);
          end
        end
        beats.push_back(word);
        keeps.push_back(b == NUM_SLICES - 1 ? 16'h7fff : 16'hffff);
        lasts.push_back(b == NUM_SLICES - 1);
        users.push_back(user);
        flags.push_back(beat_flags(b));
      end
      case (kind)
        ROW_SHORT: begin
          count = short_beats > 0 ? short_beats : 1 + int'($urandom % (NUM_SLICES - 1));
          while (beats.size() > count) begin
            void'(beats.pop_back());
            void'(keeps.pop_back());
            void'(lasts.pop_back());
            void'(users.pop_back());
            void'(flags.pop_back());
          end
          lasts[count-1] = 1'b1;
        end
        ROW_LONG: begin
          count = 1 + int'($urandom % 4);
          lasts[NUM_SLICES-1] = 1'b0;
          for (int i = 0; i < count; i++) begin
            beats.push_back(random_word());
            keeps.push_back(16'hffff);
            lasts.push_back(i == count - 1);
            users.push_back(user);
            flags.push_back(beat_flags(NUM_SLICES + i));
          end
        end
        ROW_KEEP: begin
          if (keep_beat >= 0) begin
            keeps[keep_beat] = 16'hfff0;
          end else begin
            pick = int'($urandom % NUM_SLICES);
            keeps[pick] ^= 16'(1 << ($urandom % 16));
          end
        end
        ROW_LAST_KEEP: keeps[NUM_SLICES-1] = 16'hffff;
        ROW_USER: begin
          pick = 1 + int'($urandom % (NUM_SLICES - 1));
          users[pick] ^= TUSER_W'(1) << ($urandom % TUSER_W);
        end
        default: ;
      endcase
      foreach (beats[i]) begin
        while (int'($urandom % 100) < gap_percent) begin
          idle(1);
        end
        @(negedge port.clk);
        if (i == hook_beat && hook_kind == HOOK_CLOSE) begin
          set_window(hook_slot, 1'b0, w_block[hook_slot]);
        end else if (i == hook_beat && hook_kind == HOOK_RELEASE) begin
          release_stage(hook_slot);
        end
        apply(1'b1, beats[i], keeps[i], lasts[i], users[i], i == flush_beat, flags[i]);
      end
    endtask

    // keep close walks apart so that the four block records always suffice
    task send_spaced(input int number, input int row, input row_kind_e kind = ROW_WELL,
                     input int errors = 0, input bit flag = 1'b0, input int gap_percent = 0);
      if (m_would_close(number, row)) begin
        while (cycle < last_close_cycle + CLOSE_SPACING) begin
          idle(1);
        end
        send_row(number, row, kind, errors, flag, gap_percent);
        last_close_cycle = cycle;
      end else begin
        send_row(number, row, kind, errors, flag, gap_percent);
      end
    endtask

    task settle();
      int guard;
      idle(SETTLE_CYCLES);
      guard = 0;
      while ((read_jobs.size() > 0 || read_pending.size() > 0 || flag_jobs.size() > 0 ||
              flag_pending.size() > 0 || flag_writes.size() > 0) && guard < 20000) begin
        idle(1);
        guard++;
      end
      check(guard < 20000, "table reads never finished");
      if (strict) begin
        check(exp_reports.size() == 0, $sformatf("%0d reports never came", exp_reports.size()));
        check(exp_closes.size() == 0, $sformatf("%0d closes never came", exp_closes.size()));
        check(exp_slot_events.size() == 0, $sformatf(
              "%0d allocs or drops never came", exp_slot_events.size()));
        check(
            exp_acc_open.size() == 0 && exp_acc_beat.size() == 0 && exp_acc_end.size() == 0 &&
                  exp_acc_close.size() == 0,
            $sformatf(
            "accumulation events never came: %0d opens, %0d beats, %0d ends, %0d closes",
            exp_acc_open.size(),
            exp_acc_beat.size(),
            exp_acc_end.size(),
            exp_acc_close.size()
            ));
      end
      check_value(count_late, m_late, "late rows");
      check_value(count_dup, m_dup, "duplicate rows");
      check_value(count_malformed, m_malformed, "malformed rows");
      check_value(count_staged, m_stage_commits, "staged rows");
      check_value(count_discard, m_discard, "discarded beats");
      if (strict) begin
        check(
            slot.newest_valid == m_ref_valid &&
              (!m_ref_valid || int'(slot.newest_block) == m_ref_block),
            $sformatf(
            "newest block %0d valid %0d, expected %0d valid %0d",
            slot.newest_block,
            slot.newest_valid,
            m_ref_block,
            m_ref_valid
            ));
        check(stat.rd_idle == (m_open.size() == 0), $sformatf(
              "rd_idle %0d with %0d blocks open", stat.rd_idle, m_open.size()));
      end
    endtask

    // read every flag table back, all rows the model knows
    task check_flag_tables();
      int guard;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        flag_jobs.push_back(table_flag_job(s, 0, NUM_ROWS));
      end
      guard = 0;
      while ((flag_jobs.size() > 0 || flag_pending.size() > 0) && guard < 20000) begin
        idle(1);
        guard++;
      end
      check(guard < 20000, "flag table reads never finished");
    endtask

    task release_slots();
      bit [NUM_SLOTS-1:0] closed;
      settle();
      if (strict) begin
        check_flag_tables();
      end
      closed = '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        closed[i] = slot_state[i] == SLOT_CLOSED;
      end
      if (strict) begin
        check(closed == m_closed, $sformatf("closed slots %b, expected %b", closed, m_closed));
      end
      @(negedge port.clk);
      release_mask = closed;
      m_free |= closed;
      m_closed = '0;
      idle(2);
    endtask

    task reset_unit(input int cycles, input bit beat_after, input int number, input int row);
      @(negedge port.clk);
      port.rst_n  = 1'b0;
      port.tvalid = 1'b0;
      cfg.flush   = 1'b0;
      repeat (cycles - 1) begin
        @(negedge port.clk);
      end
      @(negedge port.clk);
      m_reset();
      port.rst_n  = 1'b1;
      port.tvalid = 1'b0;
      if (beat_after) begin
        row_bytes_t bytes;
        word_t word;
        make_row(bytes, 0);
        word = random_word();
        for (int k = 0; k < SLICE_COLS; k++) begin
          word[8*k+:8] = 8'(bytes[k]);
        end
        apply(1'b1, word, 16'hffff, 1'b0, make_user(number, row, row % NUM_TRACKS, 1'b0), 1'b0);
      end
    endtask

    // send the rest of a row whose first beat went out with reset_unit
    task finish_row(input int number, input int row);
      for (int b = 1; b < NUM_SLICES; b++) begin
        drive(1'b1, random_word(), b == NUM_SLICES - 1 ? 16'h7fff : 16'hffff, b == NUM_SLICES - 1,
              make_user(number, row, row % NUM_TRACKS, 1'b0), 1'b0);
      end
    endtask

    function row_kind_e random_kind();
      case ($urandom % 6)
        0: return ROW_SHORT;
        1: return ROW_LONG;
        2: return ROW_KEEP;
        3: return ROW_LAST_KEEP;
        4: return ROW_TRACK;
        default: return ROW_USER;
      endcase
    endfunction

    // two whole blocks in row order, then a partial one closed by a jump of two
    task test_basic();
      report("whole blocks, back-to-back beats");
      for (int b = 0; b < 2; b++) begin
        for (int r = 0; r < NUM_ROWS; r++) begin
          send_row(100 + b, r, ROW_WELL, ($urandom % 3 == 0) ? 0 : 1 + int'($urandom % 2), 1'b0,
                   b * 20);
        end
      end
      for (int r = 0; r < 40; r++) begin
        send_row(102, r, ROW_WELL, int'($urandom % 2));
      end
      idle(CLOSE_SPACING);
      send_row(104, 0, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    // every malformed form, duplicates both ways and sync loss
    task test_malformed();
      int order[NUM_ROWS];
      report("malformed rows, duplicates and sync loss");
      for (int r = 0; r < NUM_ROWS; r++) begin
        order[r] = r;
      end
      order.shuffle();
      foreach (order[i]) begin
        int r;
        r = order[i];
        case (r % 12)
          0: send_row(300, r, ROW_SHORT, 0, 1'b0, 10);
          1: send_row(300, r, ROW_LONG, 0, 1'b0, 10);
          2: send_row(300, r, ROW_KEEP);
          3: send_row(300, r, ROW_LAST_KEEP);
          4: send_row(300, r, ROW_TRACK);
          5: send_row(300, r, ROW_USER);
          6: begin
            send_row(300, r, ROW_WELL, 0);
            send_row(300, r, random_kind());
          end
          7: begin
            send_row(300, r, random_kind());
            send_row(300, r, ROW_WELL, 0);
          end
          8: begin
            send_row(300, r, ROW_WELL, 0);
            send_row(300, r, ROW_WELL, 1);
          end
          9: send_row(300, r, ROW_WELL, 0, 1'b1);
          10: ;
          default: send_row(300, r, ROW_WELL, int'($urandom % 2), 1'b0, 30);
        endcase
      end
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    // design review case DR4: skewed adjacent blocks, a late row, a jump back and the wrap
    task test_dr4();
      int numbers[4];
      report("interleaved blocks, late row, reposition and block-number wrap");
      numbers = '{65534, 65535, 0, 1};
      for (int r = 0; r < NUM_ROWS - 24; r++) begin
        send_spaced(numbers[0], r, ROW_WELL, int'($urandom % 2));
      end
      for (int i = 0; i < 3; i++) begin
        for (int k = 0; k < 24; k++) begin
          send_spaced(numbers[i], NUM_ROWS - 24 + k, ROW_WELL, int'($urandom % 2));
          send_spaced(numbers[i+1], k, ROW_WELL, int'($urandom % 2), 1'b0, 5);
        end
        for (int r = 24; r < NUM_ROWS - 24; r++) begin
          send_spaced(numbers[i+1], r, ROW_WELL, int'($urandom % 2));
          if (i == 2 && r == 30) begin
            send_spaced(numbers[0], 7, ROW_WELL, 0);
          end
        end
      end
      send_spaced(numbers[1], 3, ROW_WELL, 0);
      for (int r = 0; r < 20; r++) begin
        send_spaced(40000, r, ROW_WELL, int'($urandom % 2));
      end
      send_spaced(1, 250, ROW_WELL, 0);
      for (int r = 0; r < 10; r++) begin
        send_spaced(40003, r, ROW_WELL, 0);
      end
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    // half the number range apart, two open blocks need not be adjacent
    task test_half_range();
      report("open blocks half the number range apart");
      for (int r = 0; r < 3; r++) begin
        send_spaced(10, r, ROW_WELL, 0);
        send_spaced(11, r, ROW_WELL, 1);
      end
      send_spaced(10 + 32768, 0, ROW_WELL, 0);
      send_spaced(10, 5, ROW_WELL, 0);
      send_spaced(10 + 32769, 0, ROW_WELL, 0);
      send_spaced(10 + 32768, 1, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    // edges of the late window and of the advance range
    task test_boundaries();
      report("late window and advance range edges");
      send_spaced(2000, 0, ROW_WELL, 0);
      send_spaced(1997, 1, ROW_WELL, 0);
      send_spaced(2000, 1, ROW_WELL, 1);
      send_spaced(1996, 2, ROW_WELL, 0);
      send_spaced(1996 + 32767, 3, ROW_WELL, 0);
      send_spaced((1996 + 32767 + 32768) % 65536, 4, ROW_WELL, 0);
      send_spaced((1996 + 32767 + 32768 + 1) % 65536, 5, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    // more blocks than slots while nothing drains
    task test_exhaustion();
      report("slot exhaustion and drops");
      for (int b = 0; b < NUM_SLOTS + 3; b++) begin
        for (int r = 0; r < 12; r++) begin
          if (r != 5) begin
            send_spaced(500 + b, r * 3, ROW_WELL, int'($urandom % 2), 1'b0, 10);
          end
        end
      end
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
      for (int r = 0; r < 4; r++) begin
        send_spaced(600, r, ROW_WELL, 0);
      end
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    task test_flush();
      report("flush between rows, in mid-row and with a first beat");
      for (int r = 0; r < 10; r++) begin
        send_row(700, r, ROW_WELL, int'($urandom % 2));
      end
      idle(2);
      flush_now();
      idle(CLOSE_SPACING);
      for (int r = 0; r < 6; r++) begin
        send_row(700, r, ROW_WELL, int'($urandom % 2));
      end
      idle(CLOSE_SPACING);
      send_row(700, 6, ROW_WELL, 0, 1'b0, 20, 0, 4);
      last_close_cycle = cycle;
      idle(CLOSE_SPACING);
      send_row(700, 7, ROW_WELL, 0, 1'b0, 0, 0, 0);
      last_close_cycle = cycle;
      idle(CLOSE_SPACING);
      send_row(701, 1, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      flush_now();
      idle(CLOSE_SPACING);
      flush_now();
      idle(CLOSE_SPACING);
      release_slots();
    endtask

    // first beats of a well-formed row, a flush in the idle cycle after beat count - 1, then the
    // rest of the row, which is discarded
    task send_cut_idle(input int number, input int row, input int count);
      bit [TUSER_W-1:0] user;
      user = make_user(number, row, row % NUM_TRACKS, 1'b0);
      for (int b = 0; b < NUM_SLICES; b++) begin
        if (b == count) begin
          flush_now();
        end
        drive(1'b1, random_word(), b == NUM_SLICES - 1 ? 16'h7fff : 16'hffff, b == NUM_SLICES - 1,
              user, 1'b0, beat_flags(b));
      end
    endtask

    // A copy of a row cut by a flush is the row's latest copy, so its row is missing at the
    // close that the flush makes, whatever its first copy was. The flush meets beat 1 to 10 of
    // the copy, or an idle cycle in mid-row.
    task test_cut_dup();
      int dup_before;
      int malformed_before;
      report("duplicate row cut by a flush at each beat");
      dup_before = count_dup;
      malformed_before = count_malformed;
      for (int cut = 1; cut < NUM_SLICES; cut++) begin
        for (int r = 0; r < 12; r++) begin
          send_row(7600 + cut, r, r == 9 ? ROW_SHORT : ROW_WELL, r == 7 ? 1 : 0, r == 8, 0, 4);
        end
        send_row(7600 + cut, 5 + cut % 5, ROW_WELL, int'($urandom % 2), 1'b0, 0, 0, cut);
        last_close_cycle = cycle;
        idle(CLOSE_SPACING);
        release_slots();
      end
      report("duplicate row cut by a flush in an idle cycle");
      for (int cut = 1; cut < NUM_SLICES; cut += 3) begin
        for (int r = 0; r < 12; r++) begin
          send_row(7620 + cut, r, ROW_WELL, 0);
        end
        send_cut_idle(7620 + cut, 6, cut);
        idle(CLOSE_SPACING);
        release_slots();
      end
      check_value(count_dup - dup_before, NUM_SLICES - 1 + 4, "cut duplicates counted");
      check_value(count_malformed - malformed_before, NUM_SLICES - 1, "malformed rows beside cuts");
      report("first copy of a row cut by a flush at each beat");
      for (int cut = 1; cut < NUM_SLICES; cut++) begin
        for (int r = 0; r < 4; r++) begin
          send_row(7640 + cut, r, ROW_WELL, 0);
        end
        send_row(7640 + cut, 4, ROW_WELL, 0, 1'b0, 0, 0, cut);
        last_close_cycle = cycle;
        idle(CLOSE_SPACING);
        release_slots();
      end
      check_value(count_malformed - malformed_before, NUM_SLICES - 1, "malformed rows after cuts");
    endtask

    // A malformed row that closes its block, then a well-formed copy of it at once, which is
    // late. The closing row carries TKEEP 0xFFFF on beat 10, TKEEP 0xFFF0 on beat 3 or TLAST on
    // beat 5.
    task test_close_malformed();
      report("malformed closing row followed by its copy");
      for (int form = 0; form < 3; form++) begin
        for (int r = 0; r < NUM_ROWS; r++) begin
          if (r != 128) begin
            send_row(7700 + 2 * form, r, ROW_WELL, int'($urandom % 2));
          end
        end
        case (form)
          0: send_row(7700 + 2 * form, 128, ROW_LAST_KEEP);
          1: send_row(7700 + 2 * form, 128, ROW_KEEP, 0, 1'b0, 0, 0, -1, -1, 0, 0, 3);
          default: send_row(7700 + 2 * form, 128, ROW_SHORT, 0, 1'b0, 0, 6);
        endcase
        send_row(7700 + 2 * form, 128, ROW_WELL, 0);
        last_close_cycle = cycle;
        idle(CLOSE_SPACING);
        release_slots();
      end
    endtask

    // short malformed rows open blocks in consecutive cycles
    task test_consecutive_opens();
      report("blocks opened in consecutive cycles");
      for (int b = 0; b < 4; b++) begin
        send_row(800 + b, b, ROW_SHORT, 0, 1'b0, 0, 1);
      end
      idle(CLOSE_SPACING);
      send_row(803, 9, ROW_WELL, 0);
      send_row(802, 9, ROW_WELL, 1);
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    task test_reset();
      report("reset in mid-row and a beat in the first cycle after reset");
      for (int r = 0; r < 8; r++) begin
        send_row(900, r, ROW_WELL, int'($urandom % 2));
      end
      idle(SETTLE_CYCLES);
      check(exp_reports.size() == 0 && exp_slot_events.size() == 0, "quiet before reset");
      for (int b = 0; b < 4; b++) begin
        drive(1'b1, random_word(), 16'hffff, 1'b0, make_user(900, 20, 20, 1'b0), 1'b0);
      end
      reset_unit(3, 1'b1, 900, 21);
      finish_row(900, 21);
      for (int r = 0; r < 5; r++) begin
        send_row(900, 30 + r, ROW_WELL, int'($urandom % 2));
      end
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    // a cycle with no beat, used to change windows, releases or the mode
    task window(input int slot_index, input bit open, input int number);
      @(negedge port.clk);
      set_window(slot_index, open, number);
      apply(1'b0, random_word(), '0, 1'b0, '0, 1'b0);
    endtask

    task release_entries(input int slot_index);
      @(negedge port.clk);
      release_stage(slot_index);
      apply(1'b0, random_word(), '0, 1'b0, '0, 1'b0);
      idle(2);
    endtask

    task set_mode(input bit write_mode);
      @(negedge port.clk);
      cfg.mode_write = write_mode;
      apply(1'b0, random_word(), '0, 1'b0, '0, 1'b0);
    endtask

    // a late row with room behind it, so that its entry is settled before the next one
    task send_late(input int number, input int row, input row_kind_e kind = ROW_WELL,
                   input int errors = 0, input bit flag = 1'b0);
      send_row(number, row, kind, errors, flag);
      idle(STAGE_GAP);
    endtask

    // compare the tags with the model and read every staged word back
    task check_stage();
      int found;
      int where;
      int guard;
      idle(STAGE_GAP);
      found = 0;
      for (int e = 0; e < STAGE_ROWS; e++) begin
        if (stage.tag_valid[e]) begin
          found++;
          where = m_stage_find(int'(stage.tag_slot[e]), int'(stage.tag_row[e]));
          if (where < 0) begin
            check(1'b0, $sformatf(
                  "entry %0d holds slot %0d row %0d, which the model never staged",
                  e,
                  stage.tag_slot[e],
                  stage.tag_row[e]
                  ));
          end else begin
            for (int k = 0; k < NUM_SLICES; k++) begin
              stage_reads.push_back('{e, k, m_staged[where].words[k],
                                    word_of(m_staged[where].flags, k / 2)});
            end
          end
        end
      end
      check(found == m_staged.size(), $sformatf(
            "%0d rows staged, expected %0d", found, m_staged.size()));
      guard = 0;
      while ((stage_reads.size() > 0 || stage_pending.size() > 0) && guard < 20000) begin
        idle(1);
        guard++;
      end
      check(guard < 20000, "staging reads never finished");
    endtask

    // late rows of a held block: commits, each discard reason, full store, releases
    task test_staging();
      int reads_before;
      int stalls_before;
      report("staging of late rows");
      for (int r = 0; r < 40; r++) begin
        send_spaced(3000, r, ROW_WELL, r % 2);
      end
      send_spaced(3001, 0, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      send_spaced(3002, 0, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      window(0, 1'b1, 3000);

      // one row of each outcome
      send_late(2999, 4);
      send_late(3000, 41);
      send_late(3000, 43, ROW_WELL, 1);
      send_late(3000, 45, ROW_WELL, 0, 1'b1);
      send_late(3000, 47, ROW_KEEP);
      send_late(3000, 49, ROW_SHORT);
      send_late(3000, 41);
      send_late(3000, 51);
      send_late(3000, 1);
      send_late(3000, 52, ROW_LONG);
      check_stage();
      $display("ing: staging, %0d staged of %0d late rows", m_stage_commits, m_late);

      // window closed in mid-row, then reopened
      send_row(3000, 53, ROW_WELL, 0, 1'b0, 0, 0, -1, 5, HOOK_CLOSE, 0);
      idle(STAGE_GAP);
      window(0, 1'b1, 3000);
      send_late(3000, 54);
      check_stage();

      // a window that closes around the staging decision of a row
      for (int d = 1; d <= 6; d++) begin
        send_row(3000, 140 + d, ROW_WELL, 0);
        idle(d - 1);
        window(0, 1'b0, 3000);
        if (d <= DECIDE_EDGES) begin
          int where;
          where = m_stage_find(0, 140 + d);
          check(where >= 0, "model did not stage the row");
          m_staged.delete(where);
          m_stage_commits--;
        end
        idle(STAGE_GAP);
        window(0, 1'b1, 3000);
      end
      check_stage();

      // release in mid-row drops the slot's rows and the row in flight
      send_row(3000, 55, ROW_WELL, 0, 1'b0, 0, 0, -1, 6, HOOK_RELEASE, 0);
      idle(STAGE_GAP);
      check_stage();
      check(m_staged.size() == 0, "release left rows staged");

      // more rows than entries
      for (int r = 60; r < 60 + STAGE_ROWS + 6; r++) begin
        send_late(3000, r);
      end
      check_stage();
      check(m_staged.size() == STAGE_ROWS, "store not full");

      // a second window, rows of two blocks interleaved after a release
      send_spaced(3003, 0, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      window(1, 1'b1, 3001);
      send_late(3001, 5);
      release_entries(0);
      for (int r = 5; r < 20; r++) begin
        send_late(3001, r);
        send_late(3000, 200 + r, ROW_WELL, r % 4 == 0 ? 1 : 0);
      end
      check_stage();
      release_entries(1);
      check_stage();

      // reads of staged words while new rows are written
      reads_before  = count_stage_reads;
      stalls_before = count_stage_stalls;
      for (int pass = 0; pass < 8; pass++) begin
        for (int e = 0; e < STAGE_ROWS; e++) begin
          if (stage.tag_valid[e]) begin
            int where;
            where = m_stage_find(int'(stage.tag_slot[e]), int'(stage.tag_row[e]));
            for (int k = 0; k < NUM_SLICES; k++) begin
              stage_reads.push_back('{e, k, m_staged[where].words[k],
                                    word_of(m_staged[where].flags, k / 2)});
            end
          end
        end
      end
      for (int r = 230; r < 250; r++) begin
        send_row(3000, r, ROW_WELL, 0);
      end
      check_stage();
      $display("ing: staging, %0d words read, %0d reads held off by row writes",
               count_stage_reads - reads_before, count_stage_stalls - stalls_before);
      check(count_stage_stalls > stalls_before, "no read met a row write");

      // flush in the middle of a staged row
      send_row(3000, 251, ROW_WELL, 0, 1'b0, 0, 0, 5);
      last_close_cycle = cycle;
      idle(CLOSE_SPACING);
      check_stage();
      window(0, 1'b0, 3000);
      window(1, 1'b0, 3001);
      release_entries(0);
      check_stage();
      release_slots();
      $display("ing: staging, %0d rows staged in all", m_stage_commits);
    endtask

    // write mode: every beat discarded and counted, nothing opened
    task test_write_mode();
      bit [TUSER_W-1:0] user;
      report("write mode discards read beats");
      idle(4);
      check(stat.rd_idle, "not idle before the mode change");
      set_mode(1'b1);
      for (int r = 0; r < 6; r++) begin
        send_row(4000, r, ROW_WELL, r % 2);
      end
      send_row(4000, 6, ROW_LONG);
      send_row(4001, 0, ROW_SHORT);
      user = make_user(4001, 1, 1, 1'b0);
      for (int b = 0; b < 4; b++) begin
        drive(1'b1, random_word(), 16'hffff, 1'b0, user, 1'b0);
      end
      idle(3);
      check(!stat.rd_idle, "idle with a discarded row in flight");
      for (int b = 4; b < NUM_SLICES; b++) begin
        drive(1'b1, random_word(), b == NUM_SLICES - 1 ? 16'h7fff : 16'hffff, b == NUM_SLICES - 1,
              user, 1'b0);
      end
      idle(4);
      check(stat.rd_idle, "not idle after the discarded rows");
      set_mode(1'b0);
      for (int r = 0; r < 4; r++) begin
        send_row(4002, r, ROW_WELL, 0);
      end
      idle(8);
      check(!stat.rd_idle, "idle with a block open");
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
      $display("ing: write mode, %0d beats discarded", count_discard);
    endtask

    // write-backs of recomputed syndromes beside ingest writes and table reads
    task test_write_back();
      ReadJob job;
      int guard;
      report("syndrome write-back");
      job = new();
      job.slot = 4;
      job.check = '1;
      job.next_row = 0;
      for (int r = 0; r < NUM_ROWS; r++) begin
        job.table_value[r] = int'($urandom % 65536);
        backs.push_back('{4, r, job.table_value[r]});
      end
      for (int r = 0; r < 120; r++) begin
        send_row(4100, r, ROW_WELL, int'($urandom % 2));
      end
      idle(2);
      flush_now();
      guard = 0;
      while (backs.size() > 0 && guard < 20000) begin
        idle(1);
        guard++;
      end
      check(guard < 20000, "write-backs never finished");
      settle();
      read_jobs.push_back(job);
      settle();
      $display("ing: write-back, %0d rows written, %0d cycles held off", count_backs,
               count_back_stalls);
      check(count_back_stalls > 0, "no write-back was held off");
      release_slots();
    endtask

    // flags that change on every beat, with the lane past the row end set
    task test_flags();
      int malformed_before;
      int exact_before;
      report("byte flags changing from beat to beat");
      malformed_before = count_malformed;
      exact_before = seen_exact;
      flag_mode = FLAGS_LANE15;
      for (int r = 0; r < 64; r++) begin
        send_row(5100, r, ROW_WELL, 0);
      end
      for (int r = 64; r < 96; r++) begin
        send_row(5100, r, ROW_WELL, r % 2, 1'b0, 10);
      end
      flag_mode = FLAGS_RANDOM;
      idle(CLOSE_SPACING);
      flush_now();
      settle();
      check_value(count_malformed - malformed_before, 0, "malformed rows with changing flags");
      check_value(seen_exact - exact_before, 80, "exact row reports with changing flags");
      release_slots();
    endtask

    // A duplicate row whose second copy differs from the first in one beat pair, once for each
    // pair. The expected words are formed here from the beats sent.
    task test_dup_pair();
      lane_map_t first[NUM_SLICES];
      lane_map_t second[NUM_SLICES];
      lane_map_t kept[NUM_SLICES];
      padded_flags_t expected[FLAG_WORDS];
      FlagJob job;
      int slot_index;
      int checked_before;
      report("duplicate row whose second copy changes the flags of one beat pair");
      for (int r = 0; r < 8; r++) begin
        send_row(5150, r, ROW_WELL, 0);
      end
      slot_index = m_target.slot;
      for (int pair = 0; pair < FLAG_WORDS; pair++) begin
        for (int b = 0; b < NUM_SLICES; b++) begin
          first[b]  = lane_map_t'($urandom);
          second[b] = first[b];
        end
        second[2*pair] = ~first[2*pair];
        if (2 * pair + 1 < NUM_SLICES) begin
          second[2*pair+1] = first[2*pair+1] ^ lane_map_t'($urandom | 1);
        end
        flag_mode   = FLAGS_GIVEN;
        given_flags = first;
        send_row(5150, 16 + pair, ROW_WELL, 0);
        flag_mode = FLAGS_RANDOM;
        send_row(5150, 32 + pair, ROW_WELL, 0);
        flag_mode   = FLAGS_GIVEN;
        given_flags = second;
        send_row(5150, 16 + pair, ROW_WELL, 0);
        flag_mode = FLAGS_RANDOM;

        // the second copy's pair, the first copy's other words, column 175 clear
        for (int b = 0; b < NUM_SLICES; b++) begin
          kept[b] = (b / 2 == pair) ? second[b] : first[b];
        end
        kept[NUM_SLICES-1][SLICE_COLS-1] = 1'b0;
        expected[pair] = '0;
        for (int b = 0; b < NUM_SLICES; b++) begin
          expected[pair][SLICE_COLS*b+:SLICE_COLS] = kept[b];
        end
      end
      idle(CLOSE_SPACING);
      flush_now();
      settle();

      // read the six rows back against the words formed above
      job = new();
      job.slot = slot_index;
      job.eager = 1'b0;
      job.ready_cycle = cycle;
      for (int pair = 0; pair < FLAG_WORDS; pair++) begin
        job.flags[16+pair] = expected[pair];
        job.known[16+pair] = '1;
        push_row_reads(job, 16 + pair);
        for (int k = 0; k < FLAG_WORDS; k++) begin
          check(word_of(expected[pair], k) == word_of(m_table[slot_index][16+pair], k), $sformatf(
                "row %0d word %0d of the model %h, formed %h",
                16 + pair,
                k,
                word_of(
                    m_table[slot_index][16+pair], k
                ),
                word_of(
                    expected[pair], k
                )
                ));
        end
      end
      checked_before = count_flag_checked;
      flag_jobs.push_back(job);
      wait_flag_port();
      check_value(count_flag_checked - checked_before, FLAG_WORDS * FLAG_WORDS,
                  "flag words checked after duplicate rows");
      release_slots();
    endtask

    function flag_word_t random_word_flags();
      return flag_word_t'($urandom);
    endfunction

    task wait_flag_port();
      int guard;
      guard = 0;
      while ((flag_jobs.size() > 0 || flag_pending.size() > 0 || flag_writes.size() > 0) &&
             guard < 20000) begin
        idle(1);
        guard++;
      end
      check(guard < 20000, "flag port requests never finished");
    endtask

    // writes and reads of the flag port while ingest fills the same table
    task test_flag_port();
      int slot_index;
      int write_stalls;
      int read_stalls;
      report("flag port writes and reads beside ingest writes");
      write_stalls = count_flag_write_stalls;
      read_stalls  = count_flag_stalls;
      send_row(5200, 0, ROW_WELL, 0);
      slot_index = m_target.slot;
      for (int r = 128; r < NUM_ROWS; r++) begin
        for (int k = 0; k < FLAG_WORDS; k++) begin
          flag_writes.push_back('{slot_index, r, k, random_word_flags()});
        end
      end
      for (int r = 0; r < 32; r++) begin
        for (int k = 0; k < FLAG_WORDS; k++) begin
          flag_writes.push_back('{NUM_SLOTS - 1, r, k, random_word_flags()});
        end
      end
      for (int r = 1; r < 64; r++) begin
        send_row(5200, r, ROW_WELL, r % 2);
      end
      wait_flag_port();
      flag_jobs.push_back(table_flag_job(slot_index, 128, NUM_ROWS - 128));
      flag_jobs.push_back(table_flag_job(NUM_SLOTS - 1, 0, 32));
      for (int r = 64; r < 128; r++) begin
        send_row(5200, r, ROW_WELL, r % 2);
      end
      wait_flag_port();
      $display("ing: flag port, %0d writes and %0d reads held off by ingest writes",
               count_flag_write_stalls - write_stalls, count_flag_stalls - read_stalls);
      check(count_flag_write_stalls > write_stalls, "no flag write met an ingest write");
      check(count_flag_stalls > read_stalls, "no flag read met an ingest write");
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    // A block closes right behind its last flag write. Each case first fills the slot with an
    // all-ones block, then reads the new block's flags from row 1 on as soon as its close is
    // reported.
    task close_flags_case(input int number, input int close_kind);
      int close_before;
      int guard;
      flag_mode = FLAGS_ONES;
      for (int r = 0; r < NUM_ROWS; r++) begin
        send_row(number, r, ROW_WELL, 0);
      end
      idle(CLOSE_SPACING);
      release_slots();
      flag_mode = FLAGS_RANDOM;
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (r != 1 && (close_kind == 0 || r < 200)) begin
          send_row(number + 1, r, ROW_WELL, int'($urandom % 2));
        end
      end
      idle(CLOSE_SPACING);
      close_before = count_close;
      eager_first  = 1;
      send_row(number + 1, 1, ROW_WELL, 0);
      if (close_kind == 1) begin
        flush_now();
      end else if (close_kind == 2) begin
        send_row(number + 3, 0, ROW_WELL, 0);
      end
      guard = 0;
      while (count_close == close_before && guard < 1000) begin
        idle(1);
        guard++;
      end
      check(guard < 1000, "block never closed");
      eager_first = -1;
      wait_flag_port();
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
    endtask

    task test_close_flags();
      report("flags read right after a close on the last beat");
      close_flags_case(6000, 0);
      report("flags read right after a close by flush");
      close_flags_case(6010, 1);
      report("flags read right after a close by a row of block N+2");
      close_flags_case(6020, 2);
      $display("ing: close, first flag read %0d cycles after the close, %0d reads waited on busy",
               eager_delay_max, count_flag_busy_waits);
    endtask

    // expect these accumulation event counts since the marks
    int mark_beat;
    int mark_accept;
    int mark_reject;
    int mark_dup;
    int mark_open;
    int mark_close;

    function void acc_mark();
      mark_beat   = count_acc_beat;
      mark_accept = count_acc_accept;
      mark_reject = count_acc_reject;
      mark_dup    = count_acc_dup;
      mark_open   = count_acc_open;
      mark_close  = count_acc_close;
    endfunction

    function void acc_expect(input string what, input int beats, input int accepts,
                             input int rejects, input int dups, input int opens, input int closes);
      check_value(count_acc_beat - mark_beat, beats, {what, ": beats"});
      check_value(count_acc_accept - mark_accept, accepts, {what, ": accepted ends"});
      check_value(count_acc_reject - mark_reject, rejects, {what, ": refused ends"});
      check_value(count_acc_dup - mark_dup, dups, {what, ": duplicate ends"});
      check_value(count_acc_open - mark_open, opens, {what, ": opens"});
      check_value(count_acc_close - mark_close, closes, {what, ": closes"});
      acc_mark();
    endfunction

    // accumulation events of each row rule, counted here and checked event by event
    task test_accum();
      bit [TUSER_W-1:0] user;
      report("accumulation events by row rule");
      idle(SETTLE_CYCLES);
      acc_mark();

      // open and well-formed rows
      for (int r = 0; r < 4; r++) begin
        send_row(7000, r, ROW_WELL, int'($urandom % 2));
      end
      idle(SETTLE_CYCLES);
      acc_expect("well-formed rows", 4 * NUM_SLICES, 4, 0, 0, 1, 0);

      // malformed rows send their first eleven beats at most
      send_row(7000, 10, ROW_SHORT, 0, 1'b0, 0, 3);
      send_row(7000, 11, ROW_LONG);
      send_row(7000, 12, ROW_KEEP);
      send_row(7000, 13, ROW_TRACK);
      send_row(7000, 14, ROW_USER);
      idle(SETTLE_CYCLES);
      acc_expect("malformed rows", 3 + 4 * NUM_SLICES, 0, 5, 0, 0, 0);

      // duplicates: well-formed twice, malformed then well-formed, well-formed then malformed
      send_row(7000, 20, ROW_WELL, 0);
      send_row(7000, 20, ROW_WELL, 1);
      send_row(7000, 21, ROW_SHORT, 0, 1'b0, 0, 2);
      send_row(7000, 21, ROW_WELL, 0);
      send_row(7000, 22, ROW_WELL, 0);
      send_row(7000, 22, ROW_SHORT, 0, 1'b0, 0, 5);
      idle(SETTLE_CYCLES);
      acc_expect("duplicate rows", 4 * NUM_SLICES + 7, 2, 4, 3, 0, 0);

      // a late row and a write-mode-free row of a block before the newest send nothing
      send_row(6999, 0, ROW_WELL, 0);
      idle(SETTLE_CYCLES);
      acc_expect("late row", 0, 0, 0, 0, 0, 0);

      // flush in mid-row cuts the row and closes the block behind its end
      send_row(7000, 30, ROW_WELL, 0, 1'b0, 0, 0, 4);
      idle(CLOSE_SPACING);
      acc_expect("flush in mid-row", 4, 0, 1, 0, 0, 1);
      release_slots();
      acc_mark();

      // the block two numbers later closes the open one
      for (int r = 0; r < 3; r++) begin
        send_row(7100, r, ROW_WELL, 0);
      end
      idle(CLOSE_SPACING);
      send_row(7102, 0, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      acc_expect("block two numbers later", 4 * NUM_SLICES, 4, 0, 0, 2, 1);

      // a reposition closes every open block
      send_row(7102 + 20000, 0, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      acc_expect("reposition", NUM_SLICES, 1, 0, 0, 1, 1);
      flush_now();
      release_slots();
      acc_mark();

      // the 256th row closes its block right behind its own end
      for (int r = 0; r < NUM_ROWS; r++) begin
        send_row(7200, NUM_ROWS - 1 - r, ROW_WELL, int'($urandom % 2));
      end
      idle(CLOSE_SPACING);
      acc_expect("256th row", NUM_ROWS * NUM_SLICES, NUM_ROWS, 0, 0, 1, 1);
      release_slots();
      acc_mark();

      // A malformed 256th row closes its block with no row report ahead of the close walk,
      // which leaves the close event its smallest lead over the close record.
      for (int r = 0; r < NUM_ROWS - 1; r++) begin
        send_row(7250, r, ROW_WELL, 0);
      end
      send_row(7250, NUM_ROWS - 1, ROW_SHORT, 0, 1'b0, 0, 3);
      idle(CLOSE_SPACING);
      acc_expect("malformed 256th row", (NUM_ROWS - 1) * NUM_SLICES + 3, NUM_ROWS - 1, 1, 0, 1, 1);
      release_slots();
      acc_mark();

      // ACCUM.ENABLE is taken at the open
      cfg.accum_enable = 1'b0;
      send_row(7300, 0, ROW_WELL, 0);
      cfg.accum_enable = 1'b1;
      send_row(7300, 1, ROW_WELL, 0);
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
      acc_expect("open with ACCUM.ENABLE low", 2 * NUM_SLICES, 2, 0, 0, 1, 1);

      // write mode sends nothing
      idle(4);
      set_mode(1'b1);
      for (int r = 0; r < 3; r++) begin
        send_row(7400, r, ROW_WELL, 0);
      end
      user = make_user(7400, 3, 3, 1'b0);
      drive(1'b1, random_word(), 16'hffff, 1'b1, user, 1'b0);
      idle(4);
      set_mode(1'b0);
      idle(SETTLE_CYCLES);
      acc_expect("write mode", 0, 0, 0, 0, 0, 0);

      // reset in mid-row drops the row's end with everything else
      for (int r = 0; r < 2; r++) begin
        send_row(7500, r, ROW_WELL, 0);
      end
      for (int b = 0; b < 5; b++) begin
        drive(1'b1, random_word(), 16'hffff, 1'b0, make_user(7500, 2, 2, 1'b0), 1'b0);
      end
      reset_unit(3, 1'b0, 0, 0);
      idle(SETTLE_CYCLES);
      check(
          count_acc_beat - mark_beat <= 2 * NUM_SLICES + 5 &&
                count_acc_beat - mark_beat >= 2 * NUM_SLICES + 3,
          $sformatf("reset in mid-row: %0d beats", count_acc_beat - mark_beat));
      acc_mark();
      for (int r = 0; r < 3; r++) begin
        send_row(7500, r, ROW_WELL, 0);
      end
      idle(CLOSE_SPACING);
      flush_now();
      release_slots();
      acc_expect("rows after reset", 3 * NUM_SLICES, 3, 0, 0, 1, 1);
    endtask

    // random stream of skewed blocks with every kind of fault
    task test_random(input int blocks);
      int number;
      int carry_block[$];
      int carry_row  [$];
      $display("ing: random stream of %0d blocks", blocks);
      number = int'($urandom % 65536);
      for (int b = 0; b < blocks; b++) begin
        int rows[$];
        int skew;
        int head_block[$];
        int head_row[$];
        int gap;
        gap = int'($urandom % 4) == 0 ? 25 : 2;
        for (int r = 0; r < NUM_ROWS; r++) begin
          if ($urandom % 50 != 0) begin
            rows.push_back(r);
          end
        end
        for (int i = 0; i + 1 < rows.size(); i++) begin
          if ($urandom % 8 == 0) begin
            int held;
            held = rows[i];
            rows[i] = rows[i+1];
            rows[i+1] = held;
          end
        end
        skew = int'($urandom % 24);
        while (carry_block.size() > 0 || head_block.size() < skew) begin
          if (head_block.size() < skew && (carry_block.size() == 0 || $urandom % 2 == 0)) begin
            head_block.push_back(number);
            head_row.push_back(rows.pop_front());
            send_spaced(number, head_row[$], ($urandom % 20 == 0) ? random_kind() : ROW_WELL,
                        int'($urandom % 3 == 0) ? 0 : 1, $urandom % 40 == 0, gap);
          end else begin
            send_spaced(carry_block.pop_front(), carry_row.pop_front(), ROW_WELL,
                        int'($urandom % 2), 1'b0, gap);
          end
        end
        while (rows.size() > skew) begin
          int r;
          r = rows.pop_front();
          send_spaced(number, r, ($urandom % 20 == 0) ? random_kind() : ROW_WELL,
                      ($urandom % 3 == 0) ? 0 : 1, $urandom % 40 == 0, gap);
          if ($urandom % 30 == 0) begin
            send_spaced(number, int'($urandom % NUM_ROWS),
                        ($urandom % 2 == 0) ? random_kind() : ROW_WELL, int'($urandom % 2));
          end
          if ($urandom % 200 == 0) begin
            send_spaced((number + 65534) % 65536, int'($urandom % NUM_ROWS), ROW_WELL, 0);
          end
        end
        while (rows.size() > 0) begin
          carry_block.push_back(number);
          carry_row.push_back(rows.pop_front());
        end
        if ($urandom % 6 == 0) begin
          while (cycle < last_close_cycle + CLOSE_SPACING) begin
            idle(1);
          end
          flush_now();
          carry_block.delete();
          carry_row.delete();
        end
        number = (number + (($urandom % 5 == 0) ? 2 : 1)) % 65536;
        if ($urandom % 3 == 0) begin
          release_slots();
        end
        $display("ing: random block %0d done at cycle %0d", b, cycle);
      end
      while (cycle < last_close_cycle + CLOSE_SPACING) begin
        idle(1);
      end
      flush_now();
      release_slots();
    endtask

    // a storm of one-beat rows, each of a new block, outruns the close walks
    task test_storm();
      report("storm of one-beat rows");
      strict = 1'b0;
      for (int b = 0; b < 120; b++) begin
        send_row(1000 + b, b % NUM_ROWS, ROW_SHORT, 0, 1'b0, 0, 1);
      end
      idle(SETTLE_CYCLES);
      send_row(1120, 0, ROW_SHORT, 0, 1'b0, 0, 1);
      flush_now();
      idle(SETTLE_CYCLES);
      for (int b = 0; b < 200; b++) begin
        if (b % 3 == 2) begin
          send_row(1200 + b, b % NUM_ROWS, ROW_WELL, int'($urandom % 2));
        end else begin
          send_row(1200 + b, b % NUM_ROWS, ROW_SHORT, 0, 1'b0, 0, 1 + int'($urandom % 3));
        end
      end
      flush_now();
      idle(4 * SETTLE_CYCLES);
      settle();
      for (int i = 0; i < NUM_SLOTS; i++) begin
        check(slot_state[i] != SLOT_OPEN, $sformatf("slot %0d left open after the storm", i));
      end
      reset_unit(2, 1'b0, 0, 0);
      strict = 1'b1;
      idle(4);
    endtask

    task run();
      port.tvalid = 1'b0;
      port.tdata = '0;
      port.tkeep = '0;
      port.tlast = 1'b0;
      port.tuser = '0;
      cfg.mode_write = 1'b0;
      cfg.cap = hcount_t'(CAP_DEFAULT);
      cfg.deadline = DEADLINE_W'(DEADLINE_DEFAULT);
      cfg.vote_thr = 9'(VOTE_DEFAULT);
      cfg.dtd_window = DTD_W'(DTD_WINDOW_DEFAULT);
      cfg.dtd_dead_thr = DTD_W'(DTD_DEAD_DEFAULT);
      cfg.dtd_live_thr = DTD_W'(DTD_LIVE_DEFAULT);
      cfg.flush = 1'b0;
      cfg.accum_enable = 1'b1;
      cfg.dtd_restart = 1'b0;
      rst_rd.req_slot = '0;
      rst_rd.req_row = '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        set_window(i, 1'b0, 0);
      end
      slot.release_valid = 1'b0;
      slot.release_slot = '0;
      stage.rd_valid = 1'b0;
      stage.rd_index = '0;
      stage.rd_slice = '0;
      rst_wr.req_valid = 1'b0;
      rst_wr.req_slot = '0;
      rst_wr.req_row = '0;
      rst_wr.req_s1 = '0;
      rst_wr.req_s2 = '0;
      rflag.rd_valid = 1'b0;
      rflag.rd_slot = '0;
      rflag.rd_row = '0;
      rflag.rd_word = '0;
      rflag.wr_valid = 1'b0;
      rflag.wr_slot = '0;
      rflag.wr_row = '0;
      rflag.wr_word = '0;
      rflag.wr_flags = '0;
      reset_unit(4, 1'b0, 0, 0);
      idle(2);

      test_basic();
      test_flags();
      test_dup_pair();
      test_malformed();
      test_dr4();
      test_half_range();
      test_boundaries();
      test_exhaustion();
      test_flush();
      test_cut_dup();
      test_close_malformed();
      test_consecutive_opens();
      test_staging();
      test_flag_port();
      test_write_mode();
      test_write_back();
      test_close_flags();
      test_reset();
      test_accum();
      test_random(14);
      test_storm();
      test_basic();

      $display("ing: %0d allocs, %0d drops, %0d closes, %0d closing notices, %0d buffer writes",
               count_alloc, count_drop, count_close, count_closing, count_writes);
      $display("ing: %0d row reports, %0d miss vectors, %0d closes with erase_off", seen_rows,
               seen_misses, seen_erase_off);
      $display("ing: %0d late, %0d duplicate, %0d malformed rows", count_late, count_dup,
               count_malformed);
      $display("ing: %0d table reads, %0d of them held off by a table write", count_table_reads,
               count_table_stalls);
      $display("ing: report queue peaked at %0d items", queue_peak);
      $display(
          "ing: accumulation events, %0d opens, %0d beats, %0d accepted, %0d refused and %0d duplicate ends, %0d closes",
          count_acc_open, count_acc_beat, count_acc_accept, count_acc_reject, count_acc_dup,
          count_acc_close);
      check_value(count_acc_open, count_alloc, "accumulation opens against allocs");
      $display("ing: %0d rows staged, %0d staged words read, %0d beats discarded in write mode",
               count_staged, count_stage_reads, count_discard);
      $display("ing: %0d flag reads, %0d checked, %0d held off; %0d flag writes, %0d held off",
               count_flag_reads, count_flag_checked, count_flag_stalls, count_flag_writes,
               count_flag_write_stalls);
    endtask

  endclass

  // clock and the unit
  logic clk = 1'b0;

  sam_ing_tb_port_if port (clk);
  sam_bufport_if buf_port ();
  sam_rstrd_if rst_rd ();
  sam_slot_if slot ();
  sam_dtd_if dtd ();
  sam_cfg_if cfg ();
  sam_stat_if stat ();
  sam_stage_if stage ();
  sam_rstwr_if rst_wr ();
  sam_rflag_if rflag ();
  sam_accin_if acc ();

  sam_ing dut (
      .clk(clk),
      .rst_n(port.rst_n),
      .rd_tvalid(port.tvalid),
      .rd_tready(port.tready),
      .rd_tdata(port.tdata),
      .rd_tkeep(port.tkeep),
      .rd_tlast(port.tlast),
      .rd_tuser(port.tuser),
      .buf_port(buf_port.client),
      .rst_rd(rst_rd.server),
      .rst_wr(rst_wr.server),
      .stage(stage.server),
      .rflag(rflag.server),
      .slot(slot.ingest),
      .dtd(dtd.ingest),
      .cfg(cfg.sink),
      .stat(stat.ingest),
      .acc_out(acc.ingest)
  );

  assign buf_port.req_ready = 1'b1;
  assign buf_port.rsp_valid = 1'b0;
  assign buf_port.rsp_rdata = '0;

  always #5 clk = ~clk;

  IngEnv env;

  // every monitor samples at the rising edge
  always @(posedge clk) begin
    if (env != null) begin
      env.sample();
      if (port.rst_n && int'(dut.u_walk.queue_count) > env.queue_peak) begin
        env.queue_peak = int'(dut.u_walk.queue_count);
      end
    end
  end

  initial begin
    unit_start("ing");
    void'($urandom(seed));
    port.rst_n = 1'b0;
    env = new(port, buf_port, rst_rd, slot, dtd, cfg, stat);
    env.stage = stage;
    env.rst_wr = rst_wr;
    env.rflag = rflag;
    env.acc = acc;
    env.run();
    unit_finish();
  end

endmodule
