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
  int jump_block = -1;
  int jump_by = 1000;
  int flush_block = -1;

  // channel
  real bsc;
  int dead_tracks;
  int dead_block;
  int dead_row;
  int missing;
  int malformed;
  int dups;
  int undecoded_block = -1;
  int colerr_cols;
  int colerr_max = 16;
  int colfail_cols;
  int colfail_rows = 20;
  int stall_rows;
  bit miscorrect;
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

  // reset
  int reset_block = -1;
  int reset_row = 100;
  int reset_cycles = 8;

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
    void'($value$plusargs("jump_block=%d", jump_block));
    void'($value$plusargs("jump_by=%d", jump_by));
    void'($value$plusargs("flush_block=%d", flush_block));

    if ($value$plusargs("bsc=%s", text)) bsc = text.atoreal();
    if ($value$plusargs("dead_tracks=%h", value)) dead_tracks = value;
    void'($value$plusargs("dead_block=%d", dead_block));
    void'($value$plusargs("dead_row=%d", dead_row));
    void'($value$plusargs("missing=%d", missing));
    void'($value$plusargs("malformed=%d", malformed));
    void'($value$plusargs("dups=%d", dups));
    void'($value$plusargs("undecoded_block=%d", undecoded_block));
    void'($value$plusargs("colerr_cols=%d", colerr_cols));
    void'($value$plusargs("colerr_max=%d", colerr_max));
    void'($value$plusargs("colfail_cols=%d", colfail_cols));
    void'($value$plusargs("colfail_rows=%d", colfail_rows));
    void'($value$plusargs("stall_rows=%d", stall_rows));
    miscorrect = $test$plusargs("miscorrect");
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

    void'($value$plusargs("reset_block=%d", reset_block));
    void'($value$plusargs("reset_row=%d", reset_row));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));

    if ($value$plusargs("timeout=%d", value)) timeout_cycles = longint'(value);
    void'($value$plusargs("idle_limit=%d", idle_limit));
    void'($value$plusargs("verbose=%d", verbose));

    if (timeout_cycles == 0) begin
      timeout_cycles = longint'(blocks + 8) * 4 * BLOCK_PERIOD * 100 / longint'(rate_pct < 100 ? rate_pct : 100)
          + longint'(stall_cycles);
    end
  endfunction

  // comma-separated integers
  static function void parse_list(string text, ref int values[$]);
    int start;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) values.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
  endfunction

  function void show();
    $display("[0] %s: seed %0d, %0d blocks from %0d at %0d%% of line rate%s", name, seed, blocks,
             first_block, rate_pct, long_test ? string'(", long") : string'(""));
  endfunction
endclass
