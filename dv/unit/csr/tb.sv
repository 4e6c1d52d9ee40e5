// Register block testbench

module tb;
  import sam_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SHORT_W = 8;
  localparam int NUM_COUNTERS = 14;
  localparam int NUM_REGS = 30;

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

  bind sam_csr sam_csr_checker u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pready(pready),
      .pslverr(pslverr),
      .flush(cfg.flush),
      .dtd_restart(cfg.dtd_restart)
  );

  // scoreboard state
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int case_errors;
  string case_name;

  // reference register model
  logic [31:0] model_reg[NUM_REGS];
  longint model_count[NUM_COUNTERS];
  logic [127:0] model_queue[$];
  int flush_pulses = 0;
  int restart_pulses = 0;

  function automatic int reg_index(logic [11:0] addr);
    return int'(addr >> 2);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors < 60) $display("[%0d] ERROR %s: %s", cycle, case_name, message);
  endtask

  task automatic begin_case(string name);
    case_name   = name;
    case_errors = errors;
    $display("[%0d] case %s", cycle, name);
  endtask

  task automatic end_case();
    if (errors == case_errors) begin
      passed++;
      $display("[%0d] case %s passed", cycle, case_name);
    end else begin
      failed++;
      $display("[%0d] case %s FAILED (%0d errors)", cycle, case_name, errors - case_errors);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("csr: watchdog expired at cycle %0d", cycle);
      $fatal(1, "csr: %0d passed, %0d failed", passed, failed + 1);
    end
  end

  // count command pulses
  always @(negedge clk) begin
    if (rst_n) begin
      if (cfg.flush) flush_pulses++;
      if (cfg.dtd_restart) restart_pulses++;
    end
  end

  // one APB transfer, setup then access
  bit push_in_access = 1'b0;
  logic [127:0] push_record;
  bit use_short = 1'b0;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error);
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
    psel = 1'b0;
    psel_short = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                           bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    apb(1'b1, addr, data, strb, unused, error);
    if (error != expect_error)
      fail($sformatf("write %03x: pslverr %0d, expected %0d", addr, error, expect_error));
    if (!expect_error) model_write(addr, data, strb);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb(1'b0, addr, '0, '0, data, error);
    if (error != expect_error)
      fail($sformatf("read %03x: pslverr %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string what = "");
    logic [31:0] value;
    read_reg(addr, value);
    if (value !== expected)
      fail($sformatf("%s read %03x = %08x, expected %08x", what, addr, value, expected));
  endtask

  // model a write, with strobes, clamps and side effects
  task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    int index;
    index  = reg_index(addr);
    merged = model_reg[index];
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
      12'h01C: model_reg[7] = merged & 32'h7f;
      12'h020: if (strb[0]) model_reg[8] = model_reg[8] & ~(data & 32'h7f);
      12'h038: if (model_queue.size() != 0) void'(model_queue.pop_front());
      default: ;
    endcase
  endtask

  function automatic logic [31:0] model_read(logic [11:0] addr, bit short_counters = 1'b0);
    int index;
    index = reg_index(addr);
    if (addr >= 12'h040) begin
      longint limit;
      limit = short_counters ? (64'd1 << SHORT_W) - 1 : 64'hffffffff;
      return 32'((model_count[index-16] > limit) ? limit : model_count[index-16]);
    end
    case (addr)
      12'h024:
      return {19'b0, 5'(model_queue.size()), 3'b0, cfg.mode_write, stat.idle, stat.free_slots};
      12'h028: return (model_queue.size() != 0) ? model_queue[0][31:0] : 0;
      12'h02C: return (model_queue.size() != 0) ? model_queue[0][63:32] : 0;
      12'h030: return (model_queue.size() != 0) ? model_queue[0][95:64] : 0;
      12'h034: return (model_queue.size() != 0) ? model_queue[0][127:96] : 0;
      12'h03C: return dtd.dead;
      default: return model_reg[index];
    endcase
  endfunction

  task automatic model_reset();
    for (int i = 0; i < NUM_REGS; i++) model_reg[i] = 0;
    model_reg[0] = 32'h53414D01;
    model_reg[2] = 350;
    model_reg[3] = 34880;
    model_reg[4] = 33;
    model_reg[5] = 32;
    model_reg[6] = 32'h00040000;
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
  endtask

  task automatic idle_stat();
    stat.rec_valid = 1'b0;
    stat.rec = '0;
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
  endtask

  function automatic logic [127:0] random_record(bit allow_drop);
    logic [127:0] r;
    r = {$urandom, $urandom, $urandom, $urandom};
    r[DB_DROPPED] = allow_drop && ($urandom_range(3) == 0);
    if (r[DB_DROPPED]) r[DB_FAILED] = 1'b0;
    return r;
  endfunction

  // random events for some cycles, counted by the model
  task automatic drive_events(int cycles, int pct, bit heavy = 1'b0);
    for (int n = 0; n < cycles; n++) begin
      bit drop;
      idle_stat();
      if ($urandom_range(99) < pct) begin
        stat.rec_valid = 1'b1;
        stat.rec = random_record(1'b1);
      end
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

      // model
      drop = stat.rec[DB_DROPPED];
      if (stat.rec_valid) begin
        if (model_queue.size() < 16) begin
          model_queue.push_back(stat.rec);
          model_reg[8][0] = 1'b1;
        end else begin
          model_reg[8][1] = 1'b1;
          model_count[13]++;
        end
        if (stat.rec[DB_FAILED]) model_reg[8][6] = 1'b1;
        if (!drop) begin
          model_count[0]++;
          if (stat.rec[DB_CLEAN]) model_count[1]++;
          if (stat.rec[DB_FAILED]) model_count[2]++;
          if (stat.rec[DB_PREEMPT] || stat.rec[DB_DEADLINE]) model_count[3]++;
        end
      end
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

  int seed;
  logic [31:0] value;
  bit error;
  logic [11:0] bad_addresses[8] = '{
      12'h078,
      12'h07C,
      12'h100,
      12'hFFC,
      12'h001,
      12'h006,
      12'h00B,
      12'h03F
  };

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("csr: seed %0d", seed);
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
    stat.idle = 1'b1;
    dtd.dead = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (pready || irq) fail("pready or irq high in reset");
    rst_n = 1'b1;
    model_reset();
    @(negedge clk);

    begin_case("reset values");
    check_all("reset");
    check_reg(12'h024, 32'h0000000E, "STATUS");
    check_cfg();
    if (cfg.mode_write || cfg.flush || cfg.dtd_restart) fail("cfg pulses or mode at reset");
    end_case();

    begin_case("read write");
    for (int n = 0; n < 200; n++) begin
      logic [11:0] addr;
      logic [31:0] data;
      addr = 12'(4 * $urandom_range(7, 1));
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
    check_cfg();
    end_case();

    begin_case("byte strobes");
    for (int n = 0; n < 300; n++) begin
      logic [11:0] addr;
      addr = 12'(4 * $urandom_range(7, 1));
      write_reg(addr, (addr == 12'h004) ? ($urandom & 32'hfffffcff) : $urandom, 4'($urandom));
      check_reg(addr, model_read(addr));
    end
    check_cfg();
    end_case();

    begin_case("read-only registers");
    dtd.dead = $urandom;
    for (int i = 0; i < NUM_REGS; i++) begin
      logic [11:0] addr;
      addr = 12'(4 * i);
      if (addr == 12'h000 || addr == 12'h024 || (addr >= 12'h028 && addr <= 12'h034) || addr >= 12'h03C) begin
        write_reg(addr, $urandom);
      end
    end
    check_all("after writes to read-only registers");
    dtd.dead = $urandom;
    check_reg(12'h03C, dtd.dead, "DEAD_TRACKS");
    end_case();

    begin_case("slave errors");
    foreach (bad_addresses[i]) begin
      write_reg(bad_addresses[i], 32'hffffffff, 4'hf, 1'b1);
      read_reg(bad_addresses[i], value, 1'b1);
      if (value != 0) fail($sformatf("read of %03x returned %08x", bad_addresses[i], value));
    end
    check_all("after bad accesses");
    end_case();

    begin_case("flush and restart pulses");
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
    check_cfg();
    end_case();

    begin_case("mode change when idle");
    stat.idle = 1'b0;
    stat.free_slots = 3'd2;
    write_reg(12'h004, 32'h1);
    repeat (5) @(negedge clk);
    if (cfg.mode_write) fail("mode changed while busy");
    check_reg(12'h024, {19'b0, 5'(model_queue.size()), 3'b0, 1'b0, 1'b0, 3'd2}, "STATUS busy");
    stat.idle = 1'b1;
    stat.free_slots = 3'd6;
    repeat (2) @(negedge clk);
    if (!cfg.mode_write) fail("mode did not follow when idle");
    check_reg(12'h024, {19'b0, 5'(model_queue.size()), 3'b0, 1'b1, 1'b1, 3'd6}, "STATUS idle");
    write_reg(12'h004, 32'h0);
    repeat (2) @(negedge clk);
    if (cfg.mode_write) fail("mode did not return to read");
    end_case();

    begin_case("status queue");
    write_reg(12'h020, 32'h7f);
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
      model_count[0]++;
      if (stat.rec[DB_CLEAN]) model_count[1]++;
      if (stat.rec[DB_FAILED]) model_count[2]++;
      if (stat.rec[DB_PREEMPT] || stat.rec[DB_DEADLINE]) model_count[3]++;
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
    model_count[0]++;
    if (push_record[DB_CLEAN]) model_count[1]++;
    if (push_record[DB_FAILED]) model_count[2]++;
    if (push_record[DB_FAILED]) model_reg[8][6] = 1'b1;
    if (push_record[DB_PREEMPT] || push_record[DB_DEADLINE]) model_count[3]++;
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
    model_count[0]++;
    if (push_record[DB_CLEAN]) model_count[1]++;
    if (push_record[DB_FAILED]) model_count[2]++;
    if (push_record[DB_FAILED]) model_reg[8][6] = 1'b1;
    if (push_record[DB_PREEMPT] || push_record[DB_DEADLINE]) model_count[3]++;
    check_all("push into empty queue with pop");
    end_case();

    begin_case("counters");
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
    end_case();

    begin_case("counter saturation");
    use_short = 1'b1;
    write_reg(12'h004, 32'h200);
    for (int i = 0; i < NUM_COUNTERS; i++) model_count[i] = 0;
    drive_events(300, 100, 1'b1);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      logic [11:0] addr;
      addr = 12'(12'h040 + 4 * i);
      check_reg(addr, model_read(addr, 1'b1), "short counter");
    end
    read_reg(12'h058, value);
    if (value != 32'hff) fail($sformatf("CNT_COL_CORR %08x, not saturated", value));
    use_short = 1'b0;
    write_reg(12'h020, 32'h7f);
    end_case();

    begin_case("interrupt");
    write_reg(12'h020, 32'h7f);
    write_reg(12'h01C, 32'h0);
    drive_events(40, 50);
    if (irq) fail("irq with nothing enabled");
    check_reg(12'h020, model_read(12'h020));
    while (model_queue.size() != 0) write_reg(12'h038, 0);
    for (int bit_index = 0; bit_index < 7; bit_index++) begin
      write_reg(12'h020, 32'h7f);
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
      write_reg(12'h020, 32'(1) << bit_index, 4'he);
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
    write_reg(12'h020, 32'h7f);
    write_reg(12'h01C, 32'h0);
    end_case();

    begin_case("reset then first-cycle access");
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
    end_case();

    repeat (4) @(negedge clk);
    if (errors != 0 || failed != 0) begin
      $fatal(1, "csr: %0d passed, %0d failed", passed, failed);
    end
    $display("csr: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
