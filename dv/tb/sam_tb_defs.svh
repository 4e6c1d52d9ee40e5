// Testbench constants, shared state and reporting

// register offsets
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_CTRL = 12'h004;
localparam logic [11:0] REG_CAP = 12'h008;
localparam logic [11:0] REG_DEADLINE = 12'h00C;
localparam logic [11:0] REG_VOTE = 12'h010;
localparam logic [11:0] REG_DTD_WINDOW = 12'h014;
localparam logic [11:0] REG_DTD_THRESH = 12'h018;
localparam logic [11:0] REG_IRQ_EN = 12'h01C;
localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
localparam logic [11:0] REG_STATUS = 12'h024;
localparam logic [11:0] REG_BSQ_DATA0 = 12'h028;
localparam logic [11:0] REG_BSQ_POP = 12'h038;
localparam logic [11:0] REG_DEAD_TRACKS = 12'h03C;
localparam logic [11:0] REG_CNT_BLOCKS = 12'h040;
localparam logic [11:0] REG_CNT_CLEAN = 12'h044;
localparam logic [11:0] REG_CNT_FAILED = 12'h048;
localparam logic [11:0] REG_CNT_EARLY = 12'h04C;
localparam logic [11:0] REG_CNT_DROPPED = 12'h050;
localparam logic [11:0] REG_CNT_ROW_CORR = 12'h054;
localparam logic [11:0] REG_CNT_COL_CORR = 12'h058;
localparam logic [11:0] REG_CNT_LATE = 12'h05C;
localparam logic [11:0] REG_CNT_DUP = 12'h060;
localparam logic [11:0] REG_CNT_MALFORMED = 12'h064;
localparam logic [11:0] REG_CNT_BUF_READS = 12'h068;
localparam logic [11:0] REG_CNT_SOLVER = 12'h06C;
localparam logic [11:0] REG_CNT_CHIEN = 12'h070;
localparam logic [11:0] REG_CNT_QUEUE_OVF = 12'h074;
localparam logic [11:0] REG_WR_BLOCK = 12'h078;
localparam logic [11:0] REG_RETRY = 12'h07C;
localparam logic [11:0] REG_VFY_TIMEOUT = 12'h080;
localparam logic [11:0] REG_HOLD = 12'h084;
localparam logic [11:0] REG_CNT_WR_BLOCKS = 12'h088;
localparam logic [11:0] REG_CNT_RD_DISCARD = 12'h0A0;
localparam logic [11:0] REG_CNT_STAGED = 12'h0A8;
localparam logic [11:0] REG_CNT_REDECODED = 12'h0AC;
localparam logic [11:0] REG_FLAG_LIMIT = 12'h0B0;
localparam logic [11:0] REG_CNT_FLAGGED = 12'h0B4;
localparam logic [11:0] REG_CNT_FLAG_DROP = 12'h0B8;
localparam logic [11:0] REG_RETAIN = 12'h0BC;
localparam logic [11:0] REG_RETAIN_STATUS = 12'h0C0;
localparam logic [11:0] REG_CNT_RETAINED = 12'h0C4;
localparam logic [11:0] REG_CNT_COMBINED = 12'h0C8;
localparam logic [11:0] REG_CNT_COMBINED_CLEAN = 12'h0CC;
localparam logic [11:0] REG_CNT_RETAIN_FREED = 12'h0D0;
localparam logic [11:0] REG_DECODE = 12'h0D4;
localparam logic [11:0] REG_CNT_OVERLAP = 12'h0D8;
localparam logic [11:0] REG_ACCUM = 12'h0DC;
localparam logic [11:0] REG_CNT_ACCUM = 12'h0E0;
localparam logic [11:0] REG_CNT_ACC_FB_DISABLED = 12'h0E4;
localparam logic [11:0] REG_CNT_ACC_FB_NONE = 12'h0E8;
localparam logic [11:0] REG_CNT_ACC_FB_DUP = 12'h0EC;
localparam logic [11:0] REG_CNT_ACC_FB_OVF = 12'h0F0;
localparam logic [11:0] REG_END = 12'h0F4;

