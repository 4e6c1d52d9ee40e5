// Test knobs from plusargs

class sam_tb_cfg;
  string name = "top";
  int seed = 1;
  bit long_test;

  // stream
  int blocks = 4;
  int first_block = 100;
  int rate_pct = 100;
  int skew_rows;
  int late_rows;
  int tail_late_block = -1;
  int jump_block = -1;
  int jump_by = 1000;
  int jump2_block = -1;
  int jump2_by = 1000;
  int flush_block = -1;
  int flush_at[$];

  // channel
  real bsc;
  int dead_tracks;
  int dead_block;
  int dead_row;
  int revive_block = -1;
  int missing;
  int malformed;
  int dups;
  int undecoded_block = -1;
  int missing_at[$];
  row_form_e malform_forms[$];
  int sync_live_pct;
  int sync_tracks;
  int colerr_cols;
  int colerr_min = 1;
  int colerr_max = 16;
  int colerr_bank = -1;
  bit packed_rows;
  int colfail_cols;
  int colfail_rows = 20;
  int stall_rows;
  bit miscorrect;
  bit miscorrect_two;
  bit dr1;
  bit row255;
  bit sync_dead;
  string expect_kind = "";

  // host
  int hout_ready_pct = 90;
  int sts_ready_pct = 90;
  int stall_block = -1;
  int stall_cycles;

  // registers, -1 keeps the reset value
  int cap = -1;
  int vote = -1;
  int deadline = -1;
  int deadline_cycle[$];
  int dtd_window = -1;
  int dtd_dead = -1;
  int dtd_live = -1;
  int dtd_at[$];

  // reset, one point by block and row or a list of block:row pairs
  int reset_block = -1;
  int reset_row = 100;
  int reset_blocks[$];
  int reset_rows[$];
  int reset_cycles = 8;

  // resets and flushes aimed at the n-th cycle, from their stream position, in which the row unit
  // offers a correction to the syndrome store, one count per reset or flush in turn
  int corr_reset[$];
  int corr_flush[$];
  int corr_aim_limit = 60000;

  // background register traffic, with BSQ_POP until this many descriptors
  bit irq_storm;
  int storm_pop_descriptors = 12;

  // rewritten rows: bad rows of whole tracks in chosen blocks, their exact copies sent late
  int hold = -1;
  int bad_blocks[$];
  int bad_tracks;
  int bad_keep_col = -1;
  int rowfix_col = -1;
  int rowfix_rows = 40;
  int rewrite_at[$];
  int mode_block = -1;
  int live_flips;
  bit end_flush = 1'b1;

  // byte flags: FLAG_LIMIT (-1 keeps the reset value), its writes in mid-stream, and the flagged
  // channel. Any of them also sets junk flags on lanes outside TKEEP.
  int flag_limit = -1;
  int flag_limit_at[$];
  int flag_bursts;
  int flag_len_min = 4;
  int flag_len_max = 40;
  int flag_pct = 90;
  int false_flags;
  int flag_spread[$];
  int flag_tracks;
  int flag_track_bad;
  int flag_dead_pct;
  int flag_ext;
  bit flag_b1;
  int flag_twopass;
  int flag_at;
  int flag_zero;
  int last_row_at[$];
  bit flag_dups;
  int flag_rewrite_pct;
  bit flags_on;

  // Two reads of a block: stream entries that read an earlier entry's block again, each with its
  // own channel, and the firmware steps placed before the rows of an entry
  int reread_src[int];
  int reread_dead = -1;
  logic [31:0] dead_at[int];
  int retain_enable = -1;
  int malformed_at[$];

  // ACCUM.ENABLE at the start (-1 keeps the reset value), and the fallbacks to a syndrome pass that
  // depend on timing (no accumulator, stage full) that the test allows (-1 for any number)
  int accum_enable = -1;
  int acc_timing_fallbacks = -1;
  bit acc_rule;

  // tracks whose rows never arrive, in every block
  logic [31:0] lost_tracks = '0;
  int flip2_at[$];
  int flip2_col = 17;
  string fw_ops[int][$];
  int combine_expect[int];

  // Long decodes: every long_every-th block from long_offset on is a staircase of long_links chain
  // columns, read with every track live and nothing else on its channel. Its errors stay off the
  // dead tracks of the other blocks, so that the detector takes them back, and off long_exact rows
  // of every other track. With long_count only the first long_count of them are long, and the rows of
  // the long_erased tracks, a subset of the dead ones, are overwritten so that the chain runs at eps > 0.
  // long_at names the long entries instead, and long_flags gives them the test's byte flags too.
  int long_every;
  int long_offset = 1;
  int long_links = 150;
  int long_exact = 1;
  int long_count;
  int long_erased;
  int long_at[$];
  bit long_flags;

  // DECODE.CONTEXTS at the start (-1 keeps the reset value), and the STATUS watch of the contexts
  int contexts = -1;
  bit ctx_watch;
  int ctx_enter_max = 8;

  // A DEADLINE write while the block of one stream entry waits for the decoder, and the value put
  // back once that block's decode has ended
  int deadwait_entry = -1;
  int deadwait_value = 2000;
  int deadwait_delay = 3000;

  // Counter ranges that a test expects in the order CNT_ACCUM, FB_DISABLED, FB_NONE, FB_DUP, FB_OVF
  // (-1 leaves one unchecked), and the stream entries whose rows arrive from row 255 down to row 0
  int acc_lo[5] = '{-1, -1, -1, -1, -1};
  int acc_hi[5] = '{-1, -1, -1, -1, -1};
  int reverse_at[$];
  bit first_accum;

  // entries whose second half of rows is sent beside the next entry's, copies of chosen rows as
  // entry:row:kind, and the flagged and unflagged entries in turn of the bank flag case
  int interleave_at[$];
  int dup_at[$];
  bit bank_flags;

  // Copies placed against a block's close: a copy with other bytes cut by a flush as entry:row:beat:how
  // (how 0 pauses the row before the beat, 1 lets the flush act in the cycle of the beat), an exact
  // copy sent a number of idle cycles behind the row that closes its block as entry:row:gap, and a
  // row sent last and malformed, then well-formed at once, as entry:row:kind
  int cut_at[$];
  int behind_at[$];
  int close_malformed_at[$];
  int byte_errors[$];
  logic [31:0] withheld_tracks[int];

  // run limits
  longint unsigned timeout_cycles = 0;
  int idle_limit = 200000;
  int verbose;

  function new();
    string text;
    int value;

    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("seed=%d", seed));
    long_test = $test$plusargs("long");

    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("first_block=%d", first_block));
    void'($value$plusargs("rate=%d", rate_pct));
    void'($value$plusargs("skew=%d", skew_rows));
    void'($value$plusargs("late=%d", late_rows));
    void'($value$plusargs("tail_late_block=%d", tail_late_block));
    void'($value$plusargs("jump_block=%d", jump_block));
    void'($value$plusargs("jump_by=%d", jump_by));
    void'($value$plusargs("jump2_block=%d", jump2_block));
    void'($value$plusargs("jump2_by=%d", jump2_by));
    void'($value$plusargs("flush_block=%d", flush_block));
    if ($value$plusargs("flush_at=%s", text)) parse_list(text, flush_at);

    if ($value$plusargs("bsc=%s", text)) bsc = text.atoreal();
    if ($value$plusargs("dead_tracks=%h", value)) dead_tracks = value;
    void'($value$plusargs("dead_block=%d", dead_block));
    void'($value$plusargs("dead_row=%d", dead_row));
    void'($value$plusargs("revive_block=%d", revive_block));
    void'($value$plusargs("missing=%d", missing));
    void'($value$plusargs("malformed=%d", malformed));
    void'($value$plusargs("dups=%d", dups));
    void'($value$plusargs("undecoded_block=%d", undecoded_block));
    if ($value$plusargs("missing_at=%s", text)) parse_list(text, missing_at);
    if ($value$plusargs("malform_forms=%s", text)) parse_forms(text, malform_forms);
    void'($value$plusargs("sync_live=%d", sync_live_pct));
    if ($value$plusargs("sync_tracks=%h", value)) sync_tracks = value;
    void'($value$plusargs("colerr_cols=%d", colerr_cols));
    void'($value$plusargs("colerr_min=%d", colerr_min));
    void'($value$plusargs("colerr_max=%d", colerr_max));
    void'($value$plusargs("colerr_bank=%d", colerr_bank));
    packed_rows = $test$plusargs("packed");
    void'($value$plusargs("colfail_cols=%d", colfail_cols));
    void'($value$plusargs("colfail_rows=%d", colfail_rows));
    void'($value$plusargs("stall_rows=%d", stall_rows));
    miscorrect = $test$plusargs("miscorrect");
    miscorrect_two = $test$plusargs("vote_two");
    dr1 = $test$plusargs("dr1");
    row255 = $test$plusargs("row255");
    sync_dead = $test$plusargs("sync_dead");
    void'($value$plusargs("expect=%s", expect_kind));

    void'($value$plusargs("hout_ready=%d", hout_ready_pct));
    void'($value$plusargs("sts_ready=%d", sts_ready_pct));
    void'($value$plusargs("stall_block=%d", stall_block));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));

    void'($value$plusargs("cap=%d", cap));
    void'($value$plusargs("vote=%d", vote));
    void'($value$plusargs("deadline=%d", deadline));
    if ($value$plusargs("deadline_cycle=%s", text)) parse_list(text, deadline_cycle);
    void'($value$plusargs("dtd_window=%d", dtd_window));
    void'($value$plusargs("dtd_dead=%d", dtd_dead));
    void'($value$plusargs("dtd_live=%d", dtd_live));
    if ($value$plusargs("dtd_at=%s", text)) parse_list(text, dtd_at);

    void'($value$plusargs("reset_block=%d", reset_block));
    void'($value$plusargs("reset_row=%d", reset_row));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    if ($value$plusargs("corr_reset=%s", text)) parse_list(text, corr_reset);
    if ($value$plusargs("corr_flush=%s", text)) parse_list(text, corr_flush);
    void'($value$plusargs("corr_aim_limit=%d", corr_aim_limit));
    if ($value$plusargs("reset_at=%s", text)) begin
      int pairs[$];
      parse_list(text, pairs);
      for (int i = 0; i + 1 < pairs.size(); i += 2) begin
        reset_blocks.push_back(pairs[i]);
        reset_rows.push_back(pairs[i+1]);
      end
    end else if (reset_block >= 0) begin
      reset_blocks.push_back(reset_block);
      reset_rows.push_back(reset_row);
    end
    irq_storm = $test$plusargs("irq_storm");
    void'($value$plusargs("storm_pop=%d", storm_pop_descriptors));

    void'($value$plusargs("hold=%d", hold));
    if ($value$plusargs("bad_blocks=%s", text)) parse_list(text, bad_blocks);
    if ($value$plusargs("bad_tracks=%h", value)) bad_tracks = value;
    void'($value$plusargs("bad_keep_col=%d", bad_keep_col));
    void'($value$plusargs("rowfix_col=%d", rowfix_col));
    void'($value$plusargs("rowfix_rows=%d", rowfix_rows));
    if ($value$plusargs("rewrite=%s", text)) parse_list(text, rewrite_at);
    void'($value$plusargs("mode_block=%d", mode_block));
    void'($value$plusargs("live_flips=%d", live_flips));
    end_flush = !$test$plusargs("no_end_flush");

    void'($value$plusargs("flag_limit=%d", flag_limit));
    if ($value$plusargs("flag_limit_at=%s", text)) parse_list(text, flag_limit_at);
    if ($value$plusargs("flag_bursts=%s", text)) begin
      int fields[$];
      parse_list(text, fields);
      if (fields.size() > 0) flag_bursts = fields[0];
      if (fields.size() > 2) begin
        flag_len_min = fields[1];
        flag_len_max = fields[2];
      end
      if (fields.size() > 3) flag_pct = fields[3];
    end
    void'($value$plusargs("false_flags=%d", false_flags));
    if ($value$plusargs("flag_spread=%s", text)) parse_list(text, flag_spread);
    if ($value$plusargs("flag_tracks=%h", value)) flag_tracks = value;
    void'($value$plusargs("flag_track_bad=%d", flag_track_bad));
    void'($value$plusargs("flag_dead=%d", flag_dead_pct));
    void'($value$plusargs("flag_ext=%d", flag_ext));
    flag_b1 = $test$plusargs("flag_b1");
    void'($value$plusargs("flag_twopass=%d", flag_twopass));
    void'($value$plusargs("flag_at=%d", flag_at));
    if ($value$plusargs("last_row_at=%s", text)) parse_list(text, last_row_at);
    void'($value$plusargs("flag_zero=%d", flag_zero));
    flag_dups = $test$plusargs("flag_dups");
    void'($value$plusargs("flag_rewrite=%d", flag_rewrite_pct));
    flags_on = $test$plusargs("flags") || flag_limit >= 0 || flag_limit_at.size() > 0 || flag_bursts > 0
        || false_flags > 0 || flag_spread.size() > 0 || flag_tracks != 0 || flag_dead_pct > 0 || flag_ext > 0
        || flag_b1 || flag_twopass > 0 || flag_at > 0 || flag_zero > 0 || flag_dups || flag_rewrite_pct > 0
        || $test$plusargs("bank_flags");

    if ($value$plusargs("reread=%s", text)) begin
      int pairs[$];
      parse_list(text, pairs);
      for (int i = 0; i + 1 < pairs.size(); i += 2) reread_src[pairs[i]] = pairs[i+1];
    end
    if ($test$plusargs("pairs")) begin
      for (int i = 1; i < blocks; i += 2) reread_src[i] = i - 1;
    end
    if ($value$plusargs("reread_dead=%h", value)) reread_dead = value;
    if ($value$plusargs("dead_at=%s", text)) parse_masks(text, dead_at);
    void'($value$plusargs("retain=%d", retain_enable));
    void'($value$plusargs("accum=%d", accum_enable));
    void'($value$plusargs("acc_timing_fallbacks=%d", acc_timing_fallbacks));
    acc_rule = $test$plusargs("acc_rule");
    if ($value$plusargs("lost_tracks=%h", value)) lost_tracks = value;
    if ($value$plusargs("malformed_at=%s", text)) parse_list(text, malformed_at);
    if ($value$plusargs("flip2_at=%s", text)) parse_list(text, flip2_at);
    void'($value$plusargs("flip2_col=%d", flip2_col));
    if ($value$plusargs("fw=%s", text)) parse_ops(text, fw_ops);
    if ($test$plusargs("pairs")) begin
      pair_ops("pair_fw", 1);
      pair_ops("first_fw", 2);
    end
    if ($value$plusargs("combine_expect=%s", text)) begin
      int pairs[$];
      parse_list(text, pairs);
      for (int i = 0; i + 1 < pairs.size(); i += 2) combine_expect[pairs[i]] = pairs[i+1];
    end
    if ($test$plusargs("pairs") && $value$plusargs("pair_combine=%d", value)) begin
      for (int i = 1; i < blocks; i += 2) combine_expect[i] = value;
    end

    void'($value$plusargs("long_every=%d", long_every));
    void'($value$plusargs("long_offset=%d", long_offset));
    void'($value$plusargs("long_links=%d", long_links));
    void'($value$plusargs("long_exact=%d", long_exact));
    void'($value$plusargs("long_count=%d", long_count));
    if ($value$plusargs("long_erased=%h", value)) long_erased = value;
    if ($value$plusargs("long_at=%s", text)) parse_list(text, long_at);
    long_flags = $test$plusargs("long_flags");
    void'($value$plusargs("contexts=%d", contexts));
    ctx_watch = $test$plusargs("ctx_watch");
    void'($value$plusargs("ctx_enter_max=%d", ctx_enter_max));
    void'($value$plusargs("deadwait=%d", deadwait_entry));
    void'($value$plusargs("deadwait_value=%d", deadwait_value));
    void'($value$plusargs("deadwait_delay=%d", deadwait_delay));

    begin
      string knobs[5] = '{"acc_count", "acc_disabled", "acc_none", "acc_dup", "acc_ovf"};
      foreach (knobs[k]) begin
        int bounds[$];
        if (!$value$plusargs({knobs[k], "=%s"}, text)) continue;
        parse_list(text, bounds);
        if (bounds.size() == 0) continue;
        acc_lo[k] = bounds[0];
        acc_hi[k] = bounds.size() > 1 ? bounds[1] : bounds[0];
      end
    end
    if ($value$plusargs("reverse_at=%s", text)) parse_list(text, reverse_at);
    first_accum = $test$plusargs("first_accum");
    if ($value$plusargs("interleave_at=%s", text)) parse_list(text, interleave_at);
    if ($value$plusargs("dup_at=%s", text)) parse_list(text, dup_at);
    bank_flags = $test$plusargs("bank_flags");
    if ($value$plusargs("cut_at=%s", text)) parse_list(text, cut_at);
    if ($value$plusargs("behind=%s", text)) parse_list(text, behind_at);
    if ($value$plusargs("close_malformed=%s", text)) parse_list(text, close_malformed_at);
    if ($value$plusargs("byte_err=%s", text)) parse_list(text, byte_errors);
    if ($value$plusargs("withhold_tracks=%s", text)) parse_masks(text, withheld_tracks);

    if ($value$plusargs("timeout=%d", value)) timeout_cycles = longint'(value);
    void'($value$plusargs("idle_limit=%d", idle_limit));
    void'($value$plusargs("verbose=%d", verbose));

    if (timeout_cycles == 0) begin
      timeout_cycles = longint'(blocks + 8) * 4 * BLOCK_PERIOD * 100 / longint'(rate_pct < 100 ? rate_pct : 100)
          + longint'(stall_cycles);
    end
  endfunction

  // integers separated by commas or colons
  static function void parse_list(string text, ref int values[$]);
    int start;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == "," || text[i] == ":") begin
        if (i > start) values.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
  endfunction

  // Firmware steps "entry:step[=value]" separated by commas, run in order before the rows of the
  // stream entry, for example 5:wait=4,5:arm,5:flush
  static function void parse_ops(string text, ref string ops[int][$]);
    int start;
    string item;
    int colon;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) begin
          item = text.substr(start, i - 1);
          colon = -1;
          for (int k = 0; k < item.len(); k++) begin
            if (item[k] == ":") begin
              colon = k;
              break;
            end
          end
          if (colon <= 0) $fatal(1, "firmware step '%s' names no stream entry", item);
          ops[item.substr(0, colon - 1).atoi()].push_back(item.substr(colon + 1, item.len() - 1));
        end
        start = i + 1;
      end
    end
  endfunction

  // the same firmware steps before every re-read of a paired stream, or every first read but the first
  function void pair_ops(string name, int first);
    string text;
    string ops[int][$];
    string steps;
    if (!$value$plusargs({name, "=%s"}, text)) return;
    steps = "";
    for (int k = 0; k < text.len(); k++) steps = {steps, text[k] == "/" ? "," : string'(text[k])};
    parse_ops({"0:", replace_commas(steps)}, ops);
    for (int i = first; i < blocks; i += 2) begin
      foreach (ops[0][k]) fw_ops[i].push_back(ops[0][k]);
    end
  endfunction

  // every step gets the entry prefix
  static function string replace_commas(string text);
    string result;
    result = "";
    for (int k = 0; k < text.len(); k++) result = {result, text[k] == "," ? ",0:" : string'(text[k])};
    return result;
  endfunction

  // pairs "entry:mask" with the mask in hex
  static function void parse_masks(string text, ref logic [31:0] masks[int]);
    int start;
    string item;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) begin
          item = text.substr(start, i - 1);
          for (int k = 0; k < item.len(); k++) begin
            if (item[k] == ":") begin
              masks[item.substr(0, k - 1).atoi()] = item.substr(k + 1, item.len() - 1).atohex();
              break;
            end
          end
        end
        start = i + 1;
      end
    end
  endfunction

  // stream entries before this one that read a block again
  function int rereads_before(int index);
    int count;
    count = 0;
    foreach (reread_src[i]) if (i < index) count++;
    return count;
  endfunction

  // malformed row kinds by name
  static function void parse_forms(string text, ref row_form_e forms[$]);
    int start;
    string word;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        word = text.substr(start, i - 1);
        case (word)
          "keep":  forms.push_back(FORM_BAD_KEEP);
          "short": forms.push_back(FORM_SHORT);
          "long":  forms.push_back(FORM_LONG);
          "track": forms.push_back(FORM_BAD_TRACK);
          "tuser": forms.push_back(FORM_TUSER_CHANGE);
          default: $fatal(1, "unknown malformed row kind '%s'", word);
        endcase
        start = i + 1;
      end
    end
  endfunction

  function bit long_block(int index);
    foreach (long_at[i]) if (long_at[i] == index) return 1'b1;
    if (long_at.size() > 0) return 1'b0;
    if (long_count > 0 && index >= long_offset + long_every * long_count) return 1'b0;
    return long_every > 0 && index >= long_offset && (index - long_offset) % long_every == 0;
  endfunction

  function bit bad_block(int index);
    foreach (bad_blocks[i]) if (bad_blocks[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  // rewrite of a block: moment (0 after its last row, 1 syndrome pass, 2 first decode, 3 decode
  // ended) and the number of bad rows rewritten, or -1 when none
  function int rewrite_moment(int index, output int count);
    for (int i = 0; i + 2 < rewrite_at.size(); i += 3) begin
      if (rewrite_at[i] == index) begin
        count = rewrite_at[i+2];
        return rewrite_at[i+1];
      end
    end
    count = 0;
    return -1;
  endfunction

  // reset points whose block comes before the block of this index
  function int resets_before(int index);
    int count;
    count = 0;
    foreach (reset_blocks[i]) if (index > reset_blocks[i]) count++;
    return count;
  endfunction

  // row of a block sent after all its other rows, -1 when none
  function int last_row_of(int index);
    for (int i = 0; i + 1 < last_row_at.size(); i += 2) if (last_row_at[i] == index) return last_row_at[i+1];
    return -1;
  endfunction

  function int reset_row_of(int index);
    foreach (reset_blocks[i]) if (reset_blocks[i] == index) return reset_rows[i];
    return -1;
  endfunction

  function void show();
    $display("[0] %s: seed %0d, %0d blocks from %0d at %0d%% of line rate%s", name, seed, blocks,
             first_block, rate_pct, long_test ? string'(", long") : string'(""));
  endfunction
endclass
