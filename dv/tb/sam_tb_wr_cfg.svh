// Write-path test knobs from plusargs

// write-path registers
localparam logic [11:0] WREG_WR_BLOCK = 12'h078;
localparam logic [11:0] WREG_RETRY = 12'h07C;
localparam logic [11:0] WREG_VFY_TIMEOUT = 12'h080;
localparam logic [11:0] WREG_HOLD = 12'h084;
localparam logic [11:0] WREG_CNT_WR_BLOCKS = 12'h088;
localparam logic [11:0] WREG_CNT_REWRITES = 12'h08C;
localparam logic [11:0] WREG_CNT_VFY_BAD = 12'h090;
localparam logic [11:0] WREG_CNT_RWQ_OVF = 12'h094;
localparam logic [11:0] WREG_CNT_FULL_REWRITE = 12'h098;
localparam logic [11:0] WREG_CNT_VFY_DISCARD = 12'h09C;
localparam logic [11:0] WREG_CNT_RD_DISCARD = 12'h0A0;
localparam logic [11:0] WREG_CNT_HOST_ERR = 12'h0A4;
localparam logic [11:0] WREG_CNT_STAGED = 12'h0A8;
localparam logic [11:0] WREG_CNT_REDECODED = 12'h0AC;
localparam logic [11:0] WREG_FLAG_LIMIT = 12'h0B0;
localparam logic [11:0] WREG_RETAIN = 12'h0BC;
localparam logic [11:0] WREG_RETAIN_STATUS = 12'h0C0;
localparam logic [11:0] WREG_DECODE = 12'h0D4;
localparam logic [11:0] WREG_ACCUM = 12'h0DC;
localparam logic [11:0] WREG_WR_END = 12'h0F4;

localparam int WIRQ_FULL_REWRITE = 7;
localparam int WIRQ_HOST_ERR = 8;

// tape rate of the write channel: 44,800 bytes per 17,440 cycles
localparam longint TAPE_BYTES = 44800;
localparam longint TAPE_CYCLES = 17440;
localparam int ENC_BLOCK_CYCLES = NUM_ROWS * (BEATS_PER_ROW + 1);

typedef enum int {
  WR_FREE,
  WR_RANDOM,
  WR_TAPE,
  WR_TOGGLE
} wr_pace_e;

typedef enum int {
  EDGE_FLUSH,
  EDGE_MODE,
  EDGE_RESET
} wr_edge_e;

typedef enum int {
  VFY_EXACT,
  VFY_FLIP,
  VFY_SYNC,
  VFY_MALFORMED,
  VFY_LOST
} vfy_fault_e;

