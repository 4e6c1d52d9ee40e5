// Samarinda-ECC shared definitions

package sam_pkg;

  import sam_gf_tables_pkg::*;

  // block geometry
  localparam int NUM_ROWS = 256;
  localparam int NUM_DATA_ROWS = 224;
  localparam int EXT_ROW = 255;
  localparam int NUM_COLS = 175;
  localparam int NUM_DATA_COLS = 173;
  localparam int SLICE_COLS = 16;
  localparam int NUM_SLICES = 11;
  localparam int BEATS_PER_ROW = NUM_SLICES;
  localparam int LAST_BEAT_BYTES = NUM_COLS - (NUM_SLICES - 1) * SLICE_COLS;
  localparam int NUM_TRACKS = 32;
  localparam int ROWS_PER_TRACK = NUM_ROWS / NUM_TRACKS;
  localparam int NUM_SLOTS = 6;
  localparam int NUM_BANKS = 3;
  localparam int NUM_CTX = 2;
  localparam int NUM_CSYN = 32;
  localparam int MAX_ERASURES = 32;
  localparam int MAX_DEAD_TRACKS = 4;
  localparam int USER_BYTES = NUM_DATA_ROWS * NUM_DATA_COLS;
  localparam int HOST_BEATS = USER_BYTES / 16;
  localparam int BLOCK_WORDS = NUM_ROWS * NUM_SLICES;

  // timing figures
  localparam int BLOCK_PERIOD = 17440;
  localparam int BUF_RD_LAT = 2;
  localparam int RST_RD_LAT = 2;

  // register defaults
  localparam int CAP_DEFAULT = 350;
  localparam int VOTE_DEFAULT = 33;
  localparam int DEADLINE_DEFAULT = 29_000;
  localparam int DTD_WINDOW_DEFAULT = 32;
  localparam int DTD_DEAD_DEFAULT = 0;
  localparam int DTD_LIVE_DEFAULT = 4;
  localparam int DTD_WINDOW_MAX = 4096;
  localparam int LATE_WINDOW = 4;
  localparam int RETRY_DEFAULT = 3;
  localparam int VFY_TIMEOUT_DEFAULT = BLOCK_PERIOD / 2;
  localparam int VFY_TIMEOUT_MIN = 4096;
  localparam int HOLD_DEFAULT = 2 * BLOCK_PERIOD;

  // write path and rewritten rows
  localparam int RWQ_DEPTH = 64;
  localparam int STAGE_ROWS = 64;
  localparam int STAGE_RD_LAT = 2;
  localparam int RETRY_W = 4;
  localparam int WCOUNT_W = 10;

  // byte flags of the read detector
  localparam int FLAG_LIMIT_W = 5;
  localparam int FLAG_LIMIT_DEFAULT = 30;
  localparam int FLAG_LIMIT_MAX = 31;
  localparam int FLAG_COUNT_W = 16;
  localparam int DROP_COUNT_W = 8;
  localparam int RFLAG_RD_LAT = 2;

  // row flag store, one 32-bit word for slices 2k and 2k+1 of a row, padded to the macro width
  localparam int FLAG_WORDS = (NUM_SLICES + 1) / 2;
  localparam int FLAG_WORD_W = 2 * SLICE_COLS;
  localparam int FLAG_RAM_W = 39;
  localparam int FLAG_RAM_DEPTH = 2048;

  // combining two reads of one block
  localparam int TAKEN_W = 9;
  localparam int RETAIN_ENABLE_DEFAULT = 1;

  // C2 syndromes accumulated at ingest
  localparam int NUM_ACC = 2;
  localparam int ACC_STAGE_ROWS = 8;
  localparam int ACCUM_ENABLE_DEFAULT = 1;

  // widths
  localparam int HW = 10;
  localparam int PPW = 6;
  localparam int DEADLINE_W = 24;
  localparam int DTD_W = 13;
  localparam int EPS_W = 9;

  typedef logic [7:0] gf_t;
  typedef logic [7:0] row_t;
  typedef logic [7:0] col_t;
  typedef logic [3:0] slice_t;
  typedef logic [3:0] lane_t;
  typedef logic [2:0] slot_t;
  typedef logic [1:0] bank_t;
  typedef logic ctx_t;
  typedef logic acc_t;
  typedef logic [4:0] track_t;
  typedef logic [15:0] blk_t;
  typedef logic [127:0] word_t;
  typedef logic [HW-1:0] hcount_t;
  typedef logic [5:0] len_t;
  typedef logic [EPS_W-1:0] eps_t;
  typedef logic [$clog2(STAGE_ROWS)-1:0] stage_idx_t;
  typedef logic [RETRY_W-1:0] retry_t;
  typedef logic [WCOUNT_W-1:0] wcount_t;

  typedef gf_t [NUM_CSYN-1:0] csyn_vec_t;
  typedef gf_t [NUM_CSYN:0] lambda_t;
  typedef gf_t [NUM_CSYN-1:0] omega_t;
  typedef row_t [MAX_ERASURES-1:0] erase_list_t;
  typedef logic [NUM_ROWS-1:0] row_map_t;
  typedef logic [NUM_COLS-1:0] col_map_t;
  typedef logic [NUM_TRACKS-1:0] track_map_t;
  typedef logic [SLICE_COLS-1:0] lane_map_t;
  typedef logic [NUM_COLS-1:0] row_flags_t;
  typedef logic [FLAG_LIMIT_W-1:0] flag_limit_t;
  typedef logic [FLAG_COUNT_W-1:0] flag_count_t;
  typedef logic [DROP_COUNT_W-1:0] drop_count_t;
  typedef logic [FLAG_WORD_W-1:0] flag_word_t;
  typedef logic [2:0] flag_idx_t;
  typedef logic [TAKEN_W-1:0] taken_count_t;
  typedef logic [NUM_BANKS-1:0] bank_sel_t;

  // AXI4-Stream TUSER layout of the read, verify and write ports. The read and verify
  // ports carry the byte flags above the row fields
  localparam int TUSER_W = 30;
  localparam int TU_TRACK_LSB = 0;
  localparam int TU_ROW_LSB = 5;
  localparam int TU_BLOCK_LSB = 13;
  localparam int TU_FLAG_BIT = 29;
  localparam int TU_BYTE_FLAG_LSB = TUSER_W;
  localparam int RD_TUSER_W = TUSER_W + SLICE_COLS;

  // row solve modes
  typedef enum logic [1:0] {
    ROW_SOLVE = 2'd0,
    ROW_VOTE  = 2'd1,
    ROW_FORCE = 2'd2,
    ROW_STALL = 2'd3
  } row_mode_e;

  // status descriptor, 16 beats of 64 bits
  localparam int DESC_BEATS = 16;
  localparam int DESC_W = DESC_BEATS * 64;
  localparam int DB_BLOCK_LSB = 0;
  localparam int DB_CLEAN = 16;
  localparam int DB_FAILED = 17;
  localparam int DB_CAP = 18;
  localparam int DB_PREEMPT = 19;
  localparam int DB_DEADLINE = 20;
  localparam int DB_REREAD = 21;
  localparam int DB_DROPPED = 22;
  localparam int DB_ERASE_OFF = 23;
  localparam int DB_UNDECODED = 24;
  localparam int DB_REDECODED = 25;
  localparam int DB_WRITE = 26;
  localparam int DB_RETAINED = 27;
  localparam int DB_COMBINED = 28;
  localparam int DB_ACCUMULATED = 29;
  localparam int DB_H_LSB = 32;
  localparam int DB_PP_LSB = 42;
  localparam int DB_COUNT_LSB = 48;
  localparam int DB_FLAGGED_LSB = 48;
  localparam int DB_MASK_LSB = 64;
  localparam int DB_EPS_LSB = 96;
  localparam int DB_MISSING_LSB = 112;
  localparam int DB_REPLACED_LSB = 121;
  localparam int DB_ROW_FAIL_LSB = 2 * 64;
  localparam int DB_COL_FAIL_LSB = 6 * 64;
  localparam int DB_DROP_COLS_LSB = 8 * 64 + 48;
  localparam int DB_COL_ANCHOR_LSB = 9 * 64;
  localparam int DB_TAKEN_LSB = 11 * 64 + 48;
  localparam int DB_ROW_EXACT_LSB = 12 * 64;

  // write descriptor, same 16 beats, DB_WRITE set
  localparam int WB_DONE = 16;
  localparam int WB_FULL_REWRITE = 17;
  localparam int WB_OVERFLOW = 18;
  localparam int WB_RETRY = 19;
  localparam int WB_DEADLINE = 20;
  localparam int WB_HOST_SHORT = 21;
  localparam int WB_HOST_LONG = 22;
  localparam int WB_HOST_KEEP = 23;
  localparam int WB_REWRITES_LSB = 32;
  localparam int WB_VFY_BAD_LSB = 48;
  localparam int WB_VERIFIED_LSB = 2 * 64;

  // host framing flags of a written block
  typedef struct packed {
    logic keep;
    logic long_block;
    logic short_block;
  } host_flags_t;

  typedef logic [DESC_W-1:0] desc_t;

  // column order of a full column pass, slice-interleaved
  function automatic col_t col_of_visit(input int visit);
    int lane;
    int slice;
    lane  = visit / NUM_SLICES;
    slice = visit % NUM_SLICES;
    if (slice * SLICE_COLS + lane >= NUM_COLS) begin
      return col_t'(0);
    end
    return col_t'(slice * SLICE_COLS + lane);
  endfunction

  // A bank number has codes past the last bank, so per-bank values are selected by compare,
  // through one select line per bank. A code past the last bank selects none.
  function automatic bank_sel_t bank_select(input bank_t bank);
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_select[b] = (bank == bank_t'(b));
    end
  endfunction

  // GF(2^8) arithmetic
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    logic [14:0] product;
    product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        product = product ^ (15'(a) << i);
      end
    end
    for (int i = 14; i >= 8; i--) begin
      if (product[i]) begin
        product = product ^ (15'h11d << (i - 8));
      end
    end
    return product[7:0];
  endfunction

  function automatic gf_t gf_exp(input logic [7:0] power);
    return GF_EXP[power];
  endfunction

  function automatic logic [7:0] gf_log(input gf_t value);
    return GF_LOG[value];
  endfunction

  function automatic gf_t gf_inv(input gf_t value);
    return GF_INV[value];
  endfunction

  // power of alpha, reduced mod 255
  function automatic gf_t gf_pow(input int power);
    int reduced;
    reduced = power % 255;
    if (reduced < 0) begin
      reduced += 255;
    end
    return GF_EXP[reduced];
  endfunction

  // locator exponents
  function automatic int row_loc_exp(input int row);
    return 254 - row;
  endfunction

  function automatic int col_loc_exp(input int col);
    return 174 - col;
  endfunction

  // binary-image filter, true when at most two bits are set
  function automatic logic bit_weight_le2(input gf_t value);
    logic [3:0] ones;
    ones = '0;
    for (int i = 0; i < 8; i++) begin
      ones = ones + {3'b000, value[i]};
    end
    return ones <= 4'd2;
  endfunction

endpackage
