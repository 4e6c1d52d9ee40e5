// APB4 registers

module sam_csr
  import sam_pkg::*;
#(
    parameter int COUNT_W = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic              [11:0] paddr,
    input  logic              [ 2:0] pprot,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic              [31:0] pwdata,
    input  logic              [ 3:0] pstrb,
    output logic                     pready,
    output logic              [31:0] prdata,
    output logic                     pslverr,
    output logic                     irq,
           sam_cfg_if.source         cfg,
           sam_stat_if.csr           stat,
           sam_dtd_if.monitor        dtd
);

  // register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_CAP = 12'h008;
  localparam logic [11:0] ADDR_DEADLINE = 12'h00C;
  localparam logic [11:0] ADDR_VOTE = 12'h010;
  localparam logic [11:0] ADDR_DTD_WINDOW = 12'h014;
  localparam logic [11:0] ADDR_DTD_THRESH = 12'h018;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h01C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [11:0] ADDR_STATUS = 12'h024;
  localparam logic [11:0] ADDR_BSQ_DATA0 = 12'h028;
  localparam logic [11:0] ADDR_BSQ_DATA1 = 12'h02C;
  localparam logic [11:0] ADDR_BSQ_DATA2 = 12'h030;
  localparam logic [11:0] ADDR_BSQ_DATA3 = 12'h034;
  localparam logic [11:0] ADDR_BSQ_POP = 12'h038;
  localparam logic [11:0] ADDR_DEAD_TRACKS = 12'h03C;
  localparam logic [11:0] ADDR_READ_COUNTERS = 12'h040;
  localparam logic [11:0] ADDR_WR_BLOCK = 12'h078;
  localparam logic [11:0] ADDR_RETRY = 12'h07C;
  localparam logic [11:0] ADDR_VFY_TIMEOUT = 12'h080;
  localparam logic [11:0] ADDR_HOLD = 12'h084;
  localparam logic [11:0] ADDR_WRITE_COUNTERS = 12'h088;
  localparam logic [11:0] ADDR_FLAG_LIMIT = 12'h0B0;
  localparam logic [11:0] ADDR_FLAG_COUNTERS = 12'h0B4;
  localparam logic [11:0] ADDR_RETAIN = 12'h0BC;
  localparam logic [11:0] ADDR_RETAIN_STATUS = 12'h0C0;
  localparam logic [11:0] ADDR_RETAIN_COUNTERS = 12'h0C4;
  localparam logic [11:0] ADDR_DECODE = 12'h0D4;
  localparam logic [11:0] ADDR_CNT_OVERLAP = 12'h0D8;
  localparam logic [11:0] ADDR_ACCUM = 12'h0DC;
  localparam logic [11:0] ADDR_ACC_COUNTERS = 12'h0E0;
  localparam logic [11:0] ADDR_END = 12'h0F4;

  localparam logic [31:0] ID_VALUE = 32'h53414D01;

  // CTRL fields
  localparam int CTRL_MODE = 0;
  localparam int CTRL_FLUSH = 8;
  localparam int CTRL_STATS_CLR = 9;
  localparam int CTRL_RETAIN_ARM = 10;
  localparam int CTRL_RETAIN_RELEASE = 11;

  // RETAIN_STATUS fields
  localparam int RETAIN_VALID = 0;
  localparam int RETAIN_ARMED = 1;
  localparam int RETAIN_COMBINING = 2;
  localparam int RETAIN_BLOCK_LSB = 16;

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

  // counters in address order, read counters first
  localparam int CNT_BLOCKS = 0;
  localparam int CNT_CLEAN = 1;
  localparam int CNT_FAILED = 2;
  localparam int CNT_EARLY = 3;
  localparam int CNT_DROPPED = 4;
  localparam int CNT_ROW_CORR = 5;
  localparam int CNT_COL_CORR = 6;
  localparam int CNT_LATE = 7;
  localparam int CNT_DUP = 8;
  localparam int CNT_MALFORMED = 9;
  localparam int CNT_BUF_READS = 10;
  localparam int CNT_SOLVER = 11;
  localparam int CNT_CHIEN = 12;
  localparam int CNT_QUEUE_OVF = 13;
  localparam int NUM_READ_COUNTERS = 14;
  localparam int CNT_WR_BLOCKS = 14;
  localparam int INC_W = 6;

  localparam int CNT_REWRITES = 15;
  localparam int CNT_VFY_BAD = 16;
  localparam int CNT_RWQ_OVF = 17;
  localparam int CNT_FULL_REWRITE = 18;
  localparam int CNT_VFY_DISCARD = 19;
  localparam int CNT_RD_DISCARD = 20;
  localparam int CNT_HOST_ERR = 21;
  localparam int CNT_STAGED = 22;
  localparam int CNT_REDECODED = 23;
  localparam int NUM_EVENT_COUNTERS = 24;

  localparam int CNT_FLAGGED = 24;
  localparam int CNT_FLAG_DROP = 25;
  localparam int NUM_AMOUNT_COUNTERS = 26;

  localparam int CNT_RETAINED = 26;
  localparam int CNT_COMBINED = 27;
  localparam int CNT_COMBINED_CLEAN = 28;
  localparam int CNT_RETAIN_FREED = 29;
  localparam int CNT_OVERLAP = 30;
  localparam int CNT_ACCUM = 31;
  localparam int CNT_ACC_FB_DISABLED = 32;
  localparam int CNT_ACC_FB_NONE = 33;
  localparam int CNT_ACC_FB_DUP = 34;
  localparam int CNT_ACC_FB_OVF = 35;
  localparam int NUM_COUNTERS = 36;
  localparam int NUM_PULSE_EVENTS = NUM_COUNTERS - NUM_AMOUNT_COUNTERS;

  // DECODE.CONTEXTS, 1 or 2
  localparam logic [1:0] CONTEXTS_DEFAULT = 2'd2;

  // widen the saturating sum to take a flag count into a narrow counter
  localparam int AMOUNT_W = FLAG_COUNT_W;
  localparam int SUM_W = ((COUNT_W > AMOUNT_W) ? COUNT_W : AMOUNT_W) + 1;

  // take FLAG_LIMIT as a byte, stored as at most FLAG_LIMIT_MAX
  localparam int FLAG_LIMIT_FIELD_W = 8;

  localparam int QUEUE_DEPTH = 16;
  localparam int QW = $clog2(QUEUE_DEPTH);

  // address of a counter
  function automatic logic [11:0] counter_addr(input int index);
    if (index < NUM_READ_COUNTERS) begin
      return ADDR_READ_COUNTERS + 12'(4 * index);
    end
    if (index < NUM_EVENT_COUNTERS) begin
      return ADDR_WRITE_COUNTERS + 12'(4 * (index - NUM_READ_COUNTERS));
    end
    if (index < NUM_AMOUNT_COUNTERS) begin
      return ADDR_FLAG_COUNTERS + 12'(4 * (index - NUM_EVENT_COUNTERS));
    end
    if (index == CNT_OVERLAP) begin
      return ADDR_CNT_OVERLAP;
    end
    if (index >= CNT_ACCUM) begin
      return ADDR_ACC_COUNTERS + 12'(4 * (index - CNT_ACCUM));
    end
    return ADDR_RETAIN_COUNTERS + 12'(4 * (index - NUM_AMOUNT_COUNTERS));
  endfunction

  // registers
  logic                         mode;
  logic                         mode_active;
  hcount_t                      cap;
  logic        [DEADLINE_W-1:0] deadline;
  logic        [           8:0] vote;
  logic        [     DTD_W-1:0] dtd_window;
  logic        [     DTD_W-1:0] dtd_dead;
  logic        [     DTD_W-1:0] dtd_live;
  logic        [  IRQ_BITS-1:0] irq_en;
  logic        [  IRQ_BITS-1:0] irq_status;
  retry_t                       retry;
  logic        [DEADLINE_W-1:0] vfy_timeout;
  logic        [DEADLINE_W-1:0] hold;
  flag_limit_t                  flag_limit;
  logic                         retain_enable;
  logic        [           1:0] contexts;
  logic                         accum_enable;
  logic        [   COUNT_W-1:0] counter       [      NUM_COUNTERS];

  // block-status queue
  logic        [         127:0] queue         [       QUEUE_DEPTH];
  logic        [        QW-1:0] queue_head;
  logic        [        QW-1:0] queue_tail;
  logic        [          QW:0] queue_level;
  logic        [         127:0] queue_top;
  logic        [         127:0] record;

  // access decode
  logic                         setup;
  logic                         access;
  logic                         bad_addr;
  logic                         write_en;
  logic        [          31:0] merged;
  logic                         ctrl_write;
  logic                         stats_clear;
  logic                         pop_select;
  logic                         pop;
  logic                         pop_done;
  logic                         record_valid;
  logic                         push;
  logic                         overflow;
  logic                         drop_rec;
  logic                         read_rec;
  logic                         paths_idle;
  logic        [           2:0] free_in_force;
  logic                         idle_in_force;
  logic        [  IRQ_BITS-1:0] irq_set;
  logic        [  IRQ_BITS-1:0] irq_clear;
  logic        [     INC_W-1:0] increment     [NUM_EVENT_COUNTERS];
  logic        [     INC_W-1:0] increment_q   [NUM_EVENT_COUNTERS];
  flag_count_t                  flagged_q;
  drop_count_t                  flag_drop_q;
  logic        [  AMOUNT_W-1:0] amount        [      NUM_COUNTERS];
  logic                         pulse_event   [  NUM_PULSE_EVENTS];
  logic                         pulse_event_q [  NUM_PULSE_EVENTS];
  logic        [          31:0] retain_status;
  logic        [          31:0] read_value;

  assign pready   = rst_n;
  assign setup    = psel && !penable;
  assign access   = psel && penable;
  assign bad_addr = (paddr >= ADDR_END) || (paddr[1:0] != 2'b00);
  assign write_en = access && pwrite && !bad_addr;

  // merge the strobed bytes into the register's current value
  function automatic logic [31:0] strobe_merge(input logic [31:0] current);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = pstrb[b] ? pwdata[8*b+:8] : current[8*b+:8];
    end
    return result;
  endfunction

  always_comb begin
    merged = '0;
    case (paddr)
      ADDR_CTRL:        merged = strobe_merge(32'(mode));
      ADDR_CAP:         merged = strobe_merge(32'(cap));
      ADDR_DEADLINE:    merged = strobe_merge(32'(deadline));
      ADDR_VOTE:        merged = strobe_merge(32'(vote));
      ADDR_DTD_WINDOW:  merged = strobe_merge(32'(dtd_window));
      ADDR_DTD_THRESH:  merged = strobe_merge({3'b000, dtd_live, 3'b000, dtd_dead});
      ADDR_IRQ_EN:      merged = strobe_merge(32'(irq_en));
      ADDR_WR_BLOCK:    merged = strobe_merge(32'(stat.wr_next_block));
      ADDR_RETRY:       merged = strobe_merge(32'(retry));
      ADDR_VFY_TIMEOUT: merged = strobe_merge(32'(vfy_timeout));
      ADDR_HOLD:        merged = strobe_merge(32'(hold));
      ADDR_FLAG_LIMIT:  merged = strobe_merge(32'(flag_limit));
      ADDR_RETAIN:      merged = strobe_merge(32'(retain_enable));
      ADDR_DECODE:      merged = strobe_merge(32'(contexts));
      ADDR_ACCUM:       merged = strobe_merge(32'(accum_enable));
      default:          merged = '0;
    endcase
  end

  assign ctrl_write  = write_en && (paddr == ADDR_CTRL) && pstrb[1];
  assign stats_clear = ctrl_write && pwdata[CTRL_STATS_CLR];

  // read-write registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode          <= 1'b0;
      cap           <= hcount_t'(CAP_DEFAULT);
      deadline      <= DEADLINE_W'(DEADLINE_DEFAULT);
      vote          <= 9'(VOTE_DEFAULT);
      dtd_window    <= DTD_W'(DTD_WINDOW_DEFAULT);
      dtd_dead      <= DTD_W'(DTD_DEAD_DEFAULT);
      dtd_live      <= DTD_W'(DTD_LIVE_DEFAULT);
      irq_en        <= '0;
      retry         <= retry_t'(RETRY_DEFAULT);
      vfy_timeout   <= DEADLINE_W'(VFY_TIMEOUT_DEFAULT);
      hold          <= DEADLINE_W'(HOLD_DEFAULT);
      flag_limit    <= flag_limit_t'(FLAG_LIMIT_DEFAULT);
      retain_enable <= 1'(RETAIN_ENABLE_DEFAULT);
      contexts      <= CONTEXTS_DEFAULT;
      accum_enable  <= 1'(ACCUM_ENABLE_DEFAULT);
    end else if (write_en) begin
      case (paddr)
        ADDR_CTRL: mode <= merged[CTRL_MODE];
        ADDR_CAP: cap <= (merged[HW-1:0] == '0) ? hcount_t'(1) : merged[HW-1:0];
        ADDR_DEADLINE: deadline <= merged[DEADLINE_W-1:0];
        ADDR_VOTE: vote <= (merged[8:0] == '0) ? 9'd1 : merged[8:0];
        ADDR_DTD_WINDOW: begin
          if (merged[DTD_W-1:0] == '0) begin
            dtd_window <= DTD_W'(1);
          end else if (merged[DTD_W-1:0] > DTD_W'(DTD_WINDOW_MAX)) begin
            dtd_window <= DTD_W'(DTD_WINDOW_MAX);
          end else begin
            dtd_window <= merged[DTD_W-1:0];
          end
        end
        ADDR_DTD_THRESH: begin
          dtd_dead <= merged[DTD_W-1:0];
          dtd_live <= merged[16+:DTD_W];
        end
        ADDR_IRQ_EN: irq_en <= merged[IRQ_BITS-1:0];
        ADDR_RETRY: retry <= (merged[RETRY_W-1:0] == '0) ? retry_t'(1) : merged[RETRY_W-1:0];
        ADDR_VFY_TIMEOUT: begin
          if (merged[DEADLINE_W-1:0] < DEADLINE_W'(VFY_TIMEOUT_MIN)) begin
            vfy_timeout <= DEADLINE_W'(VFY_TIMEOUT_MIN);
          end else begin
            vfy_timeout <= merged[DEADLINE_W-1:0];
          end
        end
        ADDR_HOLD: hold <= merged[DEADLINE_W-1:0];
        ADDR_FLAG_LIMIT: begin
          if (merged[FLAG_LIMIT_FIELD_W-1:0] > FLAG_LIMIT_FIELD_W'(FLAG_LIMIT_MAX)) begin
            flag_limit <= flag_limit_t'(FLAG_LIMIT_MAX);
          end else begin
            flag_limit <= merged[FLAG_LIMIT_W-1:0];
          end
        end
        ADDR_RETAIN: retain_enable <= merged[0];
        ADDR_ACCUM: accum_enable <= merged[0];
        ADDR_DECODE: begin
          if (merged[1:0] == 2'd0) begin
            contexts <= 2'd1;
          end else if (merged[1:0] == 2'd3) begin
            contexts <= 2'd2;
          end else begin
            contexts <= merged[1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // mode in force, changed only once the path it leaves is idle
  // Leaving read mode also waits for the retained slot to be released. IDLE counts that slot as
  // free, but the write path takes slots without asking the sequencer, so a slot still retained
  // when write mode starts could be written over and later combined.
  assign paths_idle = mode_active ? (stat.wr_idle && stat.enc_idle) :
      (stat.idle && stat.rd_idle && !stat.retain_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_active <= 1'b0;
    end else if ((mode != mode_active) && paths_idle) begin
      mode_active <= mode;
    end
  end

  // command pulses and the next written block number
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.flush          <= 1'b0;
      cfg.retain_arm     <= 1'b0;
      cfg.retain_release <= 1'b0;
      cfg.dtd_restart    <= 1'b0;
      cfg.wr_block_we    <= 1'b0;
      cfg.wr_block       <= '0;
    end else begin
      cfg.flush          <= ctrl_write && pwdata[CTRL_FLUSH];
      cfg.retain_arm     <= ctrl_write && pwdata[CTRL_RETAIN_ARM];
      cfg.retain_release <= ctrl_write && pwdata[CTRL_RETAIN_RELEASE];
      cfg.dtd_restart    <= write_en && ((paddr == ADDR_DTD_WINDOW) || (paddr == ADDR_DTD_THRESH));
      cfg.wr_block_we    <= write_en && (paddr == ADDR_WR_BLOCK) && (pstrb[1:0] != 2'b00);
      if (write_en && (paddr == ADDR_WR_BLOCK)) begin
        cfg.wr_block <= merged[15:0];
      end
    end
  end

  assign cfg.mode_write    = mode_active;
  assign cfg.mode_pending  = mode != mode_active;
  assign cfg.cap           = cap;
  assign cfg.deadline      = deadline;
  assign cfg.vote_thr      = vote;
  assign cfg.dtd_window    = dtd_window;
  assign cfg.dtd_dead_thr  = dtd_dead;
  assign cfg.dtd_live_thr  = dtd_live;
  assign cfg.retry_limit   = retry;
  assign cfg.vfy_timeout   = vfy_timeout;
  assign cfg.hold_cycles   = hold;
  assign cfg.flag_limit    = flag_limit;
  assign cfg.retain_enable = retain_enable;
  assign cfg.two_contexts  = contexts == 2'd2;
  assign cfg.accum_enable  = accum_enable;

  // free slots and idle of the mode in force
  assign free_in_force     = mode_active ? stat.wr_free_slots : stat.free_slots;
  assign idle_in_force     = mode_active ? stat.wr_idle : stat.idle;

  // decode a queue pop in the setup phase
  // A pop lets a record into a full queue, which loads a 128-bit entry, so the address compare
  // is kept out of the access cycle. PADDR and PWRITE hold through a transfer. Like the error
  // flag, the select is not held in reset and follows the bus in every cycle.
  always_ff @(posedge clk) begin
    pop_select <= setup && pwrite && (paddr == ADDR_BSQ_POP);
  end

  // block-status queue, fed by read and write records, a pop and a push in one cycle both take effect
  // Select the record by wrec_valid, because rec_valid already starts the read counters' adders and
  // cannot take the load of 128 mux selects as well.
  assign record_valid = stat.rec_valid || stat.wrec_valid;
  assign record       = stat.wrec_valid ? stat.wrec : stat.rec;
  assign pop          = access && pop_select;
  assign pop_done     = pop && (queue_level != '0);
  assign push         = record_valid && ((queue_level != (QW + 1)'(QUEUE_DEPTH)) || pop_done);
  assign overflow     = record_valid && !push;
  assign drop_rec     = stat.rec[DB_DROPPED];
  assign read_rec     = stat.rec_valid && !drop_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_level <= '0;
    end else begin
      if (push) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (pop_done) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_level <= queue_level + (QW + 1)'(push) - (QW + 1)'(pop_done);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue[queue_tail] <= record;
    end
  end

  assign queue_top = (queue_level != '0) ? queue[queue_head] : '0;

  // interrupt status, an event in the cycle of a clear leaves the bit set
  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_RECORD]       = push;
    irq_set[IRQ_QUEUE_OVF]    = overflow;
    irq_set[IRQ_DROPPED]      = stat.drop_block;
    irq_set[IRQ_PREEMPT]      = stat.preempt;
    irq_set[IRQ_DEADLINE]     = stat.deadline;
    irq_set[IRQ_ERASE_OFF]    = stat.erase_off;
    irq_set[IRQ_FAILED]       = stat.rec_valid && stat.rec[DB_FAILED];
    irq_set[IRQ_FULL_REWRITE] = stat.full_rewrite;
    irq_set[IRQ_HOST_ERR]     = stat.host_err;
    irq_set[IRQ_REDECODED]    = stat.redecoded;
  end

  // clear the bits of each strobed byte
  always_comb begin
    irq_clear = '0;
    if (write_en && (paddr == ADDR_IRQ_STATUS)) begin
      for (int i = 0; i < IRQ_BITS; i++) begin
        irq_clear[i] = pstrb[i/8] && pwdata[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status & irq_en);

  // counter increments
  always_comb begin
    for (int i = 0; i < NUM_EVENT_COUNTERS; i++) begin
      increment[i] = '0;
    end
    increment[CNT_BLOCKS] = INC_W'(read_rec);
    increment[CNT_CLEAN] = INC_W'(read_rec && stat.rec[DB_CLEAN]);
    increment[CNT_FAILED] = INC_W'(read_rec && stat.rec[DB_FAILED]);
    increment[CNT_EARLY] = INC_W'(read_rec && (stat.rec[DB_PREEMPT] || stat.rec[DB_DEADLINE]));
    increment[CNT_DROPPED] = INC_W'(stat.drop_block);
    increment[CNT_ROW_CORR] = INC_W'(stat.row_corr_num);
    increment[CNT_COL_CORR] = stat.col_corr_num;
    increment[CNT_LATE] = INC_W'(stat.late_row);
    increment[CNT_DUP] = INC_W'(stat.dup_row);
    increment[CNT_MALFORMED] = INC_W'(stat.malformed_row);
    increment[CNT_BUF_READS] = INC_W'(stat.buf_rd);
    increment[CNT_SOLVER] = INC_W'(stat.kes_active[0]) + INC_W'(stat.kes_active[1]);
    increment[CNT_CHIEN] = INC_W'(stat.chf_active);
    increment[CNT_QUEUE_OVF] = INC_W'(overflow);
    increment[CNT_WR_BLOCKS] = INC_W'(stat.wrec_valid);
    increment[CNT_REWRITES] = INC_W'(stat.rewrite_sent);
    increment[CNT_VFY_BAD] = INC_W'(stat.vfy_bad);
    increment[CNT_RWQ_OVF] = INC_W'(stat.rwq_ovf);
    increment[CNT_FULL_REWRITE] = INC_W'(stat.full_rewrite);
    increment[CNT_VFY_DISCARD] = INC_W'(stat.vfy_discard);
    increment[CNT_RD_DISCARD] = INC_W'(stat.rd_discard);
    increment[CNT_HOST_ERR] = INC_W'(stat.host_err);
    increment[CNT_STAGED] = INC_W'(stat.staged);
    increment[CNT_REDECODED] = INC_W'(stat.redecoded);
  end

  // retention and overlap events
  assign pulse_event[CNT_RETAINED-NUM_AMOUNT_COUNTERS] = stat.retained;
  assign pulse_event[CNT_COMBINED-NUM_AMOUNT_COUNTERS] = stat.combined;
  assign pulse_event[CNT_COMBINED_CLEAN-NUM_AMOUNT_COUNTERS] = stat.combined_clean;
  assign pulse_event[CNT_RETAIN_FREED-NUM_AMOUNT_COUNTERS] = stat.retain_released;
  assign pulse_event[CNT_OVERLAP-NUM_AMOUNT_COUNTERS] = stat.overlap;

  // accumulated blocks and fallbacks
  assign pulse_event[CNT_ACCUM-NUM_AMOUNT_COUNTERS] = read_rec && stat.rec[DB_ACCUMULATED];
  assign pulse_event[CNT_ACC_FB_DISABLED-NUM_AMOUNT_COUNTERS] = stat.acc_fb_disabled;
  assign pulse_event[CNT_ACC_FB_NONE-NUM_AMOUNT_COUNTERS] = stat.acc_fb_none;
  assign pulse_event[CNT_ACC_FB_DUP-NUM_AMOUNT_COUNTERS] = stat.acc_fb_dup;
  assign pulse_event[CNT_ACC_FB_OVF-NUM_AMOUNT_COUNTERS] = stat.acc_fb_ovf;

  // count every event one cycle late
  // The events come from distant units and the queue overflow depends on a
  // BSQ_POP decoded from paddr in the same cycle, so none of them has time
  // left for a counter's adder behind it.
  always_ff @(posedge clk) begin
    if (!rst_n || stats_clear) begin
      for (int i = 0; i < NUM_EVENT_COUNTERS; i++) begin
        increment_q[i] <= '0;
      end
      flagged_q   <= '0;
      flag_drop_q <= '0;
      for (int i = 0; i < NUM_PULSE_EVENTS; i++) begin
        pulse_event_q[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < NUM_EVENT_COUNTERS; i++) begin
        increment_q[i] <= increment[i];
      end
      flagged_q   <= read_rec ? stat.rec[DB_FLAGGED_LSB+:FLAG_COUNT_W] : '0;
      flag_drop_q <= read_rec ? stat.rec_drop_cols : '0;
      for (int i = 0; i < NUM_PULSE_EVENTS; i++) begin
        pulse_event_q[i] <= pulse_event[i];
      end
    end
  end

  // gather the amounts to add
  always_comb begin
    for (int i = 0; i < NUM_EVENT_COUNTERS; i++) begin
      amount[i] = AMOUNT_W'(increment_q[i]);
    end
    amount[CNT_FLAGGED]   = AMOUNT_W'(flagged_q);
    amount[CNT_FLAG_DROP] = AMOUNT_W'(flag_drop_q);
    for (int i = NUM_AMOUNT_COUNTERS; i < NUM_COUNTERS; i++) begin
      amount[i] = AMOUNT_W'(pulse_event_q[i-NUM_AMOUNT_COUNTERS]);
    end
  end

  // saturating counters, a clear wins over an event in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n || stats_clear) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        logic [SUM_W-1:0] sum;
        sum = SUM_W'(counter[i]) + SUM_W'(amount[i]);
        counter[i] <= (sum[SUM_W-1:COUNT_W] != '0) ? '1 : sum[COUNT_W-1:0];
      end
    end
  end

  // retention status, block number zero while nothing is retained
  always_comb begin
    retain_status = '0;
    retain_status[RETAIN_VALID] = stat.retain_valid;
    retain_status[RETAIN_ARMED] = stat.retain_armed;
    retain_status[RETAIN_COMBINING] = stat.retain_combining;
    retain_status[RETAIN_BLOCK_LSB+:$bits(blk_t)] = stat.retain_valid ? stat.retain_block : '0;
  end

  // read mux, write-only offsets read as zero
  // WR_BLOCK returns a written number while its strobe is still on its way, because the write path
  // takes it one cycle after the access phase and a read may follow the write without a gap.
  always_comb begin
    read_value = '0;
    case (paddr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_CTRL: read_value = 32'(mode);
      ADDR_CAP: read_value = 32'(cap);
      ADDR_DEADLINE: read_value = 32'(deadline);
      ADDR_VOTE: read_value = 32'(vote);
      ADDR_DTD_WINDOW: read_value = 32'(dtd_window);
      ADDR_DTD_THRESH: read_value = {3'b000, dtd_live, 3'b000, dtd_dead};
      ADDR_IRQ_EN: read_value = 32'(irq_en);
      ADDR_IRQ_STATUS: read_value = 32'(irq_status);
      ADDR_STATUS:
      read_value = {
        14'b0, stat.ctx_busy, 3'b000, queue_level, 3'b000, mode_active, idle_in_force, free_in_force
      };
      ADDR_BSQ_DATA0: read_value = queue_top[31:0];
      ADDR_BSQ_DATA1: read_value = queue_top[63:32];
      ADDR_BSQ_DATA2: read_value = queue_top[95:64];
      ADDR_BSQ_DATA3: read_value = queue_top[127:96];
      ADDR_DEAD_TRACKS: read_value = dtd.dead;
      ADDR_WR_BLOCK: read_value = 32'(cfg.wr_block_we ? cfg.wr_block : stat.wr_next_block);
      ADDR_RETRY: read_value = 32'(retry);
      ADDR_VFY_TIMEOUT: read_value = 32'(vfy_timeout);
      ADDR_HOLD: read_value = 32'(hold);
      ADDR_FLAG_LIMIT: read_value = 32'(flag_limit);
      ADDR_RETAIN: read_value = 32'(retain_enable);
      ADDR_RETAIN_STATUS: read_value = retain_status;
      ADDR_DECODE: read_value = 32'(contexts);
      ADDR_ACCUM: read_value = 32'(accum_enable);
      default: ;
    endcase

    // Merge the counters as an AND-OR of one-hot selects, not a chain of compares, to keep the
    // setup-phase capture short. Their offsets are not case labels above, so at most one hits.
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_value[COUNT_W-1:0] |= {COUNT_W{paddr == counter_addr(i)}} & counter[i];
    end
  end

  // capture the read data and the error in the setup phase
  // Neither register is held in reset, so that a setup phase in the last reset cycle is answered in
  // the first cycle after it. The data reloads in every setup phase and the error in every cycle,
  // so neither keeps control state.
  always_ff @(posedge clk) begin
    if (setup) begin
      prdata <= (pwrite || bad_addr) ? '0 : read_value;
    end
    pslverr <= setup && bad_addr;
  end

  logic unused_apb;
  assign unused_apb = ^pprot;

endmodule