class sam_wr_cfg;
  // host stream
  int blocks = 4;
  int gap_pct;
  int short_block = -1;
  int short_beats = 1000;
  int long_block = -1;
  int long_extra = 8;
  int keep_block = -1;
  int keep_beat = 17;

  // write channel
  wr_pace_e pace = WR_FREE;
  int stall_pct = 30;

  // verify head
  int vfy_delay = 300;
  int vfy_skew = 200;
  int flip_rows;
  int sync_rows;
  int malformed_rows;
  int lost_rows;
  int fault_first = 0;
  int fault_last = 1 << 30;
  int lost_last_block;
  bit tail_flip;
  int dead_track = -1;
  int ovf_block = -1;
  int ovf_rows = 65;
  int ovf_at[$];
  bit fault_rand;
  int vfy_jitter;
  int delay_block = -1;
  int delay_rows = 10;
  int delay_cycles = 3000;
  int discard_rows;
  int vfy_flag_pct;
  int rd_flag_pct;
  int flip_list[$];

  // registers, -1 keeps the reset value
  int retry = -1;
  int vfy_timeout = -1;
  int deadline = -1;
  int wr_block = -1;
  int wr_block_mid = -1;
  int jump_at[$];
  int jump_beat = 1000;

  // scenarios
  bit loopback;
  real lb_bsc;
  int lb_dead_track = -1;
  bit mode_test;
  bit rd_during_change;
  int reset_block = -1;
  int reset_beat = 1200;
  bit reset_in_burst;
  int edge_reset_cycles = 8;
  bit measure_cycles;
  bit measure_rate;
  int margin = 48;
  string expect_kind = "";

  // Actions at the last beat of row 255 of a block, which is held on wr until the action's cycle:
  // CTRL.FLUSH and resets as block:offset pairs, by the order in which blocks start since the test
  // began, and the write of MODE = read by its offset at the last block of a mode test. The offset is
  // the action's cycle less the cycle in which the beat is taken.
  int edge_flush[$];
  int edge_reset[$];
  int edge_mode = -100;

  function new();
    string text;
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("short_block=%d", short_block));
    void'($value$plusargs("short_beats=%d", short_beats));
    void'($value$plusargs("long_block=%d", long_block));
    void'($value$plusargs("long_extra=%d", long_extra));
    void'($value$plusargs("keep_block=%d", keep_block));
    void'($value$plusargs("keep_beat=%d", keep_beat));
    if ($value$plusargs("pace=%s", text)) begin
      case (text)
        "free": pace = WR_FREE;
        "random": pace = WR_RANDOM;
        "tape": pace = WR_TAPE;
        "toggle": pace = WR_TOGGLE;
        default: $fatal(1, "unknown write channel pace '%s'", text);
      endcase
    end
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("vfy_delay=%d", vfy_delay));
    void'($value$plusargs("vfy_skew=%d", vfy_skew));
    void'($value$plusargs("flip_rows=%d", flip_rows));
    void'($value$plusargs("sync_rows=%d", sync_rows));
    void'($value$plusargs("malformed_rows=%d", malformed_rows));
    void'($value$plusargs("lost_rows=%d", lost_rows));
    void'($value$plusargs("fault_first=%d", fault_first));
    void'($value$plusargs("fault_last=%d", fault_last));
    void'($value$plusargs("lost_last_block=%d", lost_last_block));
    tail_flip = $test$plusargs("tail_flip");
    void'($value$plusargs("wr_dead_track=%d", dead_track));
    void'($value$plusargs("ovf_block=%d", ovf_block));
    void'($value$plusargs("ovf_rows=%d", ovf_rows));
    if ($value$plusargs("ovf_at=%s", text)) sam_tb_cfg::parse_list(text, ovf_at);
    if (ovf_block >= 0) begin
      ovf_at.push_back(ovf_block);
      ovf_at.push_back(ovf_rows);
    end
    fault_rand = $test$plusargs("fault_rand");
    void'($value$plusargs("vfy_jitter=%d", vfy_jitter));
    void'($value$plusargs("delay_block=%d", delay_block));
    void'($value$plusargs("delay_rows=%d", delay_rows));
    void'($value$plusargs("delay_cycles=%d", delay_cycles));
    void'($value$plusargs("discard_rows=%d", discard_rows));
    void'($value$plusargs("retry=%d", retry));
    void'($value$plusargs("vfy_timeout=%d", vfy_timeout));
    void'($value$plusargs("deadline=%d", deadline));
    void'($value$plusargs("wr_block=%d", wr_block));
    void'($value$plusargs("wr_block_mid=%d", wr_block_mid));
    if ($value$plusargs("wr_jumps=%s", text)) sam_tb_cfg::parse_list(text, jump_at);
    void'($value$plusargs("jump_beat=%d", jump_beat));
    loopback = $test$plusargs("loopback");
    if ($value$plusargs("lb_bsc=%s", text)) lb_bsc = text.atoreal();
    void'($value$plusargs("lb_dead_track=%d", lb_dead_track));
    mode_test = $test$plusargs("mode_test");
    rd_during_change = $test$plusargs("rd_during_change");
    void'($value$plusargs("wr_reset_block=%d", reset_block));
    void'($value$plusargs("wr_reset_beat=%d", reset_beat));
    reset_in_burst = $test$plusargs("wr_reset_burst");
    measure_cycles = $test$plusargs("measure_cycles");
    measure_rate = $test$plusargs("measure_rate");
    void'($value$plusargs("vfy_flags=%d", vfy_flag_pct));
    void'($value$plusargs("rd_flags=%d", rd_flag_pct));
    if ($value$plusargs("flip_list=%s", text)) sam_tb_cfg::parse_list(text, flip_list);
    if ($value$plusargs("edge_flush=%s", text)) sam_tb_cfg::parse_list(text, edge_flush);
    if ($value$plusargs("edge_reset=%s", text)) sam_tb_cfg::parse_list(text, edge_reset);
    void'($value$plusargs("edge_mode=%d", edge_mode));
    void'($value$plusargs("wr_reset_cycles=%d", edge_reset_cycles));
    void'($value$plusargs("margin=%d", margin));
    void'($value$plusargs("expect=%s", expect_kind));
  endfunction

  // bad first copies of a burst block, 0 when it is none
  function int ovf_rows_of(int index);
    for (int i = 0; i + 1 < ovf_at.size(); i += 2) if (ovf_at[i] == index) return ovf_at[i+1];
    return 0;
  endfunction

  function int retry_value();
    return retry < 0 ? RETRY_DEFAULT : (retry == 0 ? 1 : retry);
  endfunction

  function int timeout_value();
    return vfy_timeout < 0 ? VFY_TIMEOUT_DEFAULT : (vfy_timeout < VFY_TIMEOUT_MIN ? VFY_TIMEOUT_MIN : vfy_timeout);
  endfunction

  function int deadline_value();
    return deadline < 0 ? DEADLINE_DEFAULT : deadline;
  endfunction

  function void show();
    $display("[0] write path: %0d host blocks, channel %s, verify delay %0d + skew %0d + jitter %0d, faults per block%s: %0d flipped, %0d sync, %0d malformed, %0d lost, dead track %0d",
             blocks, pace.name(), vfy_delay, vfy_skew, vfy_jitter, fault_rand ? string'(" (drawn up to)") : string'(""),
             flip_rows, sync_rows, malformed_rows, lost_rows, dead_track);
  endfunction
endclass
