// Register block testbench

module tb;
  import sam_pkg::*;
  import sam_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SHORT_W = 8;
  localparam int NUM_COUNTERS = 36;
  localparam int NUM_READ_COUNTERS = 14;
  localparam int NUM_EVENT_COUNTERS = 24;
  localparam int NUM_AMOUNT_COUNTERS = 26;
  localparam int NUM_REGS = 61;
  localparam int NUM_IRQ = 10;
  localparam logic [31:0] IRQ_ALL = 32'h3ff;

  // register offsets the cases name
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_IRQ_EN = 12'h01C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h020;
  localparam logic [11:0] A_STATUS = 12'h024;
  localparam logic [11:0] A_BSQ_DATA0 = 12'h028;
  localparam logic [11:0] A_BSQ_DATA1 = 12'h02C;
  localparam logic [11:0] A_BSQ_POP = 12'h038;
  localparam logic [11:0] A_CNT_BLOCKS = 12'h040;
  localparam logic [11:0] A_WR_BLOCK = 12'h078;
  localparam logic [11:0] A_RETRY = 12'h07C;
  localparam logic [11:0] A_VFY_TIMEOUT = 12'h080;
  localparam logic [11:0] A_HOLD = 12'h084;
  localparam logic [11:0] A_CNT_WR_BLOCKS = 12'h088;
  localparam logic [11:0] A_FLAG_LIMIT = 12'h0B0;
  localparam logic [11:0] A_CNT_FLAGGED = 12'h0B4;
  localparam logic [11:0] A_CNT_FLAG_DROP = 12'h0B8;
  localparam logic [11:0] A_RETAIN = 12'h0BC;
  localparam logic [11:0] A_RETAIN_STATUS = 12'h0C0;
  localparam logic [11:0] A_CNT_RETAINED = 12'h0C4;
  localparam logic [11:0] A_CNT_COMBINED = 12'h0C8;
  localparam logic [11:0] A_CNT_COMBINED_CLEAN = 12'h0CC;
  localparam logic [11:0] A_CNT_RETAIN_FREED = 12'h0D0;
  localparam logic [11:0] A_DECODE = 12'h0D4;
  localparam logic [11:0] A_CNT_OVERLAP = 12'h0D8;
  localparam logic [11:0] A_ACCUM = 12'h0DC;
  localparam logic [11:0] A_CNT_ACCUM = 12'h0E0;
  localparam logic [11:0] A_CNT_ACC_FB_DISABLED = 12'h0E4;
  localparam logic [11:0] A_CNT_ACC_FB_NONE = 12'h0E8;
  localparam logic [11:0] A_CNT_ACC_FB_DUP = 12'h0EC;
  localparam logic [11:0] A_CNT_ACC_FB_OVF = 12'h0F0;
  localparam logic [11:0] A_END = 12'h0F4;

  // CTRL command bits
  localparam logic [31:0] CTRL_FLUSH = 32'h100;
  localparam logic [31:0] CTRL_STATS_CLR = 32'h200;
  localparam logic [31:0] CTRL_RETAIN_ARM = 32'h400;
  localparam logic [31:0] CTRL_RETAIN_RELEASE = 32'h800;

  // counter indices past the read counters
  localparam int C_QUEUE_OVF = 13;
  localparam int C_WR_BLOCKS = 14;
  localparam int C_REWRITES = 15;
  localparam int C_VFY_BAD = 16;
  localparam int C_RWQ_OVF = 17;
  localparam int C_FULL_REWRITE = 18;
  localparam int C_VFY_DISCARD = 19;
  localparam int C_RD_DISCARD = 20;
  localparam int C_HOST_ERR = 21;
  localparam int C_STAGED = 22;
  localparam int C_REDECODED = 23;
  localparam int C_FLAGGED = 24;
  localparam int C_FLAG_DROP = 25;
  localparam int C_RETAINED = 26;
  localparam int C_COMBINED = 27;
  localparam int C_COMBINED_CLEAN = 28;
  localparam int C_RETAIN_FREED = 29;
  localparam int C_OVERLAP = 30;
  localparam int C_ACCUM = 31;
  localparam int C_ACC_FB_DISABLED = 32;
  localparam int C_ACC_FB_NONE = 33;
  localparam int C_ACC_FB_DUP = 34;
  localparam int C_ACC_FB_OVF = 35;

  // model_reg index of DECODE
  localparam int R_DECODE = 53;
  localparam int R_ACCUM = 55;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [11:0] paddr;
  logic [ 2:0] pprot;
  logic        psel;
  logic        psel_short;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;
  logic        pready_short;
  logic [31:0] prdata_short;
  logic        pslverr_short;
  logic        irq_short;

  sam_cfg_if cfg ();
  sam_cfg_if cfg_short ();
  sam_stat_if stat ();
  sam_dtd_if dtd ();

  sam_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .pprot(pprot),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg.source),
      .stat(stat.csr),
      .dtd(dtd.monitor)
  );

  // narrow counters reach saturation within a short run
  sam_csr #(
      .COUNT_W(SHORT_W)
  ) dut_short (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .pprot(pprot),
      .psel(psel_short),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready_short),
      .prdata(prdata_short),
      .pslverr(pslverr_short),
      .irq(irq_short),
      .cfg(cfg_short.source),
      .stat(stat.csr),
      .dtd(dtd.monitor)
  );

  // the next written block number, as the formatter keeps it
  always @(posedge clk) begin
    if (!rst_n) stat.wr_next_block <= '0;
    else if (cfg.wr_block_we) stat.wr_next_block <= cfg.wr_block;
  end

  // reference register model
  logic [31:0] model_reg[NUM_REGS];
  longint model_count[NUM_COUNTERS];
  logic [127:0] model_queue[$];
  int flush_pulses = 0;
  int restart_pulses = 0;
  int wr_block_pulses = 0;
  int arm_pulses = 0;
  int release_pulses = 0;

  function automatic int reg_index(logic [11:0] addr);
    return int'(addr >> 2);
  endfunction

  function automatic bit is_counter(logic [11:0] addr);
    return (addr >= 12'h040 && addr < A_WR_BLOCK) ||
        (addr >= A_CNT_WR_BLOCKS && addr < A_FLAG_LIMIT) ||
        (addr >= A_CNT_FLAGGED && addr < A_RETAIN) || (addr >= A_CNT_RETAINED && addr < A_DECODE) ||
        addr == A_CNT_OVERLAP || (addr >= A_CNT_ACCUM && addr < A_END);
  endfunction

  function automatic int counter_index(logic [11:0] addr);
    if (addr < A_WR_BLOCK) return int'((addr - 12'h040) >> 2);
    if (addr < A_FLAG_LIMIT) return NUM_READ_COUNTERS + int'((addr - A_CNT_WR_BLOCKS) >> 2);
    if (addr < A_RETAIN) return NUM_EVENT_COUNTERS + int'((addr - A_CNT_FLAGGED) >> 2);
    if (addr == A_CNT_OVERLAP) return C_OVERLAP;
    if (addr >= A_CNT_ACCUM) return C_ACCUM + int'((addr - A_CNT_ACCUM) >> 2);
    return NUM_AMOUNT_COUNTERS + int'((addr - A_CNT_RETAINED) >> 2);
  endfunction

  function automatic logic [11:0] counter_addr(int index);
    if (index < NUM_READ_COUNTERS) return 12'(12'h040 + 4 * index);
    if (index < NUM_EVENT_COUNTERS) return 12'(A_CNT_WR_BLOCKS + 4 * (index - NUM_READ_COUNTERS));
    if (index < NUM_AMOUNT_COUNTERS) return 12'(A_CNT_FLAGGED + 4 * (index - NUM_EVENT_COUNTERS));
    if (index == C_OVERLAP) return A_CNT_OVERLAP;
    if (index >= C_ACCUM) return 12'(A_CNT_ACCUM + 4 * (index - C_ACCUM));
    return 12'(A_CNT_RETAINED + 4 * (index - NUM_AMOUNT_COUNTERS));
  endfunction

  function automatic bit is_read_only(logic [11:0] addr);
    return addr == 12'h000 || addr == A_STATUS || (addr >= A_BSQ_DATA0 && addr <= 12'h034) ||
        addr == 12'h03C || addr == A_RETAIN_STATUS || is_counter(addr);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) watchdog_expired();
  end

  // count command pulses
  always @(negedge clk) begin
    if (rst_n) begin
      if (cfg.flush) flush_pulses++;
      if (cfg.dtd_restart) restart_pulses++;
      if (cfg.wr_block_we) wr_block_pulses++;
      if (cfg.retain_arm) arm_pulses++;
      if (cfg.retain_release) release_pulses++;
    end
  end

  // one APB transfer, setup then access
  bit push_in_access = 1'b0;
  logic [127:0] push_record;
  bit use_short = 1'b0;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                     input bit chain = 1'b0);
    psel = !use_short;
    psel_short = use_short;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'($urandom);
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    if (push_in_access) begin
      stat.rec_valid = 1'b1;
      stat.rec = push_record;
    end
    #1;
    if (!(use_short ? pready_short : pready)) fail("pready low in the access phase");
    rdata = use_short ? prdata_short : prdata;
    error = use_short ? pslverr_short : pslverr;
    @(negedge clk);
    stat.rec_valid = 1'b0;
    if (!chain) bus_idle();
  endtask

  // end a run of back-to-back transfers
  task automatic bus_idle();
    psel = 1'b0;
    psel_short = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                           bit expect_error = 1'b0, bit chain = 1'b0);
    logic [31:0] unused;
    bit error;
    apb(1'b1, addr, data, strb, unused, error, chain);
    if (error != expect_error)
      fail($sformatf("write %03x: pslverr %0d, expected %0d", addr, error, expect_error));
    if (!expect_error) model_write(addr, data, strb);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0, input bit chain = 1'b0);
    bit error;
    apb(1'b0, addr, '0, '0, data, error, chain);
    if (error != expect_error)
      fail($sformatf("read %03x: pslverr %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string what = "",
                           bit chain = 1'b0);
    logic [31:0] value;
    read_reg(addr, value, 1'b0, chain);
    if (value !== expected)
      fail($sformatf("%s read %03x = %08x, expected %08x", what, addr, value, expected));
  endtask

  // model a write, with strobes, clamps and side effects
  task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    int index;
    index  = reg_index(addr);
    merged = (addr == A_WR_BLOCK) ? 32'(stat.wr_next_block) : model_reg[index];
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    case (addr)
      12'h004: begin
        model_reg[1] = merged & 32'h1;
        if (strb[1] && data[9]) for (int i = 0; i < NUM_COUNTERS; i++) model_count[i] = 0;
      end
      12'h008: model_reg[2] = ((merged & 32'h3ff) == 0) ? 1 : (merged & 32'h3ff);
      12'h00C: model_reg[3] = merged & 32'hffffff;
      12'h010: model_reg[4] = ((merged & 32'h1ff) == 0) ? 1 : (merged & 32'h1ff);
      12'h014: begin
        int window;
        window = merged & 32'h1fff;
        model_reg[5] = (window == 0) ? 1 : (window > 4096) ? 4096 : window;
      end
      12'h018: model_reg[6] = merged & 32'h1fff1fff;
      12'h01C: model_reg[7] = merged & IRQ_ALL;
      12'h020: begin
        if (strb[0]) model_reg[8] = model_reg[8] & ~(data & 32'h0ff);
        if (strb[1]) model_reg[8] = model_reg[8] & ~(data & 32'h300);
      end
      12'h078: model_reg[30] = merged & 32'hffff;
      12'h07C: model_reg[31] = ((merged & 32'hf) == 0) ? 1 : (merged & 32'hf);
      12'h080: model_reg[32] = ((merged & 32'hffffff) < 4096) ? 4096 : (merged & 32'hffffff);
      12'h084: model_reg[33] = merged & 32'hffffff;
      12'h0B0: model_reg[44] = (merged[7:0] > 31) ? 31 : 32'(merged[7:0]);
      12'h0BC: model_reg[47] = merged & 32'h1;
      A_DECODE: begin
        case (merged[1:0])
          2'd0, 2'd1: model_reg[R_DECODE] = 1;
          default: model_reg[R_DECODE] = 2;
        endcase
      end
      A_ACCUM: model_reg[R_ACCUM] = merged & 32'h1;
      12'h038: if (model_queue.size() != 0) void'(model_queue.pop_front());
      default: ;
    endcase
  endtask

  function automatic logic [31:0] model_read(logic [11:0] addr, bit short_counters = 1'b0);
    int index;
    index = reg_index(addr);
    if (is_counter(addr)) begin
      longint limit;
      limit = short_counters ? (64'd1 << SHORT_W) - 1 : 64'hffffffff;
      return 32'((model_count[counter_index(
          addr
      )] > limit) ? limit : model_count[counter_index(
          addr
      )]);
    end
    case (addr)
      12'h024: begin
        if (cfg.mode_write) begin
          return {
            14'b0,
            stat.ctx_busy,
            3'b0,
            5'(model_queue.size()),
            3'b0,
            1'b1,
            stat.wr_idle,
            stat.wr_free_slots
          };
        end
        return {
          14'b0, stat.ctx_busy, 3'b0, 5'(model_queue.size()), 3'b0, 1'b0, stat.idle, stat.free_slots
        };
      end
      12'h028: return (model_queue.size() != 0) ? model_queue[0][31:0] : 0;
      12'h02C: return (model_queue.size() != 0) ? model_queue[0][63:32] : 0;
      12'h030: return (model_queue.size() != 0) ? model_queue[0][95:64] : 0;
      12'h034: return (model_queue.size() != 0) ? model_queue[0][127:96] : 0;
      12'h03C: return dtd.dead;
      12'h0C0: begin
        logic [31:0] status;
        status = {29'b0, stat.retain_combining, stat.retain_armed, stat.retain_valid};
        if (stat.retain_valid) status[31:16] = stat.retain_block;
        return status;
      end
      default: return model_reg[index];
    endcase
  endfunction

  task automatic model_reset();
    for (int i = 0; i < NUM_REGS; i++) model_reg[i] = 0;
    model_reg[0] = 32'h53414D01;
    model_reg[2] = 350;
    model_reg[3] = 29000;
    model_reg[4] = 33;
    model_reg[5] = 32;
    model_reg[6] = 32'h00040000;
    model_reg[31] = 3;
    model_reg[32] = 8720;
    model_reg[33] = 34880;
    model_reg[44] = 30;
    model_reg[47] = 1;
    model_reg[R_DECODE] = 2;
    model_reg[R_ACCUM] = 1;
    for (int i = 0; i < NUM_COUNTERS; i++) model_count[i] = 0;
    model_queue.delete();
  endtask

  task automatic check_all(string what);
    for (int i = 0; i < NUM_REGS; i++) begin
      check_reg(12'(4 * i), model_read(12'(4 * i)), what);
    end
  endtask

  task automatic check_cfg();
    if (cfg.cap !== model_reg[2][9:0]) fail($sformatf("cfg.cap %0d", cfg.cap));
    if (cfg.deadline !== model_reg[3][23:0]) fail($sformatf("cfg.deadline %0d", cfg.deadline));
    if (cfg.vote_thr !== model_reg[4][8:0]) fail($sformatf("cfg.vote_thr %0d", cfg.vote_thr));
    if (cfg.dtd_window !== model_reg[5][12:0])
      fail($sformatf("cfg.dtd_window %0d", cfg.dtd_window));
    if (cfg.dtd_dead_thr !== model_reg[6][12:0])
      fail($sformatf("cfg.dtd_dead_thr %0d", cfg.dtd_dead_thr));
    if (cfg.dtd_live_thr !== model_reg[6][28:16])
      fail($sformatf("cfg.dtd_live_thr %0d", cfg.dtd_live_thr));
    if (cfg.retry_limit !== model_reg[31][3:0])
      fail($sformatf("cfg.retry_limit %0d", cfg.retry_limit));
    if (cfg.vfy_timeout !== model_reg[32][23:0])
      fail($sformatf("cfg.vfy_timeout %0d", cfg.vfy_timeout));
    if (cfg.hold_cycles !== model_reg[33][23:0])
      fail($sformatf("cfg.hold_cycles %0d", cfg.hold_cycles));
    if (cfg.flag_limit !== model_reg[44][4:0])
      fail($sformatf("cfg.flag_limit %0d", cfg.flag_limit));
    if (cfg.retain_enable !== model_reg[47][0])
      fail($sformatf("cfg.retain_enable %0d", cfg.retain_enable));
    if (cfg.two_contexts !== (model_reg[R_DECODE] == 2))
      fail($sformatf("cfg.two_contexts %0d", cfg.two_contexts));
    if (cfg.accum_enable !== model_reg[R_ACCUM][0])
      fail($sformatf("cfg.accum_enable %0d", cfg.accum_enable));
  endtask

  task automatic idle_stat();
    stat.rec_valid = 1'b0;
    stat.rec = '0;
    stat.rec_drop_cols = '0;
    stat.late_row = 1'b0;
    stat.dup_row = 1'b0;
    stat.malformed_row = 1'b0;
    stat.row_corr_num = '0;
    stat.col_corr_num = '0;
    stat.drop_block = 1'b0;
    stat.preempt = 1'b0;
    stat.deadline = 1'b0;
    stat.erase_off = 1'b0;
    stat.kes_active = '0;
    stat.chf_active = 1'b0;
    stat.buf_rd = '0;
    stat.wrec_valid = 1'b0;
    stat.wrec = '0;
    stat.rewrite_sent = 1'b0;
    stat.vfy_bad = 1'b0;
    stat.rwq_ovf = 1'b0;
    stat.full_rewrite = 1'b0;
    stat.vfy_discard = 1'b0;
    stat.host_err = 1'b0;
    stat.rd_discard = 1'b0;
    stat.staged = 1'b0;
    stat.redecoded = 1'b0;
    stat.retained = 1'b0;
    stat.combined = 1'b0;
    stat.combined_clean = 1'b0;
    stat.retain_released = 1'b0;
    stat.overlap = 1'b0;
    stat.acc_fb_disabled = 1'b0;
    stat.acc_fb_none = 1'b0;
    stat.acc_fb_dup = 1'b0;
    stat.acc_fb_ovf = 1'b0;
  endtask

  function automatic logic [127:0] random_write_record();
    logic [127:0] r;
    r = random_word();
    r[DB_WRITE] = 1'b1;
    return r;
  endfunction

  // model the counters of a read record
  task automatic model_read_counts(logic [127:0] r, drop_count_t drop_cols);
    if (r[DB_DROPPED]) return;
    model_count[0]++;
    if (r[DB_CLEAN]) model_count[1]++;
    if (r[DB_FAILED]) model_count[2]++;
    if (r[DB_PREEMPT] || r[DB_DEADLINE]) model_count[3]++;
    if (r[DB_ACCUMULATED]) model_count[C_ACCUM]++;
    model_count[C_FLAGGED] += r[DB_FLAGGED_LSB+:FLAG_COUNT_W];
    model_count[C_FLAG_DROP] += drop_cols;
  endtask

  // model a record entering the queue
  task automatic model_record(logic [127:0] r, bit write_record, drop_count_t drop_cols = '0);
    if (model_queue.size() < 16) begin
      model_queue.push_back(r);
      model_reg[8][0] = 1'b1;
    end else begin
      model_reg[8][1] = 1'b1;
      model_count[C_QUEUE_OVF]++;
    end
    if (write_record) begin
      model_count[C_WR_BLOCKS]++;
    end else begin
      if (r[DB_FAILED]) model_reg[8][6] = 1'b1;
      model_read_counts(r, drop_cols);
    end
  endtask

  function automatic logic [127:0] random_record(bit allow_drop);
    logic [127:0] r;
    r = random_word();
    r[DB_DROPPED] = allow_drop && ($urandom_range(3) == 0);
    if (r[DB_DROPPED]) r[DB_FAILED] = 1'b0;
    return r;
  endfunction

  // random events for some cycles, counted by the model
  task automatic drive_events(int cycles, int pct, bit heavy = 1'b0);
    for (int n = 0; n < cycles; n++) begin
      idle_stat();
      if ($urandom_range(99) < pct) begin
        if ($urandom_range(2) == 0) begin
          stat.wrec_valid = 1'b1;
          stat.wrec = random_write_record();
        end else begin
          stat.rec_valid = 1'b1;
          stat.rec = random_record(1'b1);
        end
      end
      stat.rewrite_sent = ($urandom_range(99) < pct);
      stat.vfy_bad = ($urandom_range(99) < pct);
      stat.rwq_ovf = ($urandom_range(99) < pct / 4);
      stat.full_rewrite = ($urandom_range(99) < pct / 4);
      stat.vfy_discard = ($urandom_range(99) < pct);
      stat.rd_discard = ($urandom_range(99) < pct);
      stat.host_err = ($urandom_range(99) < pct / 4);
      stat.staged = ($urandom_range(99) < pct);
      stat.redecoded = ($urandom_range(99) < pct / 4);
      stat.retained = heavy || ($urandom_range(99) < pct / 4);
      stat.combined = heavy || ($urandom_range(99) < pct / 4);
      stat.combined_clean = heavy || ($urandom_range(99) < pct / 4);
      stat.retain_released = heavy || ($urandom_range(99) < pct / 4);
      stat.overlap = heavy || ($urandom_range(99) < pct / 4);
      stat.acc_fb_disabled = heavy || ($urandom_range(99) < pct / 4);
      stat.acc_fb_none = heavy || ($urandom_range(99) < pct / 4);
      stat.acc_fb_dup = heavy || ($urandom_range(99) < pct / 4);
      stat.acc_fb_ovf = heavy || ($urandom_range(99) < pct / 4);
      stat.late_row = ($urandom_range(99) < pct);
      stat.dup_row = ($urandom_range(99) < pct);
      stat.malformed_row = ($urandom_range(99) < pct);
      stat.row_corr_num = heavy ? 2'd3 : 2'($urandom_range(3));
      stat.col_corr_num = heavy ?
          6'd63 : (($urandom_range(99) < pct) ? 6'($urandom_range(63)) : 6'd0);
      stat.drop_block = ($urandom_range(99) < pct);
      stat.preempt = ($urandom_range(99) < pct / 4);
      stat.deadline = ($urandom_range(99) < pct / 4);
      stat.erase_off = ($urandom_range(99) < pct / 4);
      stat.kes_active = heavy ? 2'b11 : 2'($urandom_range(3));
      stat.chf_active = heavy || ($urandom_range(1) == 1);
      stat.buf_rd = heavy ? 2'd2 : 2'($urandom_range(2));
      stat.rec_drop_cols = heavy ? '1 : drop_count_t'($urandom);

      // model
      if (stat.rec_valid) model_record(stat.rec, 1'b0, stat.rec_drop_cols);
      if (stat.wrec_valid) model_record(stat.wrec, 1'b1);
      model_count[C_REWRITES] += stat.rewrite_sent;
      model_count[C_VFY_BAD] += stat.vfy_bad;
      model_count[C_RWQ_OVF] += stat.rwq_ovf;
      model_count[C_FULL_REWRITE] += stat.full_rewrite;
      model_count[C_VFY_DISCARD] += stat.vfy_discard;
      model_count[C_RD_DISCARD] += stat.rd_discard;
      model_count[C_HOST_ERR] += stat.host_err;
      model_count[C_STAGED] += stat.staged;
      model_count[C_REDECODED] += stat.redecoded;
      model_count[C_RETAINED] += stat.retained;
      model_count[C_COMBINED] += stat.combined;
      model_count[C_COMBINED_CLEAN] += stat.combined_clean;
      model_count[C_RETAIN_FREED] += stat.retain_released;
      model_count[C_OVERLAP] += stat.overlap;
      model_count[C_ACC_FB_DISABLED] += stat.acc_fb_disabled;
      model_count[C_ACC_FB_NONE] += stat.acc_fb_none;
      model_count[C_ACC_FB_DUP] += stat.acc_fb_dup;
      model_count[C_ACC_FB_OVF] += stat.acc_fb_ovf;
      if (stat.full_rewrite) model_reg[8][7] = 1'b1;
      if (stat.host_err) model_reg[8][8] = 1'b1;
      if (stat.redecoded) model_reg[8][9] = 1'b1;
      if (stat.drop_block) begin
        model_count[4]++;
        model_reg[8][2] = 1'b1;
      end
      if (stat.preempt) model_reg[8][3] = 1'b1;
      if (stat.deadline) model_reg[8][4] = 1'b1;
      if (stat.erase_off) model_reg[8][5] = 1'b1;
      model_count[5] += stat.row_corr_num;
      model_count[6] += stat.col_corr_num;
      model_count[7] += stat.late_row;
      model_count[8] += stat.dup_row;
      model_count[9] += stat.malformed_row;
      model_count[10] += stat.buf_rd;
      model_count[11] += stat.kes_active[0] + stat.kes_active[1];
      model_count[12] += stat.chf_active;
      @(negedge clk);
    end
    idle_stat();
  endtask

  logic [31:0] value;
  bit error;
  logic [11:0] bad_addresses[12] = '{
      12'h0F4,
      12'h0F8,
      12'h0C1,
      12'h0D2,
      12'h100,
      12'hFFC,
      12'h001,
      12'h006,
      12'h00B,
      12'h03F,
      12'h07A,
      12'h0AD
  };

  // random address of a read-write register
  function automatic logic [11:0] random_rw_addr();
    case ($urandom_range(
        5
    ))
      0: return A_FLAG_LIMIT;
      5: return ($urandom_range(1) == 0) ? A_RETAIN : A_ACCUM;
      1, 2: return 12'(4 * $urandom_range(7, 1));
      default: return 12'(A_WR_BLOCK + 4 * $urandom_range(3));
    endcase
  endfunction

  // wait for the mode in force, with a bound
  task automatic expect_mode(bit want, int cycles, string what);
    for (int n = 0; n < cycles && cfg.mode_write != want; n++) @(negedge clk);
    if (cfg.mode_write != want) fail($sformatf("%s: mode in force %0d", what, cfg.mode_write));
    if (cfg.mode_pending) fail($sformatf("%s: mode still pending", what));
  endtask

  task automatic hold_mode(bit want, int cycles, string what);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (cfg.mode_write != want) fail($sformatf("%s: mode changed", what));
      if (!cfg.mode_pending) fail($sformatf("%s: mode_pending low", what));
    end
    check_reg(A_STATUS, model_read(A_STATUS), what);
    check_reg(A_CTRL, 32'(!want), what);
  endtask

  task automatic paths(bit idle, bit rd_idle, bit wr_idle, bit enc_idle);
    stat.idle = idle;
    stat.rd_idle = rd_idle;
    stat.wr_idle = wr_idle;
    stat.enc_idle = enc_idle;
  endtask

  // push one read record with chosen flag counts
  task automatic push_read_record(flag_count_t flagged, drop_count_t drop_cols, bit dropped = 1'b0);
    idle_stat();
    stat.rec_valid = 1'b1;
    stat.rec = random_record(1'b0);
    stat.rec[DB_DROPPED] = dropped;
    if (dropped) stat.rec[DB_FAILED] = 1'b0;
    stat.rec[DB_FLAGGED_LSB+:FLAG_COUNT_W] = flagged;
    stat.rec_drop_cols = drop_cols;
    model_record(stat.rec, 1'b0, drop_cols);
    @(negedge clk);
    idle_stat();
  endtask

  task automatic check_flag_counters(string what, bit short_counters = 1'b0);
    check_reg(A_CNT_FLAGGED, model_read(A_CNT_FLAGGED, short_counters), what);
    check_reg(A_CNT_FLAG_DROP, model_read(A_CNT_FLAG_DROP, short_counters), what);
  endtask

  // pop every queued record
  task automatic empty_queue();
    while (model_queue.size() != 0) write_reg(A_BSQ_POP, 0);
  endtask

  // events that a read can meet around its setup phase
  typedef enum int {
    EV_DROP,
    EV_RECORD,
    EV_RETAIN,
    EV_OVERLAP,
    EV_LATE
  } phase_event_e;

  task automatic drive_phase_event(phase_event_e kind);
    case (kind)
      EV_DROP: stat.drop_block = 1'b1;
      EV_RECORD: begin
        stat.rec_valid = 1'b1;
        stat.rec = random_record(1'b0);
      end
      EV_RETAIN: stat.retained = 1'b1;
      EV_OVERLAP: stat.overlap = 1'b1;
      default: stat.late_row = 1'b1;
    endcase
  endtask

  task automatic model_phase_event(phase_event_e kind);
    case (kind)
      EV_DROP: begin
        model_reg[8][2] = 1'b1;
        model_count[4]++;
      end
      EV_RECORD: model_record(stat.rec, 1'b0, stat.rec_drop_cols);
      EV_RETAIN: model_count[C_RETAINED]++;
      EV_OVERLAP: model_count[C_OVERLAP]++;
      default: model_count[7]++;
    endcase
  endtask

  // read with an event in its setup phase, or one cycle before it, which the read must not see
  task automatic read_across_event(logic [11:0] addr, phase_event_e kind, int lead, string what);
    logic [31:0] expected;
    expected = model_read(addr);
    if (lead > 0) begin
      drive_phase_event(kind);
      model_phase_event(kind);
      @(negedge clk);
      idle_stat();
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pstrb = 4'h0;
    if (lead == 0) begin
      drive_phase_event(kind);
      model_phase_event(kind);
    end
    @(negedge clk);
    idle_stat();
    penable = 1'b1;
    #1;
    if (pslverr) fail($sformatf("%s: pslverr", what));
    if (prdata !== expected)
      fail($sformatf(
           "%s: read %03x = %08x, expected the setup-phase value %08x", what, addr, prdata, expected
           ));
    @(negedge clk);
    bus_idle();
    check_reg(addr, model_read(addr), {what, ", next read"});
  endtask

  // setup phase with PSEL dropped after it, which must leave every register as it was
  task automatic abandon_setup(bit write, logic [11:0] addr, logic [31:0] wdata,
                               logic [3:0] strb = 4'hf);
    bit bad;
    bad = (addr >= A_END) || (addr[1:0] != 2'b00);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    bus_idle();
    #1;
    if (pslverr !== bad)
      fail($sformatf("abandoned setup at %03x: pslverr %0d, expected %0d", addr, pslverr, bad));
    @(negedge clk);
    #1;
    if (pslverr) fail($sformatf("abandoned setup at %03x: pslverr held", addr));
  endtask

  task automatic retain_state(bit valid, bit armed, bit combining, blk_t block);
    stat.retain_valid = valid;
    stat.retain_armed = armed;
    stat.retain_combining = combining;
    stat.retain_block = block;
  endtask

  // count the retention pulses of the next few cycles
  task automatic expect_retain_pulses(int arms, int releases, string what);
    arm_pulses = 0;
    release_pulses = 0;
    repeat (3) @(negedge clk);
    if (arm_pulses != arms || release_pulses != releases)
      fail($sformatf(
           "%s: %0d arm and %0d release pulses, expected %0d and %0d",
           what,
           arm_pulses,
           release_pulses,
           arms,
           releases
           ));
  endtask

  // one retention event for some cycles, then a check of every counter
  task automatic retain_event_alone(int index, int cycles);
    idle_stat();
    case (index)
      C_RETAINED: stat.retained = 1'b1;
      C_COMBINED: stat.combined = 1'b1;
      C_COMBINED_CLEAN: stat.combined_clean = 1'b1;
      C_OVERLAP: stat.overlap = 1'b1;
      C_ACC_FB_DISABLED: stat.acc_fb_disabled = 1'b1;
      C_ACC_FB_NONE: stat.acc_fb_none = 1'b1;
      C_ACC_FB_DUP: stat.acc_fb_dup = 1'b1;
      C_ACC_FB_OVF: stat.acc_fb_ovf = 1'b1;
      default: stat.retain_released = 1'b1;
    endcase
    model_count[index] += cycles;
    repeat (cycles) @(negedge clk);
    idle_stat();
    @(negedge clk);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      check_reg(counter_addr(c), model_read(counter_addr(c)), $sformatf(
                "%0d cycles of retention event %0d", cycles, index));
    end
  endtask

  initial begin
    unit_start("csr");
    void'($urandom(seed));
    psel = 1'b0;
    psel_short = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    idle_stat();
    stat.free_slots = 3'd6;
    stat.wr_free_slots = 3'd6;
    paths(1'b1, 1'b1, 1'b1, 1'b1);
    retain_state(1'b0, 1'b0, 1'b0, '0);
    stat.ctx_busy = '0;
    dtd.dead = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (pready || irq) fail("pready or irq high in reset");
    rst_n = 1'b1;
    model_reset();
    @(negedge clk);

    case_begin("reset values");
    check_all("reset");
    check_reg(12'h024, 32'h0000000E, "STATUS");
    check_cfg();
    if (cfg.mode_write || cfg.mode_pending || cfg.flush || cfg.dtd_restart || cfg.wr_block_we)
      fail("cfg pulses or mode at reset");
    if (cfg.wr_block !== '0) fail($sformatf("cfg.wr_block %04x at reset", cfg.wr_block));
    check_reg(A_FLAG_LIMIT, 30, "FLAG_LIMIT");
    check_reg(A_CNT_FLAGGED, 0, "CNT_FLAGGED");
    check_reg(A_CNT_FLAG_DROP, 0, "CNT_FLAG_DROP");
    check_reg(A_DECODE, 2, "DECODE");
    check_reg(A_CNT_OVERLAP, 0, "CNT_OVERLAP");
    if (cfg.two_contexts !== 1'b1) fail("two contexts not in use at reset");
    check_reg(A_ACCUM, 1, "ACCUM");
    for (int c = C_ACCUM; c <= C_ACC_FB_OVF; c++) begin
      check_reg(counter_addr(c), 0, $sformatf("accumulation counter %0d", c));
    end
    if (cfg.accum_enable !== 1'b1) fail("accumulation off at reset");
    case_end();

    case_begin("read write");
    for (int n = 0; n < 300; n++) begin
      logic [11:0] addr;
      logic [31:0] data;
      addr = random_rw_addr();
      case ($urandom_range(
          4
      ))
        0: data = 0;
        1: data = 32'hffffffff;
        2: data = 32'($urandom_range(5000));
        default: data = $urandom;
      endcase
      if (addr == 12'h004) data[9:8] = 2'b00;
      write_reg(addr, data);
      check_reg(addr, model_read(addr));
      check_cfg();
    end
    // window clamps
    write_reg(12'h014, 4096);
    check_reg(12'h014, 4096);
    write_reg(12'h014, 4097);
    check_reg(12'h014, 4096);
    write_reg(12'h014, 0);
    check_reg(12'h014, 1);
    write_reg(12'h008, 0);
    check_reg(12'h008, 1);
    write_reg(12'h010, 0);
    check_reg(12'h010, 1);
    write_reg(12'h004, 32'h0);
    check_cfg();
    case_end();

    case_begin("byte strobes");
    for (int n = 0; n < 400; n++) begin
      logic [11:0] addr;
      addr = random_rw_addr();
      write_reg(addr, (addr == 12'h004) ? ($urandom & 32'hfffffcff) : $urandom, 4'($urandom));
      check_reg(addr, model_read(addr));
    end
    write_reg(12'h004, 32'h0);
    check_cfg();
    case_end();

    case_begin("write-path registers");
    write_reg(A_RETRY, 0);
    check_reg(A_RETRY, 1, "RETRY write of 0");
    write_reg(A_RETRY, 32'h10);
    check_reg(A_RETRY, 1, "RETRY write of 16");
    write_reg(A_RETRY, 32'hf);
    check_reg(A_RETRY, 15, "RETRY write of 15");
    write_reg(A_VFY_TIMEOUT, 0);
    check_reg(A_VFY_TIMEOUT, 4096, "VFY_TIMEOUT write of 0");
    write_reg(A_VFY_TIMEOUT, 4095);
    check_reg(A_VFY_TIMEOUT, 4096, "VFY_TIMEOUT write of 4095");
    write_reg(A_VFY_TIMEOUT, 4097);
    check_reg(A_VFY_TIMEOUT, 4097, "VFY_TIMEOUT write of 4097");
    write_reg(A_VFY_TIMEOUT, 32'hffffffff);
    check_reg(A_VFY_TIMEOUT, 32'hffffff, "VFY_TIMEOUT write of all ones");
    write_reg(A_VFY_TIMEOUT, 32'h01000800);
    check_reg(A_VFY_TIMEOUT, 4096, "VFY_TIMEOUT write past its field");
    write_reg(A_HOLD, 0);
    check_reg(A_HOLD, 0, "HOLD write of 0");
    write_reg(A_HOLD, 32'h12345678);
    check_reg(A_HOLD, 32'h345678, "HOLD write");
    check_cfg();
    // WR_BLOCK: one strobe pulse per write, the number in force reads back
    wr_block_pulses = 0;
    write_reg(A_WR_BLOCK, 32'hdead1234);
    if (cfg.wr_block !== 16'h1234) fail($sformatf("cfg.wr_block %04x", cfg.wr_block));
    check_reg(A_WR_BLOCK, 32'h1234, "WR_BLOCK after a write");
    write_reg(A_WR_BLOCK, 32'h0000ab00, 4'b0010);
    check_reg(A_WR_BLOCK, 32'hab34, "WR_BLOCK high byte only");
    write_reg(A_WR_BLOCK, 32'hffff0000, 4'b1100);
    check_reg(A_WR_BLOCK, 32'hab34, "WR_BLOCK without its strobes");
    if (wr_block_pulses != 2) fail($sformatf("%0d WR_BLOCK strobes, expected 2", wr_block_pulses));
    // the block number in force moves on without a write
    @(negedge clk);
    stat.wr_next_block = 16'h4321;
    model_reg[30] = 32'h4321;
    check_reg(A_WR_BLOCK, 32'h4321, "WR_BLOCK follows the number in force");
    write_reg(A_WR_BLOCK, 32'h00000055, 4'b0001);
    if (cfg.wr_block !== 16'h4355) fail($sformatf("cfg.wr_block %04x after a merge", cfg.wr_block));
    check_reg(A_WR_BLOCK, 32'h4355, "WR_BLOCK merged with the number in force");
    write_reg(A_WR_BLOCK, 0);
    check_all("write-path registers");
    case_end();

    case_begin("flag limit");
    write_reg(A_FLAG_LIMIT, 32);
    check_reg(A_FLAG_LIMIT, 31, "FLAG_LIMIT write of 32");
    write_reg(A_FLAG_LIMIT, 17);
    check_reg(A_FLAG_LIMIT, 17, "FLAG_LIMIT write of 17");
    write_reg(A_FLAG_LIMIT, 255);
    check_reg(A_FLAG_LIMIT, 31, "FLAG_LIMIT write of 255");
    write_reg(A_FLAG_LIMIT, 0);
    check_reg(A_FLAG_LIMIT, 0, "FLAG_LIMIT write of 0");
    check_cfg();
    write_reg(A_FLAG_LIMIT, 31);
    check_reg(A_FLAG_LIMIT, 31, "FLAG_LIMIT write of 31");
    write_reg(A_FLAG_LIMIT, 32'hffffff05);
    check_reg(A_FLAG_LIMIT, 5, "FLAG_LIMIT bits above the byte");
    write_reg(A_FLAG_LIMIT, 32'h00000120);
    check_reg(A_FLAG_LIMIT, 31, "FLAG_LIMIT byte of 32 with bit 8 set");
    write_reg(A_FLAG_LIMIT, 32'h00000009);
    write_reg(A_FLAG_LIMIT, 32'h0000001c, 4'b1110);
    check_reg(A_FLAG_LIMIT, 9, "FLAG_LIMIT with PSTRB byte 0 low");
    write_reg(A_FLAG_LIMIT, 32'h000000ff, 4'b0000);
    check_reg(A_FLAG_LIMIT, 9, "FLAG_LIMIT with no strobe");
    check_cfg();
    write_reg(A_FLAG_LIMIT, 30);
    check_all("flag limit");
    check_cfg();
    case_end();

    case_begin("read-only registers");
    dtd.dead = $urandom;
    for (int i = 0; i < NUM_REGS; i++) begin
      logic [11:0] addr;
      addr = 12'(4 * i);
      if (is_read_only(addr)) begin
        write_reg(addr, $urandom);
      end
    end
    check_all("after writes to read-only registers");
    dtd.dead = $urandom;
    check_reg(12'h03C, dtd.dead, "DEAD_TRACKS");
    case_end();

    case_begin("slave errors");
    foreach (bad_addresses[i]) begin
      write_reg(bad_addresses[i], 32'hffffffff, 4'hf, 1'b1);
      read_reg(bad_addresses[i], value, 1'b1);
      if (value != 0) fail($sformatf("read of %03x returned %08x", bad_addresses[i], value));
    end
    check_all("after bad accesses");
    case_end();

    case_begin("write-only and unmapped reads");
    // every offset of the map answers without PSLVERR, the write-only BSQ_POP reads zero even
    // with records queued
    stat.rec_valid = 1'b1;
    stat.rec = '1;
    stat.rec[DB_DROPPED] = 1'b0;
    model_record(stat.rec, 1'b0);
    @(negedge clk);
    stat.rec_valid = 1'b0;
    for (int i = 0; i < NUM_REGS; i++) begin
      read_reg(12'(4 * i), value);
      if (12'(4 * i) == A_BSQ_POP && value !== 32'h0) fail($sformatf("BSQ_POP reads %08x", value));
    end
    check_reg(A_BSQ_DATA0, model_read(A_BSQ_DATA0), "head record still queued");
    for (int i = 0; i < 16; i++) begin
      read_reg(A_END + 12'(4 * i), value, 1'b1);
      if (value !== 32'h0) fail($sformatf("read of %03x returned %08x", A_END + 4 * i, value));
    end
    write_reg(A_BSQ_POP, 0);
    check_all("after reads of every offset");
    case_end();

    case_begin("flush and restart pulses");
    flush_pulses   = 0;
    restart_pulses = 0;
    write_reg(12'h004, 32'h100);
    write_reg(12'h004, 32'h100, 4'b1101);
    write_reg(12'h004, 32'h101);
    check_reg(12'h004, 32'h1, "CTRL reads FLUSH as 0");
    write_reg(12'h004, 32'h000);
    write_reg(12'h014, 64);
    write_reg(12'h018, 32'h00050001);
    write_reg(12'h010, 40);
    repeat (2) @(negedge clk);
    if (flush_pulses != 2) fail($sformatf("%0d flush pulses, expected 2", flush_pulses));
    if (restart_pulses != 2) fail($sformatf("%0d restart pulses, expected 2", restart_pulses));
    expect_mode(1'b0, 4, "after CTRL writes");
    check_cfg();
    case_end();

    case_begin("mode change");
    stat.free_slots = 3'd2;
    stat.wr_free_slots = 3'd5;
    // read to write waits for both the slots and ingest
    paths(1'b0, 1'b1, 1'b0, 1'b0);
    write_reg(A_CTRL, 32'h1);
    hold_mode(1'b0, 6, "read to write, slots busy");
    paths(1'b1, 1'b0, 1'b1, 1'b1);
    hold_mode(1'b0, 6, "read to write, ingest busy");
    check_reg(A_STATUS, {19'b0, 5'(model_queue.size()), 3'b0, 1'b0, 1'b1, 3'd2}, "STATUS read");
    paths(1'b1, 1'b1, 1'b0, 1'b0);
    expect_mode(1'b1, 3, "read to write, idle");
    check_reg(A_STATUS, {19'b0, 5'(model_queue.size()), 3'b0, 1'b1, 1'b0, 3'd5}, "STATUS write");
    stat.wr_free_slots = 3'd6;
    paths(1'b0, 1'b0, 1'b1, 1'b1);
    check_reg(A_STATUS, {19'b0, 5'(model_queue.size()), 3'b0, 1'b1, 1'b1, 3'd6}, "STATUS idle");
    // write to read waits for the written blocks and the encoder
    paths(1'b1, 1'b1, 1'b0, 1'b1);
    write_reg(A_CTRL, 32'h0);
    hold_mode(1'b1, 6, "write to read, blocks held");
    paths(1'b1, 1'b1, 1'b1, 1'b0);
    hold_mode(1'b1, 6, "write to read, encoder busy");
    paths(1'b0, 1'b0, 1'b1, 1'b1);
    expect_mode(1'b0, 3, "write to read, idle");
    // a mode written back before it took effect never takes effect
    paths(1'b0, 1'b1, 1'b1, 1'b1);
    write_reg(A_CTRL, 32'h1);
    hold_mode(1'b0, 3, "pending");
    write_reg(A_CTRL, 32'h0);
    if (cfg.mode_pending) fail("mode_pending after writing the mode in force");
    paths(1'b1, 1'b1, 1'b1, 1'b1);
    repeat (4) @(negedge clk);
    if (cfg.mode_write) fail("a withdrawn mode took effect");
    stat.free_slots = 3'd6;
    check_all("after mode changes");
    case_end();

    case_begin("mode change with a retained block");
    // IDLE counts the retained slot as free, write mode still waits for its release
    stat.free_slots = 3'd6;
    paths(1'b1, 1'b1, 1'b1, 1'b1);
    retain_state(1'b1, 1'b1, 1'b0, 16'h2468);
    write_reg(A_CTRL, 32'h1);
    hold_mode(1'b0, 8, "read to write, block retained");
    check_reg(A_RETAIN_STATUS, 32'h2468_0003, "RETAIN_STATUS while the change is pending");
    retain_state(1'b0, 1'b0, 1'b0, '0);
    expect_mode(1'b1, 3, "read to write, retained block released");
    write_reg(A_CTRL, 32'h0);
    expect_mode(1'b0, 3, "write to read");
    check_all("after a mode change with a retained block");
    case_end();

    case_begin("write records and events");
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    write_reg(A_CTRL, 32'h200);
    for (int n = 0; n < 12; n++) begin
      idle_stat();
      stat.wrec_valid = 1'b1;
      stat.wrec = random_write_record();
      stat.wrec[DB_FAILED] = 1'b1;
      model_record(stat.wrec, 1'b1);
      @(negedge clk);
    end
    idle_stat();
    check_all("write records");
    if (model_reg[8][6]) fail("model: FAILED set by write records");
    while (model_queue.size() != 0) begin
      check_reg(A_BSQ_DATA0, model_read(A_BSQ_DATA0));
      check_reg(A_BSQ_DATA1, model_read(A_BSQ_DATA1));
      write_reg(A_BSQ_POP, 0);
    end
    // each event alone, counted once
    for (int e = C_REWRITES; e <= C_REDECODED; e++) begin
      idle_stat();
      case (e)
        C_REWRITES: stat.rewrite_sent = 1'b1;
        C_VFY_BAD: stat.vfy_bad = 1'b1;
        C_RWQ_OVF: stat.rwq_ovf = 1'b1;
        C_FULL_REWRITE: stat.full_rewrite = 1'b1;
        C_VFY_DISCARD: stat.vfy_discard = 1'b1;
        C_RD_DISCARD: stat.rd_discard = 1'b1;
        C_HOST_ERR: stat.host_err = 1'b1;
        C_STAGED: stat.staged = 1'b1;
        C_REDECODED: stat.redecoded = 1'b1;
        default: ;
      endcase
      model_count[e] += 1 + e - C_REWRITES;
      repeat (1 + e - C_REWRITES) @(negedge clk);
      idle_stat();
      @(negedge clk);
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        check_reg(counter_addr(c), model_read(counter_addr(c)), $sformatf("event %0d", e));
      end
    end
    model_reg[8][7] = 1'b1;
    model_reg[8][8] = 1'b1;
    model_reg[8][9] = 1'b1;
    check_all("after single events");
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    case_end();

    case_begin("status queue");
    write_reg(12'h020, IRQ_ALL);
    for (int n = 0; n < 20; n++) begin
      stat.rec_valid = 1'b1;
      stat.rec = random_record(1'b0);
      if (model_queue.size() < 16) begin
        model_queue.push_back(stat.rec);
        model_reg[8][0] = 1'b1;
      end else begin
        model_reg[8][1] = 1'b1;
        model_count[13]++;
      end
      if (stat.rec[DB_FAILED]) model_reg[8][6] = 1'b1;
      model_read_counts(stat.rec, '0);
      @(negedge clk);
      stat.rec_valid = 1'b0;
    end
    check_all("full queue");
    // pop and push in one cycle while full
    push_record = random_record(1'b0);
    push_in_access = 1'b1;
    write_reg(12'h038, 0, 4'h0);
    push_in_access = 1'b0;
    model_queue.push_back(push_record);
    model_read_counts(push_record, '0);
    if (push_record[DB_FAILED]) model_reg[8][6] = 1'b1;
    check_all("pop and push");
    // drain with pops, each head checked
    while (model_queue.size() != 0) begin
      check_reg(12'h028, model_read(12'h028));
      check_reg(12'h02C, model_read(12'h02C));
      check_reg(12'h030, model_read(12'h030));
      check_reg(12'h034, model_read(12'h034));
      check_reg(12'h024, model_read(12'h024));
      write_reg(12'h038, $urandom);
    end
    write_reg(12'h038, 0);
    check_all("empty queue");
    // pop and push in one cycle while empty
    push_record = random_record(1'b0);
    push_in_access = 1'b1;
    write_reg(12'h038, 0);
    push_in_access = 1'b0;
    model_queue.push_back(push_record);
    model_reg[8][0] = 1'b1;
    model_read_counts(push_record, '0);
    if (push_record[DB_FAILED]) model_reg[8][6] = 1'b1;
    check_all("push into empty queue with pop");
    case_end();

    case_begin("counters");
    write_reg(12'h004, 32'h200);
    check_all("after STATS_CLR");
    drive_events(3000, 30);
    check_all("after events");
    drive_events(500, 80);
    check_all("after busy events");
    write_reg(12'h004, 32'h200, 4'b1101);
    check_all("STATS_CLR without its strobe");
    write_reg(12'h004, 32'h200);
    check_all("after second STATS_CLR");
    // events in the cycle before a clear and in its cycle are lost, the next one counts
    idle_stat();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_CTRL;
    pwdata = 32'h200;
    pstrb = 4'hf;
    stat.rewrite_sent = 1'b1;
    stat.col_corr_num = 6'd5;
    @(negedge clk);
    idle_stat();
    penable = 1'b1;
    stat.vfy_bad = 1'b1;
    stat.late_row = 1'b1;
    @(negedge clk);
    idle_stat();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    stat.staged = 1'b1;
    stat.dup_row = 1'b1;
    @(negedge clk);
    idle_stat();
    for (int i = 0; i < NUM_COUNTERS; i++) model_count[i] = 0;
    model_count[C_STAGED] = 1;
    model_count[8] = 1;
    check_all("events around STATS_CLR");
    case_end();

    case_begin("counter saturation");
    use_short = 1'b1;
    write_reg(12'h004, 32'h200);
    for (int i = 0; i < NUM_COUNTERS; i++) model_count[i] = 0;
    drive_events(300, 100, 1'b1);
    // let the last events reach the counters, which read the setup-phase value
    repeat (2) @(negedge clk);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      logic [11:0] addr;
      addr = counter_addr(i);
      check_reg(addr, model_read(addr, 1'b1), "short counter");
    end
    read_reg(12'h058, value);
    if (value != 32'hff) fail($sformatf("CNT_COL_CORR %08x, not saturated", value));
    read_reg(12'h08C, value);
    if (value != 32'hff) fail($sformatf("CNT_REWRITES %08x, not saturated", value));
    read_reg(A_CNT_FLAGGED, value);
    if (value != 32'hff) fail($sformatf("CNT_FLAGGED %08x, not saturated", value));
    read_reg(A_CNT_FLAG_DROP, value);
    if (value != 32'hff) fail($sformatf("CNT_FLAG_DROP %08x, not saturated", value));
    for (int i = C_RETAINED; i <= C_RETAIN_FREED; i++) begin
      read_reg(counter_addr(i), value);
      if (value != 32'hff)
        fail($sformatf("counter %03x %08x, not saturated", counter_addr(i), value));
    end
    use_short = 1'b0;
    write_reg(12'h020, IRQ_ALL);
    case_end();

    case_begin("flag counters");
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    write_reg(A_CTRL, 32'h200);
    empty_queue();
    check_all("flag counters cleared");
    // multi-count increments, in consecutive cycles and alone
    push_read_record(16'd1000, 8'd7);
    push_read_record(16'hffff, 8'd255);
    push_read_record(16'd1, 8'd0);
    push_read_record(16'd0, 8'd1);
    repeat (2) @(negedge clk);
    check_flag_counters("four records");
    if (model_count[C_FLAGGED] != 1000 + 65535 + 1 || model_count[C_FLAG_DROP] != 7 + 255 + 1)
      fail("model: flag counts of four records");
    // dropped and write records, and drop columns without a record, are not counted
    push_read_record(16'd500, 8'd9, 1'b1);
    idle_stat();
    stat.wrec_valid = 1'b1;
    stat.wrec = random_write_record();
    stat.wrec[DB_FLAGGED_LSB+:FLAG_COUNT_W] = 16'hffff;
    stat.rec_drop_cols = 8'd200;
    model_record(stat.wrec, 1'b1);
    @(negedge clk);
    idle_stat();
    stat.rec_drop_cols = 8'd99;
    stat.rec[DB_FLAGGED_LSB+:FLAG_COUNT_W] = 16'd4321;
    @(negedge clk);
    idle_stat();
    repeat (2) @(negedge clk);
    check_flag_counters("records that do not count");
    check_all("flag counters");
    empty_queue();
    drive_events(400, 60);
    check_all("flag counters after random records");
    // records in the cycle before a STATS_CLR and in its cycle are lost, the next one counts
    empty_queue();
    idle_stat();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_CTRL;
    pwdata = 32'h200;
    pstrb = 4'hf;
    stat.rec_valid = 1'b1;
    stat.rec = random_record(1'b0);
    stat.rec_drop_cols = 8'd3;
    @(negedge clk);
    penable = 1'b1;
    stat.rec = random_record(1'b0);
    stat.rec_drop_cols = 8'd5;
    @(negedge clk);
    bus_idle();
    stat.rec = random_record(1'b0);
    stat.rec[DB_DROPPED] = 1'b0;
    stat.rec[DB_FLAGGED_LSB+:FLAG_COUNT_W] = 16'd77;
    stat.rec_drop_cols = 8'd11;
    @(negedge clk);
    idle_stat();
    repeat (2) @(negedge clk);
    check_reg(A_CNT_FLAGGED, 77, "CNT_FLAGGED around STATS_CLR");
    check_reg(A_CNT_FLAG_DROP, 11, "CNT_FLAG_DROP around STATS_CLR");
    write_reg(A_CTRL, 32'h200);
    model_queue.delete();
    for (int i = 0; i < 3; i++) write_reg(A_BSQ_POP, 0);
    // a single amount wider than a short counter saturates it
    use_short = 1'b1;
    write_reg(A_CTRL, 32'h200);
    push_read_record(16'd512, 8'd0);
    repeat (2) @(negedge clk);
    check_reg(A_CNT_FLAGGED, 32'hff, "short CNT_FLAGGED after 512");
    write_reg(A_CTRL, 32'h200);
    push_read_record(16'd254, 8'd254);
    push_read_record(16'd1, 8'd1);
    repeat (2) @(negedge clk);
    check_reg(A_CNT_FLAGGED, 32'hff, "short CNT_FLAGGED at its limit");
    check_reg(A_CNT_FLAG_DROP, 32'hff, "short CNT_FLAG_DROP at its limit");
    push_read_record(16'd1, 8'd1);
    repeat (2) @(negedge clk);
    check_reg(A_CNT_FLAGGED, 32'hff, "short CNT_FLAGGED held at its limit");
    check_reg(A_CNT_FLAG_DROP, 32'hff, "short CNT_FLAG_DROP held at its limit");
    use_short = 1'b0;
    // the full counter saturates after 65,538 records of 65,535 flagged bytes
    write_reg(A_CTRL, 32'h200);
    empty_queue();
    idle_stat();
    stat.rec_valid = 1'b1;
    stat.rec = '0;
    stat.rec[DB_FLAGGED_LSB+:FLAG_COUNT_W] = 16'hffff;
    for (int n = 0; n < 65538; n++) begin
      model_record(stat.rec, 1'b0);
      @(negedge clk);
    end
    idle_stat();
    repeat (2) @(negedge clk);
    check_reg(A_CNT_FLAGGED, 32'hffffffff, "CNT_FLAGGED saturated");
    check_all("after saturation of CNT_FLAGGED");
    write_reg(A_CTRL, 32'h200);
    check_reg(A_CNT_FLAGGED, 0, "CNT_FLAGGED after STATS_CLR");
    empty_queue();
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    case_end();

    case_begin("retention registers");
    // The random writes of the earlier cases may have cleared RETAIN, so it is compared with the
    // model here. Its reset value is checked in the reset case.
    check_reg(A_RETAIN, model_read(A_RETAIN), "RETAIN before its writes");
    check_cfg();
    write_reg(A_RETAIN, 0);
    check_reg(A_RETAIN, 0, "RETAIN write of 0");
    check_cfg();
    write_reg(A_RETAIN, 32'hfffffffe);
    check_reg(A_RETAIN, 0, "RETAIN bits above ENABLE");
    write_reg(A_RETAIN, 32'h1, 4'b1110);
    check_reg(A_RETAIN, 0, "RETAIN with PSTRB byte 0 low");
    write_reg(A_RETAIN, 32'hffffffff);
    check_reg(A_RETAIN, 1, "RETAIN write of all ones");
    check_cfg();
    // status fields, the block number only while a block is retained
    retain_state(1'b0, 1'b0, 1'b0, 16'hbeef);
    check_reg(A_RETAIN_STATUS, 0, "RETAIN_STATUS with no block");
    retain_state(1'b1, 1'b0, 1'b0, 16'h0001);
    check_reg(A_RETAIN_STATUS, 32'h0001_0001, "RETAIN_STATUS retained");
    retain_state(1'b1, 1'b1, 1'b0, 16'hffff);
    check_reg(A_RETAIN_STATUS, 32'hffff_0003, "RETAIN_STATUS armed");
    retain_state(1'b1, 1'b1, 1'b1, 16'h8000);
    check_reg(A_RETAIN_STATUS, 32'h8000_0007, "RETAIN_STATUS combining");
    retain_state(1'b1, 1'b0, 1'b1, 16'h1234);
    check_reg(A_RETAIN_STATUS, 32'h1234_0005, "RETAIN_STATUS combining unarmed");
    for (int n = 0; n < 40; n++) begin
      retain_state(1'b1, 1'($urandom), 1'($urandom), 16'($urandom));
      check_reg(A_RETAIN_STATUS, model_read(A_RETAIN_STATUS), "RETAIN_STATUS random");
    end
    write_reg(A_RETAIN_STATUS, 32'hffffffff);
    check_reg(A_RETAIN_STATUS, model_read(A_RETAIN_STATUS), "RETAIN_STATUS after a write");
    retain_state(1'b0, 1'b0, 1'b0, '0);
    // CNT_RETAIN_FREED answers, the end of the map returns PSLVERR
    check_reg(A_CNT_RETAIN_FREED, model_read(A_CNT_RETAIN_FREED), "CNT_RETAIN_FREED");
    write_reg(A_CNT_RETAIN_FREED, 32'hffffffff);
    read_reg(A_END, value, 1'b1);
    if (value !== 32'h0) fail($sformatf("read of %03x returned %08x", A_END, value));
    write_reg(A_END, 32'hffffffff, 4'hf, 1'b1);
    check_all("retention registers");
    case_end();

    case_begin("retention commands");
    // each write 1 bit gives one pulse in the cycle after the access phase
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_CTRL;
    pwdata = CTRL_RETAIN_ARM;
    pstrb = 4'hf;
    @(negedge clk);
    if (cfg.retain_arm || cfg.retain_release) fail("retention pulse in the setup phase");
    penable = 1'b1;
    #1;
    if (cfg.retain_arm || cfg.retain_release) fail("retention pulse in the access phase");
    @(negedge clk);
    bus_idle();
    if (!cfg.retain_arm) fail("no arm pulse after the access phase");
    if (cfg.retain_release) fail("release pulse after an arm write");
    @(negedge clk);
    if (cfg.retain_arm) fail("arm pulse longer than one cycle");
    write_reg(A_CTRL, CTRL_RETAIN_ARM);
    expect_retain_pulses(1, 0, "RETAIN_ARM");
    write_reg(A_CTRL, CTRL_RETAIN_RELEASE);
    expect_retain_pulses(0, 1, "RETAIN_RELEASE");
    write_reg(A_CTRL, CTRL_RETAIN_ARM | CTRL_RETAIN_RELEASE);
    expect_retain_pulses(1, 1, "RETAIN_ARM and RETAIN_RELEASE");
    write_reg(A_CTRL, CTRL_RETAIN_ARM | CTRL_RETAIN_RELEASE, 4'b1101);
    expect_retain_pulses(0, 0, "retention bits without their strobe");
    write_reg(A_RETAIN, CTRL_RETAIN_ARM | CTRL_RETAIN_RELEASE);
    expect_retain_pulses(0, 0, "retention bits written to RETAIN");
    // back-to-back writes give a pulse each
    arm_pulses = 0;
    release_pulses = 0;
    write_reg(A_CTRL, CTRL_RETAIN_ARM, 4'hf, 1'b0, 1'b1);
    write_reg(A_CTRL, CTRL_RETAIN_ARM, 4'hf, 1'b0, 1'b1);
    write_reg(A_CTRL, CTRL_RETAIN_RELEASE, 4'hf, 1'b0, 1'b1);
    bus_idle();
    repeat (3) @(negedge clk);
    if (arm_pulses != 2 || release_pulses != 1)
      fail($sformatf(
           "back-to-back: %0d arm and %0d release pulses, expected 2 and 1",
           arm_pulses,
           release_pulses
           ));
    // the bits read as zero and leave MODE as written
    write_reg(A_CTRL, 32'h00000c01);
    check_reg(A_CTRL, 32'h1, "CTRL reads the retention bits as 0");
    write_reg(A_CTRL, 32'h0);
    expect_mode(1'b0, 4, "after the retention commands");
    flush_pulses = 0;
    write_reg(A_CTRL, CTRL_RETAIN_ARM | CTRL_FLUSH);
    expect_retain_pulses(1, 0, "RETAIN_ARM with FLUSH");
    if (flush_pulses != 1) fail($sformatf("%0d flush pulses with RETAIN_ARM", flush_pulses));
    check_all("retention commands");
    case_end();

    case_begin("retention counters");
    write_reg(A_CTRL, CTRL_STATS_CLR);
    empty_queue();
    check_all("retention counters cleared");
    retain_event_alone(C_RETAINED, 1);
    retain_event_alone(C_COMBINED, 2);
    retain_event_alone(C_COMBINED_CLEAN, 3);
    retain_event_alone(C_RETAIN_FREED, 4);
    retain_event_alone(C_RETAINED, 7);
    // all four in one cycle
    idle_stat();
    stat.retained = 1'b1;
    stat.combined = 1'b1;
    stat.combined_clean = 1'b1;
    stat.retain_released = 1'b1;
    for (int i = C_RETAINED; i <= C_RETAIN_FREED; i++) model_count[i]++;
    @(negedge clk);
    idle_stat();
    @(negedge clk);
    check_all("four retention events in one cycle");
    // an event is not in a read whose setup phase is the cycle after it
    idle_stat();
    stat.combined = 1'b1;
    @(negedge clk);
    idle_stat();
    check_reg(A_CNT_COMBINED, 32'(model_count[C_COMBINED]), "CNT_COMBINED one cycle late");
    model_count[C_COMBINED]++;
    check_reg(A_CNT_COMBINED, 32'(model_count[C_COMBINED]), "CNT_COMBINED counted");
    // events in the cycle before a clear and in its cycle are lost, the next one counts
    idle_stat();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_CTRL;
    pwdata = CTRL_STATS_CLR;
    pstrb = 4'hf;
    stat.retained = 1'b1;
    stat.retain_released = 1'b1;
    @(negedge clk);
    idle_stat();
    penable = 1'b1;
    stat.combined = 1'b1;
    stat.retained = 1'b1;
    @(negedge clk);
    idle_stat();
    bus_idle();
    stat.combined_clean  = 1'b1;
    stat.retain_released = 1'b1;
    @(negedge clk);
    idle_stat();
    for (int i = 0; i < NUM_COUNTERS; i++) model_count[i] = 0;
    model_count[C_COMBINED_CLEAN] = 1;
    model_count[C_RETAIN_FREED]   = 1;
    check_all("retention events around STATS_CLR");
    write_reg(A_CTRL, CTRL_STATS_CLR);
    check_all("retention counters after STATS_CLR");
    // a short counter holds at its limit
    use_short = 1'b1;
    write_reg(A_CTRL, CTRL_STATS_CLR);
    idle_stat();
    stat.retained = 1'b1;
    stat.retain_released = 1'b1;
    repeat (254) @(negedge clk);
    idle_stat();
    repeat (2) @(negedge clk);
    check_reg(A_CNT_RETAINED, 32'hfe, "short CNT_RETAINED below its limit");
    stat.retained = 1'b1;
    @(negedge clk);
    idle_stat();
    repeat (2) @(negedge clk);
    check_reg(A_CNT_RETAINED, 32'hff, "short CNT_RETAINED at its limit");
    check_reg(A_CNT_RETAIN_FREED, 32'hfe, "short CNT_RETAIN_FREED");
    stat.retained = 1'b1;
    stat.retain_released = 1'b1;
    repeat (3) @(negedge clk);
    idle_stat();
    repeat (2) @(negedge clk);
    check_reg(A_CNT_RETAINED, 32'hff, "short CNT_RETAINED held at its limit");
    check_reg(A_CNT_RETAIN_FREED, 32'hff, "short CNT_RETAIN_FREED held at its limit");
    write_reg(A_CTRL, CTRL_STATS_CLR);
    check_reg(A_CNT_RETAINED, 0, "short CNT_RETAINED after STATS_CLR");
    use_short = 1'b0;
    write_reg(A_CTRL, CTRL_STATS_CLR);
    for (int i = 0; i < NUM_COUNTERS; i++) model_count[i] = 0;
    check_all("after retention counters");
    case_end();

    case_begin("interrupt");
    write_reg(12'h020, IRQ_ALL);
    write_reg(12'h01C, 32'h0);
    drive_events(40, 50);
    if (irq) fail("irq with nothing enabled");
    check_reg(12'h020, model_read(12'h020));
    while (model_queue.size() != 0) write_reg(12'h038, 0);
    for (int bit_index = 0; bit_index < NUM_IRQ; bit_index++) begin
      write_reg(12'h020, IRQ_ALL);
      write_reg(12'h01C, 32'(1) << bit_index);
      if (irq) fail($sformatf("irq high with status clear, enable bit %0d", bit_index));
      idle_stat();
      case (bit_index)
        0: begin
          stat.rec_valid = 1'b1;
          stat.rec = '0;
          stat.rec[DB_CLEAN] = 1'b1;
        end
        1: ;
        2: stat.drop_block = 1'b1;
        3: stat.preempt = 1'b1;
        4: stat.deadline = 1'b1;
        5: stat.erase_off = 1'b1;
        6: begin
          stat.rec_valid = 1'b1;
          stat.rec = '0;
          stat.rec[DB_FAILED] = 1'b1;
        end
        7: stat.full_rewrite = 1'b1;
        8: stat.host_err = 1'b1;
        9: stat.redecoded = 1'b1;
        default: ;
      endcase
      if (bit_index == 1) begin
        // overflow needs a full queue
        while (model_queue.size() < 16) begin
          stat.rec_valid = 1'b1;
          stat.rec = '0;
          model_queue.push_back(stat.rec);
          @(negedge clk);
        end
        stat.rec_valid = 1'b1;
      end
      @(negedge clk);
      idle_stat();
      #1;
      if (!irq) fail($sformatf("irq low after event %0d", bit_index));
      write_reg(12'h020, 32'(1) << bit_index, (bit_index < 8) ? 4'he : 4'hd);
      #1;
      if (!irq) fail($sformatf("irq cleared without the strobe, bit %0d", bit_index));
      write_reg(12'h020, 32'(1) << bit_index);
      #1;
      if (irq) fail($sformatf("irq stuck after clear, bit %0d", bit_index));
    end
    // a clear in the same cycle as a set leaves the bit set
    write_reg(12'h01C, 32'h04);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h020;
    pwdata = 32'h04;
    pstrb = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    stat.drop_block = 1'b1;
    @(negedge clk);
    stat.drop_block = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    #1;
    if (!irq) fail("clear beat a set in the same cycle");
    read_reg(12'h020, value);
    if (!value[2]) fail("DROPPED cleared by a write in the cycle of its event");
    while (model_queue.size() != 0) write_reg(12'h038, 0);
    write_reg(12'h020, IRQ_ALL);
    write_reg(12'h01C, 32'h0);
    case_end();

    case_begin("back-to-back accesses");
    // clear the counts of the interrupt case, which the model does not keep
    write_reg(A_CTRL, 32'h200);
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    for (int n = 0; n < 6; n++) push_read_record(16'($urandom), 8'($urandom));
    drive_events(20, 50);
    // let the last events reach the counters, which read the setup-phase value
    repeat (2) @(negedge clk);
    for (int n = 0; n < 600; n++) begin
      logic [11:0] addr;
      logic [31:0] data;
      addr = random_rw_addr();
      data = $urandom;
      if (addr == A_CTRL) data &= 32'h201;
      case ($urandom_range(
          6
      ))
        0: write_reg(addr, data, 4'($urandom), 1'b0, 1'b1);
        1: check_reg(addr, model_read(addr), "back-to-back read", 1'b1);
        2: begin
          addr = 12'(4 * $urandom_range(NUM_REGS - 1));
          check_reg(addr, model_read(addr), "back-to-back read of the map", 1'b1);
        end
        3: begin
          write_reg(addr, data, 4'($urandom), 1'b0, 1'b1);
          check_reg(addr, model_read(addr), "read right after a write", 1'b1);
        end
        4: write_reg(A_BSQ_POP, data, 4'hf, 1'b0, 1'b1);
        5: write_reg(A_IRQ_STATUS, data, 4'($urandom), 1'b0, 1'b1);
        default: begin
          read_reg(A_END + 12'(4 * $urandom_range(3)), value, 1'b1, 1'b1);
          if (value !== 32'h0) fail($sformatf("back-to-back bad read returned %08x", value));
        end
      endcase
    end
    bus_idle();
    @(negedge clk);
    check_all("after back-to-back accesses");
    check_cfg();
    case_end();

    case_begin("read after write");
    for (int n = 0; n < 200; n++) begin
      logic [11:0] addr;
      logic [31:0] data;
      addr = random_rw_addr();
      data = (n % 4 == 0) ? 32'($urandom_range(40)) : $urandom;
      if (addr == A_CTRL) data &= 32'h001;
      write_reg(addr, data, (n % 3 == 0) ? 4'($urandom) : 4'hf, 1'b0, 1'b1);
      check_reg(addr, model_read(addr), "same register", 1'b1);
      bus_idle();
      @(negedge clk);
    end
    // WR_BLOCK reads the written number before the write path has taken it
    write_reg(A_WR_BLOCK, 32'h00005a5a, 4'hf, 1'b0, 1'b1);
    check_reg(A_WR_BLOCK, 32'h5a5a, "WR_BLOCK right after a write", 1'b1);
    write_reg(A_WR_BLOCK, 32'h0000a500, 4'b0010, 1'b0, 1'b1);
    check_reg(A_WR_BLOCK, 32'ha55a, "WR_BLOCK right after a merged write", 1'b1);
    bus_idle();
    @(negedge clk);
    // IRQ_STATUS right after a clear
    drive_events(30, 60);
    write_reg(A_IRQ_STATUS, 32'h0f0, 4'hf, 1'b0, 1'b1);
    check_reg(A_IRQ_STATUS, model_read(A_IRQ_STATUS), "IRQ_STATUS right after a clear", 1'b1);
    write_reg(A_IRQ_STATUS, IRQ_ALL, 4'hf, 1'b0, 1'b1);
    check_reg(A_IRQ_STATUS, 0, "IRQ_STATUS right after a full clear", 1'b1);
    bus_idle();
    // queue head and level right after a pop
    for (int n = 0; n < 4; n++) push_read_record(16'($urandom), 8'($urandom));
    while (model_queue.size() != 0) begin
      write_reg(A_BSQ_POP, 0, 4'hf, 1'b0, 1'b1);
      check_reg(A_BSQ_DATA0, model_read(A_BSQ_DATA0), "BSQ_DATA0 right after a pop", 1'b1);
      check_reg(A_STATUS, model_read(A_STATUS), "STATUS right after a pop", 1'b1);
    end
    bus_idle();
    // counters right after a clear
    drive_events(30, 60);
    write_reg(A_CTRL, 32'h200, 4'hf, 1'b0, 1'b1);
    check_reg(A_CNT_BLOCKS, 0, "CNT_BLOCKS right after STATS_CLR", 1'b1);
    check_reg(A_CNT_FLAGGED, 0, "CNT_FLAGGED right after STATS_CLR", 1'b1);
    bus_idle();
    @(negedge clk);
    empty_queue();
    check_all("after reads right after writes");
    check_cfg();
    case_end();

    case_begin("changes between the phases");
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    empty_queue();
    read_across_event(A_IRQ_STATUS, EV_DROP, 0, "IRQ_STATUS with an event in the setup phase");
    read_across_event(A_STATUS, EV_RECORD, 0, "STATUS with a push in the setup phase");
    empty_queue();
    read_across_event(A_BSQ_DATA0, EV_RECORD, 0, "BSQ_DATA0 with a push in the setup phase");
    read_across_event(A_CNT_BLOCKS, EV_RECORD, 0, "CNT_BLOCKS with a record in the setup phase");
    read_across_event(12'h05C, EV_LATE, 1, "CNT_LATE with an event before the setup phase");
    read_across_event(12'h05C, EV_LATE, 0, "CNT_LATE with an event in the setup phase");
    read_across_event(A_CNT_RETAINED, EV_RETAIN, 1,
                      "CNT_RETAINED with an event before the setup phase");
    read_across_event(A_CNT_RETAINED, EV_RETAIN, 0,
                      "CNT_RETAINED with an event in the setup phase");
    read_across_event(A_CNT_OVERLAP, EV_OVERLAP, 1,
                      "CNT_OVERLAP with an event before the setup phase");
    read_across_event(A_CNT_OVERLAP, EV_OVERLAP, 0, "CNT_OVERLAP with an event in the setup phase");
    // the status changes at the edge that ends the setup phase, as the sequencer's registers do
    for (int n = 0; n < 2; n++) begin
      logic [31:0] old_status;
      old_status = model_read(A_RETAIN_STATUS);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = A_RETAIN_STATUS;
      pstrb = 4'h0;
      @(posedge clk);
      #1;
      if (n == 0) retain_state(1'b1, 1'b1, 1'b0, 16'h5a5a);
      else retain_state(1'b0, 1'b0, 1'b0, '0);
      @(negedge clk);
      penable = 1'b1;
      #1;
      if (prdata !== old_status)
        fail($sformatf(
             "RETAIN_STATUS change %0d: read %08x, expected the setup-phase value %08x",
             n,
             prdata,
             old_status
             ));
      @(negedge clk);
      bus_idle();
      check_reg(A_RETAIN_STATUS, model_read(A_RETAIN_STATUS), "RETAIN_STATUS, next read");
    end
    empty_queue();
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    check_all("after changes between the phases");
    case_end();

    case_begin("abandoned setup phases");
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    for (int n = 0; n < 3; n++) push_read_record(16'($urandom), 8'($urandom));
    drive_events(20, 50);
    flush_pulses = 0;
    restart_pulses = 0;
    wr_block_pulses = 0;
    arm_pulses = 0;
    release_pulses = 0;
    // reads, which take nothing in the setup phase
    abandon_setup(1'b0, A_BSQ_DATA0, 0);
    abandon_setup(1'b0, A_IRQ_STATUS, 0);
    abandon_setup(1'b0, A_STATUS, 0);
    abandon_setup(1'b0, A_CNT_BLOCKS, 0);
    abandon_setup(1'b0, A_FLAG_LIMIT, 0);
    abandon_setup(1'b0, A_END, 0);
    check_reg(A_ID, 32'h53414D01, "ID after abandoned reads");
    // writes, which take effect only in the access phase
    abandon_setup(1'b1, A_BSQ_POP, 0);
    abandon_setup(1'b1, A_IRQ_STATUS, IRQ_ALL);
    abandon_setup(1'b1, A_CTRL, 32'h301);
    abandon_setup(1'b1, A_CTRL, 32'hc00);
    abandon_setup(1'b1, A_RETAIN, 32'h0);
    abandon_setup(1'b1, 12'h008, 32'd5);
    abandon_setup(1'b1, 12'h014, 32'd64);
    abandon_setup(1'b1, A_FLAG_LIMIT, 32'd3);
    abandon_setup(1'b1, A_WR_BLOCK, 32'h1111);
    abandon_setup(1'b1, A_END, 32'hffffffff);
    if (flush_pulses != 0 || restart_pulses != 0 || wr_block_pulses != 0)
      fail($sformatf(
           "pulses after abandoned writes: flush %0d, restart %0d, WR_BLOCK %0d",
           flush_pulses,
           restart_pulses,
           wr_block_pulses
           ));
    if (arm_pulses != 0 || release_pulses != 0)
      fail($sformatf(
           "retention pulses after abandoned writes: arm %0d, release %0d",
           arm_pulses,
           release_pulses
           ));
    if (cfg.mode_pending) fail("mode pending after an abandoned CTRL write");
    check_all("after abandoned setup phases");
    check_cfg();
    // a setup phase abandoned for another one, the later address is answered
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_BSQ_DATA0;
    pstrb = 4'h0;
    @(negedge clk);
    paddr = 12'h008;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (prdata !== model_read(12'h008) || pslverr)
      fail($sformatf("second setup phase: read %08x, pslverr %0d", prdata, pslverr));
    @(negedge clk);
    bus_idle();
    // an abandoned read, then a read of another register at once
    abandon_setup(1'b0, A_BSQ_DATA1, 0);
    check_reg(12'h010, model_read(12'h010), "read after an abandoned read");
    empty_queue();
    write_reg(A_IRQ_STATUS, IRQ_ALL);
    check_all("after setup phases replaced");
    case_end();

    case_begin("reset then first-cycle access");
    write_reg(12'h008, 77);
    drive_events(50, 50);
    // setup phase in the last reset cycle, access phase in the first cycle after it
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    #1;
    if (pready) fail("pready high in reset");
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h008;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    if (!pready) fail("pready low in the first cycle after reset");
    if (prdata != 350) fail($sformatf("CAP after reset reads %0d", prdata));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    model_reset();
    check_all("after reset");
    // a write in the first cycle after another reset
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h010;
    pwdata = 32'd99;
    pstrb = 4'hf;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    model_reset();
    model_reg[4] = 99;
    check_all("write in the first cycle after reset");
    // the retention registers in the first cycle after reset
    write_reg(A_RETAIN, 0);
    drive_events(20, 60);
    rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_RETAIN;
    pstrb = 4'h0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    if (prdata !== 32'h1 || pslverr)
      fail($sformatf("RETAIN in the first cycle after reset: %08x, pslverr %0d", prdata, pslverr));
    @(negedge clk);
    bus_idle();
    model_reset();
    check_all("RETAIN read in the first cycle after reset");
    drive_events(20, 60);
    rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_CNT_RETAIN_FREED;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    if (prdata !== 32'h0 || pslverr)
      fail($sformatf(
           "CNT_RETAIN_FREED in the first cycle after reset: %08x, pslverr %0d", prdata, pslverr));
    @(negedge clk);
    bus_idle();
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_CTRL;
    pwdata = CTRL_RETAIN_ARM | CTRL_RETAIN_RELEASE;
    pstrb = 4'hf;
    arm_pulses = 0;
    release_pulses = 0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(negedge clk);
    bus_idle();
    if (!cfg.retain_arm || !cfg.retain_release)
      fail("no retention pulses after a write in the first cycle after reset");
    repeat (2) @(negedge clk);
    if (arm_pulses != 1 || release_pulses != 1)
      fail($sformatf(
           "%0d arm and %0d release pulses after a write in the first cycle after reset",
           arm_pulses,
           release_pulses
           ));
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_RETAIN;
    pwdata = 32'h0;
    pstrb = 4'hf;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(negedge clk);
    bus_idle();
    model_reset();
    model_reg[47] = 0;
    check_all("RETAIN written in the first cycle after reset");
    check_cfg();
    case_end();

    case_begin("decode contexts");
    // writes of 0 to 3, with random upper bits, store 1, 1, 2 and 2
    for (int n = 0; n < 12; n++) begin
      automatic int stored[4] = '{1, 1, 2, 2};
      automatic logic [1:0] written = 2'(n % 4);
      write_reg(A_DECODE, {30'($urandom), written});
      check_reg(A_DECODE, stored[written], $sformatf("DECODE after a write of %0d", written));
      if (cfg.two_contexts !== (stored[written] == 2))
        fail($sformatf("two_contexts %0d after a DECODE write of %0d", cfg.two_contexts, written));
    end
    // a write without byte 0 leaves the field
    write_reg(A_DECODE, 32'h0000_0001, 4'b1110);
    check_reg(A_DECODE, 2, "DECODE after a write without byte 0");

    // the new value is in force from the edge that ends the access phase
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_DECODE;
    pwdata = 32'h1;
    pstrb = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (cfg.two_contexts !== 1'b1) fail("DECODE changed before the end of its access phase");
    @(negedge clk);
    bus_idle();
    model_write(A_DECODE, 32'h1, 4'hf);
    if (cfg.two_contexts !== 1'b0) fail("DECODE of 1 not in force after its access phase");
    write_reg(A_DECODE, 32'h2);
    if (cfg.two_contexts !== 1'b1) fail("DECODE of 2 not in force after its access phase");

    // CTX_BUSY follows the sequencer, sampled in the setup phase like the other STATUS fields
    for (int v = 0; v < 4; v++) begin
      stat.ctx_busy = 2'(v);
      @(negedge clk);
      read_reg(A_STATUS, value);
      if (value[17:16] !== 2'(v)) fail($sformatf("STATUS %08x with contexts %02b busy", value, v));
      check_reg(A_STATUS, model_read(A_STATUS), "STATUS with CTX_BUSY");
    end
    stat.ctx_busy = 2'b01;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_STATUS;
    pstrb = 4'h0;
    @(negedge clk);
    stat.ctx_busy = 2'b10;
    penable = 1'b1;
    #1;
    if (prdata[17:16] !== 2'b01)
      fail($sformatf("STATUS %08x, CTX_BUSY not the setup-phase value 01", prdata));
    @(negedge clk);
    bus_idle();
    stat.ctx_busy = 2'b00;

    // CNT_OVERLAP counts every pulse and clears with STATS_CLR
    write_reg(A_CTRL, CTRL_STATS_CLR);
    check_reg(A_CNT_OVERLAP, 0, "CNT_OVERLAP after STATS_CLR");
    retain_event_alone(C_OVERLAP, 5);
    check_reg(A_CNT_OVERLAP, 5, "CNT_OVERLAP after 5 pulses");
    drive_events(200, 50);
    idle_stat();
    repeat (2) @(negedge clk);
    check_all("counters with overlap events");
    write_reg(A_CTRL, CTRL_STATS_CLR);
    check_reg(A_CNT_OVERLAP, 0, "CNT_OVERLAP after a second STATS_CLR");
    // a short counter holds at its limit
    use_short = 1'b1;
    write_reg(A_CTRL, CTRL_STATS_CLR);
    idle_stat();
    stat.overlap = 1'b1;
    repeat (254) @(negedge clk);
    idle_stat();
    repeat (2) @(negedge clk);
    check_reg(A_CNT_OVERLAP, 32'hfe, "short CNT_OVERLAP below its limit");
    stat.overlap = 1'b1;
    repeat (3) @(negedge clk);
    idle_stat();
    repeat (2) @(negedge clk);
    check_reg(A_CNT_OVERLAP, 32'hff, "short CNT_OVERLAP held at its limit");
    write_reg(A_CTRL, CTRL_STATS_CLR);
    use_short = 1'b0;
    write_reg(A_CTRL, CTRL_STATS_CLR);

    // ACCUM drives its enable, and each accumulation counter counts alone and clears
    write_reg(A_ACCUM, 32'h0);
    check_reg(A_ACCUM, 0, "ACCUM after a write of 0");
    check_cfg();
    write_reg(A_ACCUM, 32'hfffffffe, 4'h1);
    check_reg(A_ACCUM, 0, "ACCUM after a write of bit 0 low");
    write_reg(A_ACCUM, 32'h00000001, 4'h2);
    check_reg(A_ACCUM, 0, "ACCUM after a write without the strobe of byte 0");
    write_reg(A_ACCUM, 32'hffffffff);
    check_reg(A_ACCUM, 1, "ACCUM after a write of all ones");
    check_cfg();
    write_reg(A_CTRL, CTRL_STATS_CLR);
    for (int c = C_ACC_FB_DISABLED; c <= C_ACC_FB_OVF; c++) begin
      retain_event_alone(c, 3 + c - C_ACC_FB_DISABLED);
      check_reg(counter_addr(c), 3 + c - C_ACC_FB_DISABLED, $sformatf(
                "accumulation fallback counter %0d", c));
    end
    for (int n = 0; n < 20; n++) begin
      logic [127:0] r;
      r = random_record(1'b1);
      r[DB_ACCUMULATED] = (n % 3) != 0;
      idle_stat();
      stat.rec_valid = 1'b1;
      stat.rec = r;
      model_record(r, 1'b0, '0);
      @(negedge clk);
      idle_stat();
      @(negedge clk);
    end
    repeat (2) @(negedge clk);
    check_all("counters after accumulated records");
    if (model_count[C_ACCUM] == 0) fail("no accumulated read record was counted");
    empty_queue();
    write_reg(A_CTRL, CTRL_STATS_CLR);
    for (int c = C_ACCUM; c <= C_ACC_FB_OVF; c++) begin
      check_reg(counter_addr(c), 0, $sformatf("accumulation counter %0d after STATS_CLR", c));
    end
    use_short = 1'b1;
    write_reg(A_CTRL, CTRL_STATS_CLR);
    idle_stat();
    stat.acc_fb_ovf = 1'b1;
    repeat (300) @(negedge clk);
    idle_stat();
    repeat (2) @(negedge clk);
    check_reg(A_CNT_ACC_FB_OVF, 32'hff, "short CNT_ACC_FB_OVF held at its limit");
    write_reg(A_CTRL, CTRL_STATS_CLR);
    use_short = 1'b0;
    write_reg(A_CTRL, CTRL_STATS_CLR);

    // the map ends at 0x0F4
    read_reg(A_DECODE, value);
    read_reg(A_CNT_OVERLAP, value);
    read_reg(A_END, value, 1'b1);
    if (value !== 32'h0) fail($sformatf("read of %03x returned %08x", A_END, value));
    write_reg(A_END, 32'hffffffff, 4'hf, 1'b1);
    write_reg(A_CNT_OVERLAP, 32'hffffffff);
    check_all("after writes at the end of the map");
    check_cfg();
    case_end();

    repeat (4) @(negedge clk);
    unit_finish();
  end

endmodule
