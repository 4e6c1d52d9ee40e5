// Block world and pass-control reference for the sequencer testbench

package seq_tb_pkg;
  import sam_pkg::*;
  import sam_unit_pkg::*;

  localparam int ROWS = 256;
  localparam int COLS = 175;
  localparam int CSYN = 32;
  localparam int MAX_ERASED = 32;

  typedef bit [7:0] u8;
  typedef bit [ROWS-1:0] rmap_t;
  typedef bit [COLS-1:0] cmap_t;

  // row modes, numbered as in the design package
  localparam int MODE_SOLVE = 0;
  localparam int MODE_VOTE = 1;
  localparam int MODE_FORCE = 2;
  localparam int MODE_STALL = 3;

  typedef enum int {
    K_COL,
    K_ROW,
    K_VOTE,
    K_FORCE,
    K_STALL
  } kind_e;

  // columns in slice-interleaved visit order
  function automatic void visit_order(ref int order[$]);
    order.delete();
    for (int lane = 0; lane < 16; lane++) begin
      for (int slice = 0; slice < 11; slice++) begin
        if (slice * 16 + lane < COLS) order.push_back(slice * 16 + lane);
      end
    end
  endfunction

  // Generator of the byte-flag stimulus, apart from $urandom so that the block patterns and
  // knobs of the other tests keep their random stream
  class flag_rng;
    static bit [63:0] state = 64'h9e37_79b9_7f4a_7c15;

    static function void seed(int value);
      state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(unsigned'(value));
    endfunction

    // xorshift64*
    static function bit [31:0] next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_f491_4f6c_dd1d;
      return product[63:32];
    endfunction

    static function int range(int high, int low = 0);
      return low + int'(next() % (high - low + 1));
    endfunction

    static function bit chance(int percent);
      return range(99) < percent;
    endfunction

    // flagged-byte counts, the extremes among them
    static function int flagged();
      case (range(9))
        0: return 0;
        1: return 65535;
        default: return range(65535);
      endcase
    endfunction

    static function cmap_t columns(int percent);
      cmap_t map = '0;
      for (int c = 0; c < COLS; c++) map[c] = chance(percent);
      return map;
    endfunction
  endclass

  // Error pattern of one block (received minus sent) with its syndromes kept up to date.
  // Storage is dynamic so that copies run as loops in the simulator.
  class world;
    u8 err[];
    u8 rsyn1[];
    u8 rsyn2[];
    u8 csyn[];
    rmap_t erase;
    int eps;
    bit four_track;
    bit mis_armed[];
    u8 mis_word[];
    int col_decodes;
    rmap_t nz_rows;
    bit nz_rows_valid;

    function new();
      err = new[ROWS * COLS];
      rsyn1 = new[ROWS];
      rsyn2 = new[ROWS];
      csyn = new[COLS * CSYN];
      mis_armed = new[COLS];
      mis_word = new[COLS * ROWS];
      foreach (err[i]) err[i] = 0;
      foreach (rsyn1[i]) rsyn1[i] = 0;
      foreach (rsyn2[i]) rsyn2[i] = 0;
      foreach (csyn[i]) csyn[i] = 0;
      foreach (mis_armed[i]) mis_armed[i] = 0;
      foreach (mis_word[i]) mis_word[i] = 0;
      erase = '0;
      eps = 0;
      four_track = 0;
      col_decodes = 0;
      nz_rows_valid = 0;
    endfunction

    function world copy();
      world other = new();
      other.err = err;
      other.rsyn1 = rsyn1;
      other.rsyn2 = rsyn2;
      other.csyn = csyn;
      other.erase = erase;
      other.eps = eps;
      other.four_track = four_track;
      other.mis_armed = mis_armed;
      other.mis_word = mis_word;
      return other;
    endfunction

    function u8 byte_at(int row, int col);
      return err[row*COLS+col];
    endfunction

    function bit same_bytes(world other);
      foreach (err[i]) if (err[i] != other.err[i]) return 0;
      return 1;
    endfunction

    function void arm(int col, ref u8 word[ROWS]);
      mis_armed[col] = 1;
      for (int r = 0; r < ROWS; r++) mis_word[col*ROWS+r] = word[r];
    endfunction

    function void set_erasures(rmap_t map);
      erase = map;
      eps = $countones(map);
      four_track = (eps == MAX_ERASED);
    endfunction

    // XOR a value into one byte and update both syndrome sets
    function void apply(int row, int col, u8 value);
      u8 xc;
      u8 xr;
      u8 term;
      if (value == 0) return;
      nz_rows_valid = 0;
      err[row*COLS+col] ^= value;
      xc = column_locator(col);
      rsyn1[row] ^= field_multiply(value, xc);
      rsyn2[row] ^= field_multiply(value, field_multiply(xc, xc));
      csyn[col*CSYN] ^= value;
      xr   = row_locator(row);
      term = value;
      for (int j = 1; j < CSYN; j++) begin
        term = field_multiply(term, xr);
        csyn[col*CSYN+j] ^= term;
      end
    endfunction

    function bit row_nz(int row);
      return (rsyn1[row] != 0) || (rsyn2[row] != 0);
    endfunction

    function bit col_nz(int col);
      for (int j = 0; j < CSYN; j++) if (csyn[col*CSYN+j] != 0) return 1;
      return 0;
    endfunction

    // The row unit model reads the map every cycle, so keep it until a byte changes.
    function rmap_t row_nz_map();
      if (!nz_rows_valid) begin
        for (int r = 0; r < ROWS; r++) nz_rows[r] = row_nz(r);
        nz_rows_valid = 1;
      end
      return nz_rows;
    endfunction

    function cmap_t col_nz_map();
      cmap_t map;
      for (int c = 0; c < COLS; c++) map[c] = col_nz(c);
      return map;
    endfunction

    // Column decode oracle: within 2v + eps <= 32 the pattern is found exactly; beyond it the
    // decode fails unless a miscorrection to a codeword is armed for the column.
    function bit col_decode(int col, ref int rows[$], ref u8 values[$]);
      int live;
      rows.delete();
      values.delete();
      col_decodes++;
      live = 0;
      for (int r = 0; r < ROWS; r++) begin
        if (err[r*COLS+col] != 0 && !erase[r]) live++;
      end
      if (2 * live + eps <= MAX_ERASED) begin
        for (int r = 0; r < ROWS; r++) begin
          if (err[r*COLS+col] != 0) begin
            rows.push_back(r);
            values.push_back(err[r*COLS+col]);
          end
        end
        return 1;
      end
      if (mis_armed[col]) begin
        mis_armed[col] = 0;
        for (int r = 0; r < ROWS; r++) begin
          if ((err[r*COLS+col] ^ mis_word[col*ROWS+r]) != 0) begin
            rows.push_back(r);
            values.push_back(err[r*COLS+col] ^ mis_word[col*ROWS+r]);
          end
        end
        return 1;
      end
      return 0;
    endfunction

    // Row rules of the row unit, per mode
    function void row_rule(int row, int mode, cmap_t anchor, cmap_t judged, int stall_num,
                           int stall_col0, int stall_col1, output bit failing, output bit located,
                           output int col, output bit applied, ref int corr_cols[$],
                           ref u8 corr_values[$]);
      u8  s1;
      u8  s2;
      u8  value;
      bit excluded;
      int k;
      corr_cols.delete();
      corr_values.delete();
      s1 = rsyn1[row];
      s2 = rsyn2[row];
      failing = (s1 != 0) || (s2 != 0);
      excluded = four_track && erase[row];
      located = 0;
      col = 0;
      applied = 0;
      value = 0;
      if (!excluded && s1 != 0 && s2 != 0) begin
        k = (field_logarithm(s2) - field_logarithm(s1) + 255) % 255;
        if (k <= 174) begin
          located = 1;
          col = 174 - k;
          value = field_divide(field_multiply(s1, s1), s2);
        end
      end
      case (mode)
        MODE_SOLVE: begin
          if (located && !anchor[col] && bit_weight(value) <= 2) begin
            corr_cols.push_back(col);
            corr_values.push_back(value);
          end
        end
        MODE_FORCE: begin
          if (located && judged[col]) begin
            corr_cols.push_back(col);
            corr_values.push_back(value);
          end
        end
        MODE_STALL: begin
          located = 0;
          col = 0;
          if (!excluded && failing) begin
            u8 x1;
            u8 x2;
            u8 e1;
            u8 e2;
            x1 = column_locator(stall_col0);
            if (stall_num == 2) begin
              x2 = column_locator(stall_col1);
              e1 = field_divide(s2 ^ field_multiply(s1, x2), field_multiply(x1, x1 ^ x2));
              e2 = field_divide(s2 ^ field_multiply(s1, x1), field_multiply(x2, x1 ^ x2));
              if (e1 != 0) begin
                corr_cols.push_back(stall_col0);
                corr_values.push_back(e1);
              end
              if (e2 != 0) begin
                corr_cols.push_back(stall_col1);
                corr_values.push_back(e2);
              end
            end else begin
              e1 = field_divide(s1, x1);
              if (s2 == field_multiply(e1, field_multiply(x1, x1)) && e1 != 0) begin
                corr_cols.push_back(stall_col0);
                corr_values.push_back(e1);
              end
            end
          end
        end
        default: ;
      endcase
      applied = (corr_cols.size() != 0);
    endfunction
  endclass

  class pass_rec;
    kind_e kind;
    int h_at;
    int jobs[$];
  endclass

  // Pass control written from the algorithm description, run sequentially on a copy
  class refmodel;
    world w;
    pass_rec trace[$];
    int h;
    int pp;
    bit cap_hit;
    bit early;
    cmap_t anchor;
    cmap_t ever_judged;
    rmap_t row_fail;
    cmap_t col_fail;
    bit clean;

    function void run(world start, int cap, int vote_thr, int early_from);
      rmap_t row_list;
      cmap_t col_list;
      bit first_col;
      bit first_row;
      bit next_col;
      bit changed;
      int order[$];
      int rows[$];
      u8 values[$];
      int ccols[$];
      u8 cvalues[$];
      bit failing;
      bit located;
      int col;
      bit applied;
      int votes[COLS];
      cmap_t judged;
      pass_rec rec;
      w = start.copy();
      trace.delete();
      h = 0;
      pp = 0;
      cap_hit = 0;
      early = 0;
      anchor = '0;
      ever_judged = '0;
      row_list = '0;
      col_list = '0;
      first_col = 1;
      first_row = 1;
      next_col = 1;
      judged = '0;
      visit_order(order);
      forever begin
        rec = new();
        changed = 0;
        if (next_col) begin
          cmap_t work;
          work = first_col ? '1 : col_list;
          col_list = '0;
          first_col = 0;
          rec.kind = K_COL;
          foreach (order[i]) begin
            if (work[order[i]]) begin
              if (!w.col_nz(order[i])) begin
                if (!w.four_track) anchor[order[i]] = 1;
              end else begin
                rec.jobs.push_back(order[i]);
              end
            end
          end
          foreach (rec.jobs[i]) begin
            if (w.col_decode(rec.jobs[i], rows, values)) begin
              foreach (rows[k]) begin
                w.apply(rows[k], rec.jobs[i], values[k]);
                row_list[rows[k]] = 1;
                changed = 1;
              end
              if (!w.four_track) anchor[rec.jobs[i]] = 1;
            end
          end
          next_col = 0;
        end else begin
          rmap_t work;
          work = first_row ? '1 : row_list;
          row_list = '0;
          first_row = 0;
          rec.kind = K_ROW;
          for (int r = 0; r < ROWS; r++) begin
            if (work[r] && w.row_nz(r) && !(w.four_track && w.erase[r])) rec.jobs.push_back(r);
          end
          foreach (rec.jobs[i]) begin
            w.row_rule(rec.jobs[i], MODE_SOLVE, anchor, judged, 0, 0, 0, failing, located, col,
                       applied, ccols, cvalues);
            foreach (ccols[k]) begin
              w.apply(rec.jobs[i], ccols[k], cvalues[k]);
              col_list[ccols[k]] = 1;
              changed = 1;
            end
          end
          next_col = 1;
        end
        h++;
        rec.h_at = h;
        trace.push_back(rec);

        // decision in the order early end, cap, convergence
        if (early_from != 0 && h >= early_from) begin
          early = 1;
          break;
        end
        if (h >= cap) begin
          cap_hit = 1;
          break;
        end
        if (h >= 2 && !changed) begin
          bit pp_changed;
          rmap_t failing_rows;
          cmap_t nz_cols;
          int nz_count;
          int stall_cols[$];
          pp_changed   = 0;
          failing_rows = '0;
          for (int r = 0; r < ROWS; r++) begin
            failing_rows[r] = w.row_nz(r) && !(w.four_track && w.erase[r]);
          end

          // vote step
          rec = new();
          rec.kind = K_VOTE;
          rec.h_at = h;
          foreach (votes[c]) votes[c] = 0;
          for (int r = 0; r < ROWS; r++) begin
            if (failing_rows[r]) begin
              rec.jobs.push_back(r);
              w.row_rule(r, MODE_VOTE, anchor, judged, 0, 0, 0, failing, located, col, applied,
                         ccols, cvalues);
              if (located) votes[col]++;
            end
          end
          trace.push_back(rec);
          judged = '0;
          for (int c = 0; c < COLS; c++) judged[c] = (votes[c] >= vote_thr);

          if (judged != '0) begin
            anchor &= ~judged;
            ever_judged |= judged;
            rec = new();
            rec.kind = K_FORCE;
            rec.h_at = h;
            for (int r = 0; r < ROWS; r++) begin
              if (failing_rows[r]) begin
                rec.jobs.push_back(r);
                w.row_rule(r, MODE_FORCE, anchor, judged, 0, 0, 0, failing, located, col, applied,
                           ccols, cvalues);
                foreach (ccols[k]) begin
                  w.apply(r, ccols[k], cvalues[k]);
                  col_list[ccols[k]] = 1;
                  pp_changed = 1;
                end
              end
            end
            trace.push_back(rec);
          end else begin
            nz_cols  = w.col_nz_map();
            nz_count = $countones(nz_cols);
            stall_cols.delete();
            for (int c = 0; c < COLS; c++) if (nz_cols[c]) stall_cols.push_back(c);
            if (nz_count == 1 || nz_count == 2) begin
              rec = new();
              rec.kind = K_STALL;
              rec.h_at = h;
              for (int r = 0; r < ROWS; r++) begin
                if (failing_rows[r]) begin
                  rec.jobs.push_back(r);
                  w.row_rule(r, MODE_STALL, anchor, judged, nz_count, stall_cols[0],
                             stall_cols[nz_count-1], failing, located, col, applied, ccols,
                             cvalues);
                  foreach (ccols[k]) begin
                    w.apply(r, ccols[k], cvalues[k]);
                    col_list[ccols[k]] = 1;
                    pp_changed = 1;
                  end
                end
              end
              trace.push_back(rec);
            end
          end
          if (!pp_changed) break;
          pp++;
          next_col = 1;
        end
      end
      row_fail = w.row_nz_map();
      col_fail = w.col_nz_map();
      clean = (row_fail == '0) && (col_fail == '0);
    endfunction

    function bit has_kind(kind_e kind);
      foreach (trace[i]) if (trace[i].kind == kind) return 1;
      return 0;
    endfunction

    // a post-processing step right after a column pass that converged
    function bit pp_after_col();
      for (int i = 1; i < trace.size(); i++) begin
        if (trace[i].kind == K_VOTE && trace[i-1].kind == K_COL) return 1;
      end
      return 0;
    endfunction
  endclass

  // Weight-33 column codeword: coefficients of the product of (x - alpha^j), j = 0..31,
  // placed on rows 222 - shift .. 254 - shift.
  function automatic void codeword33(int shift, ref u8 word[ROWS]);
    u8 poly[33];
    poly[0] = 1;
    for (int i = 1; i < 33; i++) poly[i] = 0;
    for (int j = 0; j < 32; j++) begin
      u8 root;
      root = field_power(j);
      for (int i = j + 1; i > 0; i--) poly[i] = poly[i-1] ^ field_multiply(poly[i], root);
      poly[0] = field_multiply(poly[0], root);
    end
    for (int r = 0; r < ROWS; r++) word[r] = 0;
    for (int i = 0; i < 33; i++) word[254-i-shift] = poly[i];
  endfunction

  class tblock;
    int number;
    int open_seq;
    int slot;
    int bank;
    bit dropped;
    world w;
    world w0;
    rmap_t arrived;
    rmap_t exact;
    bit [31:0] mask;
    bit erase_off;
    rmap_t emap;
    int eps;
    int missing_count;
    bit undecoded;
    int cap;
    int vote_thr;
    refmodel m;
    int early_from;
    bit early_preempt;
    bit early_deadline;
    int exp_kind[$];
    int exp_val[$];
    int exp_mode[$];
    int exp_pass[$];
    int pass_first[$];
    int jobs_seen;
    int results_seen;
    int last_pass;
    int dec_ctx;
    longint take_cycle;
    longint pass_end_cycle;
    longint load_cycle;
    bit closed;
    bit pass_done;
    bit loaded;
    bit received;
    longint close_cycle;
    longint row2_end_cycle;
    longint first_col_cycle;
    longint last_col_cycle;
    longint buf_done_cycle;
    // staging and holds
    bit eligible;
    bit flushed;
    bit released;
    bit ended;
    longint fin_cycle;
    bit redecoded;
    int replaced_count;
    rmap_t staged;
    bit must_hold;
    bit window_closed;
    // byte flags: the count the syndrome pass reports, the columns whose verdicts may be
    // dropped, and what the column decoder sent
    int flagged;
    cmap_t flag_cols;
    bit flags_preset;
    cmap_t dropped_seen;
    int drop_verdicts[COLS];
    int exp_limit;
    bit exp_flags_en;
    bit ctx_seen;
    // retained reads and combines
    bit exp_retained;
    bit combined;
    int taken_count;
    // first pass taken as a hand-over of accumulated syndromes
    bit accumulated;
    longint pass_start_cycle;
    longint load_end_cycle;

    function new(int number);
      this.number = number;
      slot = -1;
      bank = -1;
      dropped = 0;
      m = new();
      early_from = 0;
      early_preempt = 0;
      early_deadline = 0;
      jobs_seen = 0;
      results_seen = 0;
      last_pass = -1;
      dec_ctx = -1;
      take_cycle = -1;
      pass_end_cycle = -1;
      load_cycle = -1;
      closed = 0;
      pass_done = 0;
      loaded = 0;
      received = 0;
      row2_end_cycle = -1;
      first_col_cycle = -1;
      last_col_cycle = -1;
      buf_done_cycle = 0;
      eligible = 0;
      flushed = 0;
      released = 0;
      ended = 0;
      fin_cycle = -1;
      redecoded = 0;
      replaced_count = 0;
      staged = '0;
      must_hold = 0;
      window_closed = 0;
      flagged = 0;
      flag_cols = '0;
      flags_preset = 0;
      clear_drops();
      exp_limit = -1;
      exp_flags_en = 0;
      ctx_seen = 0;
      exp_retained = 0;
      combined = 0;
      taken_count = 0;
      accumulated = 0;
      pass_start_cycle = -1;
      load_end_cycle = -1;
    endfunction

    function void clear_drops();
      dropped_seen = '0;
      foreach (drop_verdicts[c]) drop_verdicts[c] = 0;
    endfunction

    // distinct dropped columns, none when flags are off or the block is not decoded
    function int drop_count();
      if (undecoded || !exp_flags_en) return 0;
      return $countones(dropped_seen);
    endfunction

    // the first decode ends failed and not early, so the block may be held
    function bit holdable();
      return !redecoded && !(m.early && !undecoded) && (undecoded || !m.clean);
    endfunction

    // Put good copies of the replaced rows in place, zero the missing rows that are left, and
    // set up a fresh decode of that content.
    function void redecode(rmap_t replaced);
      world nw;
      rmap_t missing;
      rmap_t emap;
      u8 want;
      nw = w.copy();
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          if (replaced[r]) begin
            if (nw.err[r*COLS+c] != 0) nw.apply(r, c, nw.err[r*COLS+c]);
          end else if (!arrived[r]) begin
            want = w0.err[r*COLS+c];
            if (nw.err[r*COLS+c] != want) nw.apply(r, c, nw.err[r*COLS+c] ^ want);
          end
        end
      end
      arrived |= replaced;
      exact |= replaced;
      missing = ~arrived;
      emap = missing;
      if (!erase_off) begin
        for (int r = 0; r < ROWS; r++) if (mask[r%32]) emap[r] = 1;
      end
      this.emap = emap;
      eps = $countones(emap);
      missing_count = $countones(missing);
      undecoded = (eps > MAX_ERASED);
      nw.set_erasures(emap);
      w = nw;
      w0 = nw.copy();
      redecoded = 1;
      replaced_count = $countones(replaced);
      clear_drops();
      ctx_seen = 0;
      early_from = 0;
      early_preempt = 0;
      early_deadline = 0;
      jobs_seen = 0;
      results_seen = 0;
      last_pass = -1;
      loaded = 0;
      row2_end_cycle = -1;
      first_col_cycle = -1;
      last_col_cycle = -1;
      expect_run();
    endfunction

    // Build the combined block: taken rows carry the retained copy's content, rows missing in
    // the combined block are zero again, and a fresh decode follows.
    function void combine(tblock first, rmap_t take, rmap_t missing, bit [31:0] both_mask);
      world nw;
      rmap_t emap;
      u8 want;
      nw = w.copy();
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          if (missing[r]) begin
            want = w0.err[r*COLS+c];
          end else if (take[r]) begin
            want = first.w.err[r*COLS+c];
          end else begin
            want = nw.err[r*COLS+c];
          end
          if (nw.err[r*COLS+c] != want) nw.apply(r, c, nw.err[r*COLS+c] ^ want);
        end
      end
      exact = ((take & first.exact) | (~take & exact)) & ~missing;
      arrived = ~missing;
      mask = both_mask;
      erase_off = ($countones(both_mask) > 4);
      emap = missing;
      if (!erase_off) begin
        for (int r = 0; r < ROWS; r++) if (mask[r%32]) emap[r] = 1;
      end
      this.emap = emap;
      eps = $countones(emap);
      missing_count = $countones(missing);
      undecoded = (eps > MAX_ERASED);
      nw.set_erasures(emap);
      w = nw;
      w0 = nw.copy();
      redecoded = 1;
      combined = 1;
      taken_count = $countones(take);
      replaced_count = 0;
      clear_drops();
      ctx_seen = 0;
      early_from = 0;
      early_preempt = 0;
      early_deadline = 0;
      jobs_seen = 0;
      results_seen = 0;
      last_pass = -1;
      loaded = 0;
      row2_end_cycle = -1;
      first_col_cycle = -1;
      last_col_cycle = -1;
      expect_run();
    endfunction

    function void expect_run();
      exp_kind.delete();
      exp_val.delete();
      exp_mode.delete();
      exp_pass.delete();
      pass_first.delete();
      if (undecoded) return;
      m.run(w0, cap, vote_thr, early_from);
      foreach (m.trace[p]) begin
        pass_first.push_back(exp_kind.size());
        foreach (m.trace[p].jobs[j]) begin
          exp_kind.push_back(m.trace[p].kind == K_COL ? 0 : 1);
          exp_val.push_back(m.trace[p].jobs[j]);
          case (m.trace[p].kind)
            K_VOTE:  exp_mode.push_back(MODE_VOTE);
            K_FORCE: exp_mode.push_back(MODE_FORCE);
            K_STALL: exp_mode.push_back(MODE_STALL);
            default: exp_mode.push_back(MODE_SOLVE);
          endcase
          exp_pass.push_back(p);
        end
      end
      pass_first.push_back(exp_kind.size());
    endfunction

    function string summary();
      if (undecoded) return $sformatf("block %0d undecoded eps %0d", number, eps);
      return $sformatf(
          "block %0d eps %0d h %0d pp %0d clean %0d cap %0d early %0d passes %0d jobs %0d",
          number,
          eps,
          m.h,
          m.pp,
          m.clean,
          m.cap_hit,
          m.early,
          m.trace.size(),
          exp_kind.size()
      );
    endfunction
  endclass

  class exp_entry;
    bit drop;
    tblock b;
    int numbers[$];
  endclass

  typedef enum int {
    WANT_VOTE_FORCE,
    WANT_STALL,
    WANT_PP_AFTER_COL,
    WANT_ROWS,
    WANT_DEEP,
    WANT_RELEASED,
    WANT_MULTI_PASS
  } want_e;

  // Block patterns and expected descriptors
  class maker;
    static int block_number = 100;

    static function int next_number();
      block_number = (block_number + 1) % 65536;
      return block_number;
    endfunction

    static function void finish_block(tblock b, world w, rmap_t missing, bit [31:0] mask);
      rmap_t emap;
      b.arrived = ~missing;
      b.mask = mask;
      b.erase_off = ($countones(mask) > 4);
      emap = missing;
      if (!b.erase_off) begin
        for (int r = 0; r < ROWS; r++) if (mask[r%32]) emap[r] = 1;
      end
      b.emap = emap;
      b.eps = $countones(emap);
      b.missing_count = $countones(missing);
      b.undecoded = (b.eps > MAX_ERASED);
      w.set_erasures(emap);
      b.exact = b.arrived & ~w.row_nz_map();
      b.w = w;
      b.w0 = w.copy();
    endfunction

    static function rmap_t random_rows(int count, rmap_t avoid);
      rmap_t map = '0;
      int r;
      while ($countones(
          map
      ) < count) begin
        r = $urandom_range(255);
        if (!avoid[r]) map[r] = 1;
      end
      return map;
    endfunction

    static function rmap_t track_rows(bit [31:0] tracks);
      rmap_t map = '0;
      for (int r = 0; r < ROWS; r++) map[r] = tracks[r%32];
      return map;
    endfunction

    // dead tracks carry random bytes, missing rows are zeroed random codewords
    static function tblock make_block(int number, bit [31:0] dead, bit [31:0] mask,
                                      int missing_rows, int live_errors, bit single_bits);
      tblock b = new(number);
      world w = new();
      rmap_t missing;
      rmap_t avoid;
      row_bytes_t bytes;
      int r;
      missing = random_rows(missing_rows, '0);
      for (int row = 0; row < ROWS; row++) begin
        if (missing[row]) begin
          // the error of a zeroed row whose sent bytes were random
          bytes = random_c1_row();
          for (int c = 0; c < COLS; c++) w.apply(row, c, bytes[c]);
        end else if (dead[row%32]) begin
          for (int c = 0; c < COLS; c++) w.apply(row, c, u8'($urandom));
        end
      end
      avoid = missing | track_rows(dead);
      repeat (live_errors) begin
        do r = $urandom_range(255); while (avoid[r]);
        w.apply(r, $urandom_range(174), single_bits ? u8'(1 << $urandom_range(7
                )) : u8'($urandom_range(255, 1)));
      end
      finish_block(b, w, missing, mask);
      return b;
    endfunction

    // a column beyond its capacity that the decoder turns into a weight-33 codeword
    static function tblock make_mis(int number, int col, int errors_in_col);
      tblock b = new(number);
      world w = new();
      u8 word[ROWS];
      rmap_t rows;
      codeword33($urandom_range(222), word);
      rows = random_rows(errors_in_col, '0);
      for (int r = 0; r < ROWS; r++) if (rows[r]) w.apply(r, col, u8'($urandom_range(255, 1)));
      w.arm(col, word);
      finish_block(b, w, '0, '0);
      return b;
    endfunction

    // rows with errors in two columns, beyond both columns
    static function tblock make_stall2(int number, int col0, int col1, int num_rows,
                                       bit [31:0] dead);
      tblock b = new(number);
      world  w = new();
      rmap_t rows;
      for (int r = 0; r < ROWS; r++) begin
        if (dead[r%32]) for (int c = 0; c < COLS; c++) w.apply(r, c, u8'($urandom));
      end
      rows = random_rows(num_rows, track_rows(dead));
      for (int r = 0; r < ROWS; r++) begin
        if (rows[r]) begin
          w.apply(r, col0, u8'($urandom_range(255, 1)));
          w.apply(r, col1, u8'($urandom_range(255, 1)));
        end
      end
      finish_block(b, w, '0, dead);
      return b;
    endfunction

    // single errors in one column that the filter rejects, plus light ones that it passes
    static function tblock make_stall1(int number, int col, int num_rows, int light_rows);
      tblock b = new(number);
      world w = new();
      rmap_t rows;
      int k;
      u8 value;
      rows = random_rows(num_rows, '0);
      k = 0;
      for (int r = 0; r < ROWS; r++) begin
        if (rows[r]) begin
          if (k < light_rows) begin
            value = u8'(1 << $urandom_range(7));
          end else begin
            do value = u8'($urandom_range(255, 1)); while (bit_weight(value) <= 2);
          end
          w.apply(r, col, value);
          k++;
        end
      end
      finish_block(b, w, '0, '0);
      return b;
    endfunction

    // a miscorrected column whose rows partly carry errors in two more columns beyond their
    // capacity, so that the force step leaves the judged column failing and no stall applies
    static function tblock make_mis_blocked(int number, int col, int other_col, int blocked);
      tblock b = new(number);
      world w = new();
      u8 word[ROWS];
      rmap_t rows;
      int k;
      codeword33($urandom_range(222), word);
      rows = random_rows($urandom_range(24, 17), '0);
      for (int r = 0; r < ROWS; r++) if (rows[r]) w.apply(r, col, u8'($urandom_range(255, 1)));
      w.arm(col, word);
      k = 0;
      for (int r = 0; r < ROWS; r++) begin
        if (word[r] != 0 && k < blocked) begin
          w.apply(r, other_col, u8'($urandom_range(255, 1)));
          w.apply(r, (other_col + 1 + (other_col + 1 == col)) % COLS, u8'($urandom_range(255, 1)));
          k++;
        end
      end
      finish_block(b, w, '0, '0);
      return b;
    endfunction

    // erased tracks, a few columns beyond capacity and scattered errors: several iterations
    static function tblock make_mixed(int number, int tracks, int burst_cols, int burst_rows,
                                      int scattered);
      tblock b = new(number);
      world w = new();
      bit [31:0] dead;
      rmap_t avoid;
      rmap_t rows;
      int col;
      int r;
      dead  = random_tracks(tracks);
      avoid = track_rows(dead);
      for (int row = 0; row < ROWS; row++) begin
        if (avoid[row]) for (int c = 0; c < COLS; c++) w.apply(row, c, u8'($urandom));
      end
      repeat (burst_cols) begin
        col  = $urandom_range(174);
        rows = random_rows(burst_rows, avoid);
        for (int row = 0; row < ROWS; row++) begin
          if (rows[row]) begin
            w.apply(row, col, u8'($urandom_range(255, 1)));
            if ($urandom_range(1) == 1)
              w.apply(row, $urandom_range(174), u8'(1 << $urandom_range(7)));
          end
        end
      end
      repeat (scattered) begin
        do r = $urandom_range(255); while (avoid[r]);
        w.apply(r, $urandom_range(174), u8'(1 << $urandom_range(7)));
      end
      finish_block(b, w, '0, dead);
      return b;
    endfunction

    static function bit [31:0] random_tracks(int count);
      bit [31:0] tracks = '0;
      while ($countones(tracks) < count) tracks[$urandom_range(31)] = 1;
      return tracks;
    endfunction

    // first pass of a kind with jobs, at or after a pass index
    static function int pick_pass(tblock b, kind_e kind, int from_pass);
      foreach (b.m.trace[p]) begin
        if (p >= from_pass && b.m.trace[p].kind == kind && b.m.trace[p].jobs.size() > 0) return p;
      end
      return -1;
    endfunction

    static function desc_t expected_desc(tblock b);
      desc_t d = '0;
      d[DB_BLOCK_LSB+:16] = 16'(b.number);
      if (b.undecoded) begin
        d[DB_FAILED] = 1'b1;
        d[DB_REREAD] = 1'b1;
        d[DB_UNDECODED] = 1'b1;
        d[DB_ROW_FAIL_LSB+:NUM_ROWS] = b.w0.row_nz_map();
        d[DB_COL_FAIL_LSB+:NUM_COLS] = b.w0.col_nz_map();
      end else begin
        d[DB_CLEAN] = b.m.clean;
        d[DB_FAILED] = !b.m.clean;
        d[DB_CAP] = b.m.cap_hit;
        d[DB_PREEMPT] = b.m.early && b.early_preempt;
        d[DB_DEADLINE] = b.m.early && b.early_deadline;
        d[DB_REREAD] = b.m.early;
        d[DB_H_LSB+:HW] = HW'(b.m.h);
        d[DB_PP_LSB+:PPW] = (b.m.pp > 63) ? PPW'(63) : PPW'(b.m.pp);
        d[DB_ROW_FAIL_LSB+:NUM_ROWS] = b.m.row_fail;
        d[DB_COL_FAIL_LSB+:NUM_COLS] = b.m.col_fail;
        d[DB_COL_ANCHOR_LSB+:NUM_COLS] = b.m.anchor;
      end
      d[DB_ERASE_OFF] = b.erase_off;
      d[DB_REDECODED] = b.redecoded;
      d[DB_FLAGGED_LSB+:FLAG_COUNT_W] = FLAG_COUNT_W'(b.flagged);
      d[DB_DROP_COLS_LSB+:DROP_COUNT_W] = DROP_COUNT_W'(b.drop_count());
      d[DB_REPLACED_LSB+:7] = 7'(b.replaced_count);
      d[DB_MASK_LSB+:NUM_TRACKS] = b.mask;
      d[DB_EPS_LSB+:EPS_W] = EPS_W'(b.eps);
      d[DB_MISSING_LSB+:EPS_W] = EPS_W'(b.missing_count);
      d[DB_ROW_EXACT_LSB+:NUM_ROWS] = b.exact;
      d[DB_RETAINED] = b.exp_retained;
      d[DB_COMBINED] = b.combined;
      d[DB_ACCUMULATED] = b.accumulated;
      d[DB_TAKEN_LSB+:TAKEN_W] = TAKEN_W'(b.taken_count);
      return d;
    endfunction

    static function bit want_met(tblock b, want_e want, int cap, int vote_thr);
      b.cap = cap;
      b.vote_thr = vote_thr;
      b.expect_run();
      case (want)
        WANT_VOTE_FORCE: return b.m.has_kind(K_FORCE);
        WANT_STALL: return b.m.has_kind(K_STALL);
        WANT_PP_AFTER_COL: return b.m.pp_after_col() && b.m.has_kind(K_STALL);
        WANT_ROWS: return b.m.trace.size() > 1 && b.m.trace[1].jobs.size() > 0;
        WANT_DEEP: return pick_pass(b, K_ROW, 3) >= 0 && pick_pass(b, K_COL, 4) >= 0;
        WANT_RELEASED: return (b.m.ever_judged & ~b.m.anchor) != '0;
        default: return pick_pass(b, K_COL, 2) >= 0;
      endcase
    endfunction

    static function tblock find(want_e want, int cap, int vote_thr);
      tblock b;
      for (int attempt = 0; attempt < 200; attempt++) begin
        case (want)
          WANT_VOTE_FORCE: b = make_mis(next_number(), $urandom_range(174), $urandom_range(24, 17));
          WANT_STALL: begin
            if (($urandom_range(1) == 1)) begin
              b = make_stall2(
                  next_number(),
                  $urandom_range(
                      86
                  ),
                  $urandom_range(
                      174, 88
                  ),
                  $urandom_range(
                      22, 17
                  ),
                  '0
              );
            end else begin
              b = make_stall1(next_number(), $urandom_range(174), $urandom_range(30, 17), 0);
            end
          end
          WANT_PP_AFTER_COL:
          b = make_stall1(next_number(), $urandom_range(174), $urandom_range(30, 19), 1);
          WANT_ROWS: b = make_block(next_number(), random_tracks(4), '0, 0, 20, 1);
          WANT_RELEASED: begin
            int col;
            col = $urandom_range(174);
            b = make_mis_blocked(next_number(), col, (col + $urandom_range(170, 2)) % COLS,
                                 $urandom_range(23, 17));
          end
          WANT_DEEP:
          b = make_mixed(
              next_number(),
              $urandom_range(
                  3
              ),
              $urandom_range(
                  4, 1
              ),
              $urandom_range(
                  12, 6
              ),
              $urandom_range(
                  60, 10)
          );
          default: begin
            bit [31:0] dead;
            dead = random_tracks(4);
            b = make_block(next_number(), dead, dead, 0, 20, 1);
          end
        endcase
        if (want_met(b, want, cap, vote_thr)) return b;
      end
      return null;
    endfunction
  endclass

endpackage