// CTRL command bits
localparam int CTRL_FLUSH_BIT = 8;
localparam int CTRL_STATS_CLR_BIT = 9;
localparam int CTRL_RETAIN_ARM_BIT = 10;
localparam int CTRL_RETAIN_RELEASE_BIT = 11;

localparam logic [31:0] ID_VALUE = 32'h5341_4D01;
localparam int BSQ_DEPTH = 16;

// DECODE and the context bits of STATUS
localparam int DECODE_CONTEXTS_DEFAULT = 2;
localparam int STATUS_CTX_BUSY_LSB = 16;

// IRQ_STATUS bits
localparam int IRQ_RECORD = 0;
localparam int IRQ_QUEUE_OVF = 1;
localparam int IRQ_DROPPED = 2;
localparam int IRQ_PREEMPT = 3;
localparam int IRQ_DEADLINE = 4;
localparam int IRQ_ERASE_OFF = 5;
localparam int IRQ_FAILED = 6;
localparam int IRQ_FULL_REWRITE = 7;
localparam int IRQ_HOST_ERR = 8;
localparam int IRQ_REDECODED = 9;
localparam int IRQ_BITS = 10;

// how a block ended, for the cover points
localparam int END_CONVERGED = 0;
localparam int END_CAP = 1;
localparam int END_PREEMPT = 2;
localparam int END_DEADLINE = 3;
localparam int END_UNDECODED = 4;
localparam int END_DROPPED = 5;

// erasure choices of a solver's front stage, the first three as the model's SM_FLAG_* cases
localparam int FRONT_NONE = -1;
localparam int FRONT_BELOW = 0;
localparam int FRONT_AT = 1;
localparam int FRONT_ABOVE = 2;
localparam int FRONT_INSIDE = 3;
localparam int FRONT_EXTENSION = 4;
localparam int FRONT_DROPPED = 5;
localparam int FRONT_CHOICES = 6;

// moments of the syndrome invariant check
localparam int SYN_CHECK_COLUMN = 0;
localparam int SYN_CHECK_ROW = 1;
localparam int SYN_CHECK_END = 2;

// cycles within which STATUS counts a slot as free after its descriptor was sent
localparam int SENT_STATUS_LAG = 4;

// buffer words of a block
localparam int DRAIN_WORDS = NUM_DATA_ROWS * NUM_SLICES;
localparam int CLEAN_BUF_READS = BLOCK_WORDS + DRAIN_WORDS;

// how a generated row leaves the read detector
typedef enum int {
  FORM_WELL,
  FORM_BAD_KEEP,
  FORM_SHORT,
  FORM_LONG,
  FORM_BAD_TRACK,
  FORM_TUSER_CHANGE
} row_form_e;

// byte flags of a row, one bit per column
typedef logic [NUM_COLS-1:0] flag_map_t;

// cycle count since time zero, advanced by the testbench top
longint unsigned cycle_now;

function automatic int popcount256(input logic [255:0] map);
  int count;
  count = 0;
  for (int i = 0; i < 256; i++) begin
    count += int'(map[i]);
  end
  return count;
endfunction

function automatic int signed_delta(input int unsigned a, input int unsigned b);
  logic signed [15:0] delta;
  delta = 16'(a - b);
  return int'(delta);
endfunction

// test verdicts
class sam_report;
  static int passed;
  static int failed;
  static int printed;
  static int print_limit = 60;

  static function void pass(string what);
    passed++;
  endfunction

  static function void fail(string what);
    failed++;
    if (printed < print_limit) begin
      $display("[%0d] FAIL %s", cycle_now, what);
      printed++;
    end else if (printed == print_limit) begin
      $display("[%0d] further failures not printed", cycle_now);
      printed++;
    end
  endfunction

  static function void check(bit ok, string what);
    if (ok) pass(what);
    else fail(what);
  endfunction

  static function void note(string what);
    $display("[%0d] %s", cycle_now, what);
  endfunction

  static function void figure(string what);
    $display("[%0d] figure: %s", cycle_now, what);
  endfunction
endclass
