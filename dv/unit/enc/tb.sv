// Encoder testbench

module tb;
  import sam_pkg::*;
  import sam_model_pkg::*;
  import sam_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int ROW_CYCLES = NUM_SLICES + 1;
  localparam int BLOCK_CYCLES = NUM_ROWS * ROW_CYCLES;
  localparam int HOST_WAIT_CYCLES = BLOCK_CYCLES - HOST_BEATS;
  localparam int ROW_BEATS = NUM_ROWS * NUM_SLICES;

  typedef struct {
    int          handle;
    int          number;
    host_flags_t flags;
  } block_t;

  typedef struct {
    word_t       data;
    logic [15:0] keep;
    logic        last;
  } host_beat_t;

  typedef enum int {
    KIND_NORMAL,
    KIND_SHORT,
    KIND_LONG,
    KIND_KEEP,
    KIND_SHORT_KEEP
  } kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  sam_cfg_if cfg ();
  sam_wrow_if wrow ();
  sam_stat_if stat ();

  logic         hin_tvalid = 1'b0;
  logic         hin_tready;
  word_t        hin_tdata = '0;
  logic  [15:0] hin_tkeep = '0;
  logic         hin_tlast = 1'b0;

  sam_enc dut (
      .clk(clk),
      .rst_n(rst_n),
      .hin_tvalid(hin_tvalid),
      .hin_tready(hin_tready),
      .hin_tdata(hin_tdata),
      .hin_tkeep(hin_tkeep),
      .hin_tlast(hin_tlast),
      .cfg(cfg.sink),
      .wrow(wrow.source),
      .stat(stat.encoder)
  );

  // scoreboard state
  host_beat_t host_q[$];
  block_t expect_q[$];
  int next_number = 1;
  int row_beat = 0;
  int blocks_checked = 0;
  int flagged_blocks = 0;
  int host_err_pulses = 0;

  int host_valid_pct = 100;
  int wrow_ready_pct = 100;
  bit host_enable = 1'b1;

  // figures of the rate window
  int first_cycles[$];
  int host_taken = 0;
  int host_waits = 0;
  int wrow_beats = 0;
  int wrow_idle = 0;
  int reset_release_cycle = -1;
  bit first_access_seen = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) watchdog_expired();
  end

  // host source, holds a beat until it is taken
  always @(posedge clk) begin
    if (hin_tvalid && hin_tready) begin
      void'(host_q.pop_front());
      host_taken++;
      if (cycle == reset_release_cycle) first_access_seen = 1'b1;
    end else if (hin_tvalid && rst_n) begin
      host_waits++;
    end
    if (hin_tvalid && !hin_tready && host_enable) begin
      // keep the offered beat
    end else if (host_enable && host_q.size() != 0 && $urandom_range(99) < host_valid_pct) begin
      hin_tvalid <= 1'b1;
      hin_tdata  <= host_q[0].data;
      hin_tkeep  <= host_q[0].keep;
      hin_tlast  <= host_q[0].last;
    end else begin
      hin_tvalid <= 1'b0;
      hin_tdata  <= random_word();
      hin_tkeep  <= 16'($urandom);
      hin_tlast  <= 1'($urandom);
    end
  end

  // write-row sink
  always @(posedge clk) begin
    wrow.ready <= ($urandom_range(99) < wrow_ready_pct);
  end

  // row beat monitor against the model
  always @(posedge clk) begin
    if (rst_n && wrow.valid && wrow.ready) begin
      wrow_beats++;
      if (expect_q.size() == 0) begin
        fail($sformatf("row beat %0d.%0d with no block expected", wrow.row, wrow.slice));
      end else begin
        int row;
        int slice;
        word_t expected;
        row   = row_beat / NUM_SLICES;
        slice = row_beat % NUM_SLICES;
        for (int k = 0; k < SLICE_COLS; k++) begin
          int col;
          col = SLICE_COLS * slice + k;
          expected[8*k+:8] = (col < NUM_COLS) ? 8'(sm_sent_byte(expect_q[0].handle, row, col)) :
              8'h00;
        end
        if (int'(wrow.row) != row || int'(wrow.slice) != slice) begin
          fail($sformatf("beat %0d.%0d, expected %0d.%0d", wrow.row, wrow.slice, row, slice));
        end
        if (wrow.data !== expected) begin
          fail($sformatf(
               "block %0d row %0d slice %0d: %032x, expected %032x",
               expect_q[0].number,
               row,
               slice,
               wrow.data,
               expected
               ));
        end
        if (wrow.block_first !== (row_beat == 0))
          fail($sformatf("block_first on beat %0d", row_beat));
        if (wrow.block_last !== (row_beat == ROW_BEATS - 1)) begin
          fail($sformatf("block_last on beat %0d", row_beat));
        end
        if (row_beat == ROW_BEATS - 1 && wrow.host_flags !== expect_q[0].flags) begin
          fail($sformatf(
               "block %0d flags %03b, expected %03b",
               expect_q[0].number,
               wrow.host_flags,
               expect_q[0].flags
               ));
        end
        if (row_beat == 0) first_cycles.push_back(cycle);
        row_beat++;
        if (row_beat == ROW_BEATS) begin
          block_t done;
          done = expect_q.pop_front();
          row_beat = 0;
          blocks_checked++;
          if (done.flags != '0) flagged_blocks++;
          $display(
              "[%0d] block %0d: 256 rows checked against the model, flags %03b, %0d errors so far",
              cycle, done.number, done.flags, failed);
          sm_block_free(done.handle);
        end
      end
    end else if (rst_n && !wrow.valid) begin
      wrow_idle++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && stat.host_err) host_err_pulses++;
  end

  // build a block in the model and queue its host beats
  task automatic queue_block(kind_e kind, int short_beat = 0, int keep_beats = 0);
    block_t block;
    host_beat_t beats[$];
    int end_beat;
    block.number = next_number++;
    block.handle = sm_block_new(block.number);
    block.flags  = '0;
    if (block.handle < 0) begin
      fail("model out of handles");
      return;
    end
    end_beat = HOST_BEATS - 1;
    if (kind == KIND_SHORT || kind == KIND_SHORT_KEEP) begin
      end_beat = short_beat;
      block.flags.short_block = 1'b1;
    end
    for (int i = 0; i <= end_beat; i++) begin
      host_beat_t beat;
      for (int k = 0; k < SLICE_COLS; k++)
      beat.data[8*k+:8] = 8'(sm_user_byte(block.handle, 16 * i + k));
      beat.keep = 16'hffff;
      beat.last = (i == end_beat) && (kind != KIND_LONG);
      beats.push_back(beat);
    end
    if (kind == KIND_LONG) block.flags.long_block = 1'b1;

    // bytes with TKEEP low are sent as garbage and must be encoded as zero
    if (kind == KIND_KEEP || kind == KIND_SHORT_KEEP) begin
      block.flags.keep = 1'b1;
      for (int n = 0; n < keep_beats; n++) begin
        int i;
        logic [15:0] keep;
        i = $urandom_range(end_beat);
        do keep = 16'($urandom); while (keep == 16'hffff);
        beats[i].keep = beats[i].keep & keep;
      end
      for (int i = 0; i <= end_beat; i++) begin
        for (int k = 0; k < SLICE_COLS; k++) begin
          if (!beats[i].keep[k]) begin
            sm_set_user(block.handle, 16 * i + k, 0);
            beats[i].data[8*k+:8] = ~beats[i].data[8*k+:8] | 8'h01;
          end
        end
      end
    end

    // bytes past an early TLAST are zero
    for (int k = SLICE_COLS * (end_beat + 1); k < USER_BYTES; k++) sm_set_user(block.handle, k, 0);
    if (sm_encode(block.handle) != 1) fail("model encode");
    foreach (beats[i]) host_q.push_back(beats[i]);
    expect_q.push_back(block);
  endtask

  task automatic wait_done(int limit = 200000);
    int start;
    start = cycle;
    while (expect_q.size() != 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("stuck with %0d blocks left at row beat %0d", expect_q.size(), row_beat));
        return;
      end
    end
    repeat (4) @(negedge clk);
    if (!stat.enc_idle) fail("not idle after the last block");
    if (host_q.size() != 0) fail($sformatf("%0d host beats left over", host_q.size()));
  endtask

  task automatic clear_scoreboard();
    while (expect_q.size() != 0) begin
      block_t block;
      block = expect_q.pop_front();
      sm_block_free(block.handle);
    end
    host_q.delete();
    row_beat = 0;
  endtask

  task automatic check_host_err();
    if (host_err_pulses != flagged_blocks) begin
      fail($sformatf("%0d host error pulses for %0d flagged blocks", host_err_pulses, flagged_blocks
           ));
    end
  endtask

  initial begin
    unit_start("enc");
    void'($urandom(seed));
    sm_init(seed);
    cfg.mode_write = 1'b1;
    cfg.mode_pending = 1'b0;
    cfg.cap = '0;
    cfg.deadline = '0;
    cfg.vote_thr = '0;
    cfg.dtd_window = '0;
    cfg.dtd_dead_thr = '0;
    cfg.dtd_live_thr = '0;
    cfg.flush = 1'b0;
    cfg.dtd_restart = 1'b0;
    cfg.wr_block = '0;
    cfg.wr_block_we = 1'b0;
    cfg.retry_limit = '0;
    cfg.vfy_timeout = '0;
    cfg.hold_cycles = '0;

    // a beat offered through reset is taken in the first cycle after it
    case_begin("reset and first access");
    queue_block(KIND_NORMAL);
    repeat (6) @(negedge clk);
    if (hin_tready || wrow.valid || stat.host_err) fail("ports active in reset");
    if (!hin_tvalid) fail("host beat not offered in reset");
    reset_release_cycle = cycle;
    rst_n = 1'b1;
    wait_done();
    if (!first_access_seen) fail("beat not taken in the first cycle after reset");
    case_end();

    // back to back at one host beat per cycle and no stall from the write side
    case_begin("full rate");
    for (int n = 0; n < 5; n++) queue_block(KIND_NORMAL);
    first_cycles.delete();
    begin
      int window_start;
      int taken_start;
      int waits_start;
      int beats_start;
      int idle_start;
      int spacing;
      wait (first_cycles.size() == 2);
      window_start = cycle;
      taken_start  = host_taken;
      waits_start  = host_waits;
      beats_start  = wrow_beats;
      idle_start   = wrow_idle;
      wait (first_cycles.size() == 5);
      for (int n = 1; n < 5; n++) begin
        spacing = first_cycles[n] - first_cycles[n-1];
        $display("[%0d] block start to block start: %0d cycles", cycle, spacing);
        if (spacing != BLOCK_CYCLES)
          fail($sformatf("block took %0d cycles, expected %0d", spacing, BLOCK_CYCLES));
      end
      $display(
          "[%0d] over 3 blocks: %0d host beats, host waited %0d cycles, %0d row beats, %0d idle cycles",
          cycle, host_taken - taken_start, host_waits - waits_start, wrow_beats - beats_start,
          wrow_idle - idle_start);
      if (host_taken - taken_start != 3 * HOST_BEATS) fail("host beats per block");
      if (host_waits - waits_start > 3 * HOST_WAIT_CYCLES) begin
        fail($sformatf(
             "host held back %0d cycles, expected at most %0d",
             host_waits - waits_start,
             3 * HOST_WAIT_CYCLES
             ));
      end
      if (wrow_idle - idle_start != 3 * NUM_ROWS) fail("more than one bubble per row");
    end
    wait_done();
    case_end();

    case_begin("host gaps");
    host_valid_pct = 55;
    for (int n = 0; n < 3; n++) queue_block(KIND_NORMAL);
    wait_done();
    case_end();

    case_begin("write stalls");
    host_valid_pct = 90;
    wrow_ready_pct = 40;
    for (int n = 0; n < 3; n++) queue_block(KIND_NORMAL);
    wait_done(400000);
    case_end();

    // long stalls, the host must be held back and nothing lost
    case_begin("long write stalls");
    host_valid_pct = 100;
    wrow_ready_pct = 100;
    for (int n = 0; n < 2; n++) queue_block(KIND_NORMAL);
    fork
      begin
        while (expect_q.size() != 0) begin
          int taken;
          repeat ($urandom_range(50, 400)) @(negedge clk);
          wrow_ready_pct = 0;
          repeat (8) @(negedge clk);
          taken = host_taken;
          repeat ($urandom_range(50, 300)) @(negedge clk);
          if (host_taken != taken) fail("host beats taken while the write side is stalled");
          wrow_ready_pct = 100;
        end
      end
      wait_done(400000);
    join
    case_end();

    case_begin("framing");
    host_valid_pct  = 85;
    wrow_ready_pct  = 80;
    flagged_blocks  = 0;
    host_err_pulses = 0;
    queue_block(KIND_SHORT, 0);
    queue_block(KIND_SHORT, 1300);
    queue_block(KIND_LONG);
    queue_block(KIND_KEEP, 0, 5);
    queue_block(KIND_SHORT_KEEP, 2420, 3);
    queue_block(KIND_NORMAL);
    wait_done(400000);
    repeat (4) @(negedge clk);
    check_host_err();
    case_end();

    // no intake in read mode, and no new block while a mode change is pending
    case_begin("mode");
    host_valid_pct = 100;
    wrow_ready_pct = 100;
    cfg.mode_write = 1'b0;
    queue_block(KIND_NORMAL);
    repeat (50) @(negedge clk);
    if (host_taken != 0 && hin_tready) fail("host taken in read mode");
    if (host_q.size() != HOST_BEATS) fail("host beats taken in read mode");
    cfg.mode_write   = 1'b1;
    cfg.mode_pending = 1'b1;
    repeat (50) @(negedge clk);
    if (host_q.size() != HOST_BEATS) fail("first beat taken with a mode change pending");
    if (!stat.enc_idle) fail("not idle before the first beat");
    cfg.mode_pending = 1'b0;
    wait (host_q.size() == HOST_BEATS - 600);
    @(negedge clk);
    if (stat.enc_idle) fail("idle in mid-block");
    cfg.mode_pending = 1'b1;
    queue_block(KIND_NORMAL);
    wait (expect_q.size() == 1);
    repeat (50) @(negedge clk);
    if (host_q.size() != HOST_BEATS) fail("next block started with a mode change pending");
    if (!stat.enc_idle) fail("not idle after the block with a mode change pending");
    cfg.mode_pending = 1'b0;
    wait_done();
    case_end();

    // reset with a block half sent, then a beat in the first cycle after reset
    case_begin("reset in mid-block");
    host_valid_pct = 90;
    wrow_ready_pct = 70;
    queue_block(KIND_NORMAL);
    queue_block(KIND_NORMAL);
    wait (row_beat > 1500);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    host_enable = 1'b0;
    repeat (3) @(negedge clk);
    if (hin_tready || wrow.valid || stat.host_err) fail("ports active in reset");
    clear_scoreboard();
    first_access_seen = 1'b0;
    host_enable = 1'b1;
    host_valid_pct = 100;
    queue_block(KIND_SHORT_KEEP, 1800, 4);
    queue_block(KIND_NORMAL);
    repeat (2) @(negedge clk);
    reset_release_cycle = cycle;
    rst_n = 1'b1;
    host_valid_pct = 90;
    wait_done(400000);
    if (!first_access_seen) fail("beat not taken in the first cycle after reset");
    case_end();

    case_begin("random run");
    flagged_blocks  = 0;
    host_err_pulses = 0;
    for (int n = 0; n < 6; n++) begin
      kind_e kind;
      kind = kind_e'($urandom_range(KIND_SHORT_KEEP));
      queue_block(kind, $urandom_range(HOST_BEATS - 2), $urandom_range(1, 8));
    end
    fork
      begin
        while (expect_q.size() != 0) begin
          host_valid_pct = $urandom_range(30, 100);
          wrow_ready_pct = $urandom_range(20, 100);
          repeat ($urandom_range(100, 3000)) @(negedge clk);
        end
      end
      wait_done(600000);
    join
    repeat (4) @(negedge clk);
    check_host_err();
    case_end();

    $display("enc: %0d blocks checked", blocks_checked);
    unit_finish();
  end

endmodule
