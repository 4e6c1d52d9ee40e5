// Key equation solver testbench

module tb;
  import sam_pkg::*;
  import sam_coldec_tb_pkg::*;
  import sam_unit_pkg::*;

  localparam int NumCores = 2;
  localparam int CycleLimit = 600000;
  localparam int BudgetCycles = 40;
  localparam int PlainCycles = 33;
  localparam int FrontCycles = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  sam_blkctx_if ctx ();
  sam_coljob_if job ();
  sam_keyeq_if key ();
  sam_stat_if stat ();

  sam_kes u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx.sink),
      .job  (job.sink),
      .key  (key.source),
      .stat (stat.solver)
  );

  // test state
  int next_col;
  int job_rate;
  int ready_rate;
  bit measure_latency;
  bit reset_request;
  int reset_hold;
  column_case_t send_q[$];
  column_case_t in_flight[int];
  int accept_cycle[int];
  bit seen_valid[int];

  // per-core accounting
  bit core_busy[NumCores];
  int core_col[NumCores];
  int core_cycles[NumCores];
  int core_expect[NumCores];
  bit core_flagged[NumCores];
  int active_max[NumCores];
  longint active_sum[NumCores];
  int active_jobs[NumCores];
  bit settled;
  int class_max[2];
  longint class_sum[2];
  int class_jobs[2];
  int dropped_count;
  int union_count;
  int latency_max;
  longint latency_sum;
  int latency_count;

  // present the next job
  task automatic present(input column_case_t c);
    job.valid <= 1'b1;
    job.col   <= col_t'(c.col);
    job.flags <= c.flags;
    for (int j = 0; j < 32; j++) job.syn[j] <= c.syn[j];
    in_flight[c.col] = c;
  endtask

  // driver, reset, accounting and key sink, in one process so their order is fixed
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_request && reset_hold == 0) begin
      reset_hold = 3 + cd_rand(4);
    end
    if (reset_hold > 0) begin
      reset_hold = reset_hold - 1;
      rst_n <= 1'b0;
      job.valid <= 1'b0;
      key.ready <= 1'b0;
      in_flight.delete();
      accept_cycle.delete();
      seen_valid.delete();
      for (int i = 0; i < NumCores; i++) core_busy[i] = 1'b0;
      settled = 1'b0;
      if (reset_hold == 0) begin
        // release reset with a job waiting in the first cycle
        reset_request = 1'b0;
        rst_n <= 1'b1;
        if (send_q.size() > 0) present(send_q.pop_front());
      end
    end else if (rst_n) begin
      accept_job();
      count_activity();
      sink_key();
      settled = ctx.active;
      if (!job.valid || job.ready) begin
        if (send_q.size() > 0 && cd_rand(100) < job_rate) begin
          present(send_q.pop_front());
        end else begin
          job.valid <= 1'b0;
        end
      end
    end
  end

  // A column goes straight to its steps when the decode was already on in the cycle before and
  // its flags add no row to E, and through the three-cycle count otherwise.
  task automatic accept_job();
    int started;
    bit flagged;
    if (!(job.valid && job.ready)) return;
    started = -1;
    for (int i = 0; i < NumCores; i++) begin
      if (stat.kes_active[i] && !core_busy[i]) started = i;
    end
    flagged = ctx.flags_en && (job.flags & ~ctx.erase_map) != '0;
    if (started < 0) begin
      fail($sformatf("job col %0d accepted but no core became active", job.col));
    end else begin
      core_busy[started] = 1'b1;
      core_col[started] = int'(job.col);
      core_cycles[started] = 0;
      core_flagged[started] = flagged;
      core_expect[started] = (settled && !flagged) ? PlainCycles : PlainCycles + FrontCycles;
    end
    accept_cycle[int'(job.col)] = cycle;
  endtask

  // solver activity must match the cores' jobs
  task automatic count_activity();
    for (int i = 0; i < NumCores; i++) begin
      if (stat.kes_active[i]) begin
        if (core_busy[i]) begin
          core_cycles[i]++;
        end else begin
          fail($sformatf("core %0d active without a job", i));
        end
      end
    end
  endtask

  task automatic sink_key();
    if (key.valid && !seen_valid.exists(int'(key.col))) begin
      seen_valid[int'(key.col)] = 1'b1;
      if (measure_latency && accept_cycle.exists(int'(key.col))) begin
        int latency;
        latency = int'(cycle) - accept_cycle[int'(key.col)];
        latency_max = latency > latency_max ? latency : latency_max;
        latency_sum += latency;
        latency_count++;
      end
    end
    if (key.valid && key.ready) begin
      check_key();
    end
    key.ready <= cd_rand(100) < ready_rate;
  endtask

  task automatic check_key();
    column_case_t c;
    int col;
    gf_t scale;
    int core;
    bit bad;
    col = int'(key.col);
    if (!in_flight.exists(col)) begin
      fail($sformatf("key for col %0d that is not in flight", col));
      return;
    end
    c = in_flight[col];
    in_flight.delete(col);
    seen_valid.delete(col);
    accept_cycle.delete(col);
    core = -1;
    for (int i = 0; i < NumCores; i++) begin
      if (core_busy[i] && core_col[i] == col) core = i;
    end
    if (core >= 0) begin
      core_busy[core] = 1'b0;
      active_max[core] = core_cycles[core] > active_max[core] ? core_cycles[core] : active_max[core];
      active_sum[core] += core_cycles[core];
      active_jobs[core]++;
      if (core_cycles[core] != core_expect[core]) begin
        fail($sformatf(
             "core %0d took %0d cycles, expected %0d, %s",
             core,
             core_cycles[core],
             core_expect[core],
             case_text(
                 c
             )
             ));
      end
      if (core_expect[core] == PlainCycles || core_flagged[core]) begin
        class_max[core_flagged[core]] = core_cycles[core] > class_max[core_flagged[core]] ?
            core_cycles[core] : class_max[core_flagged[core]];
        class_sum[core_flagged[core]] += core_cycles[core];
        class_jobs[core_flagged[core]]++;
      end
    end
    bad = 1'b0;
    if (key.lambda[0] == 8'h00) begin
      fail($sformatf("lambda_0 is zero, %s", case_text(c)));
      return;
    end
    scale = field_divide(1, key.lambda[0]);
    for (int k = 0; k <= 32; k++) begin
      if (field_multiply(key.lambda[k], scale) != c.lambda[k]) bad = 1'b1;
    end
    for (int k = 0; k < 32; k++) begin
      if (field_multiply(key.omega[k], scale) != c.omega[k]) bad = 1'b1;
    end
    if (int'(key.len) != c.len || key.s0 != c.syn[0]) bad = 1'b1;
    if (int'(key.eps) != c.eps_c || key.dropped != c.dropped) bad = 1'b1;
    if (c.dropped) dropped_count++;
    if (c.eps_c != c.eps) union_count++;
    if (bad) begin
      fail($sformatf(
           "key mismatch len %0d eps %0d dropped %0d lambda %0h.. expected %0h.., %s",
           key.len,
           key.eps,
           key.dropped,
           key.lambda[3:0],
           {
             c.lambda[3], c.lambda[2], c.lambda[1], c.lambda[0]
           },
           case_text(
               c
           )
           ));
    end else begin
      passed++;
    end
  endtask

  // erasure set and flag rule of the block
  task automatic set_block(input int mode, input int arg, input bit flags_en = 1'b1,
                           input int flag_limit = FLAG_LIMIT_DEFAULT);
    erase_list_t rows;
    void'(cd_new_block(mode, arg));
    cd_set_flag_rule(int'(flags_en), flag_limit);
    for (int k = 0; k < 32; k++) rows[k] = row_t'(cd_erase_row(k));
    ctx.active <= 1'b0;
    @(posedge clk);
    ctx.eps <= eps_t'(cd_eps());
    ctx.erase_row <= rows;
    ctx.erase_map <= block_erase_map();
    ctx.flags_en <= flags_en;
    ctx.flag_limit <= flag_limit_t'(flag_limit);
    ctx.slot <= slot_t'(cd_rand(NUM_SLOTS));
    ctx.active <= 1'b1;
    @(posedge clk);
  endtask

  task automatic queue_columns(input int count, input int kind);
    bit mismatch;
    column_case_t c;
    for (int n = 0; n < count; n++) begin
      c = make_case(next_col, kind < 0 ? draw_kind() : kind, mismatch);
      if (mismatch)
        fail($sformatf("reference decoder disagrees with the injected pattern, %s", case_text(c)));
      next_col = (next_col + 1) % NUM_COLS;
      send_q.push_back(c);
    end
  endtask

  // columns with flags: union_size rows in E and the flags, erased_flags of its rows in E
  task automatic queue_flagged(input int count, input int kind, input int union_size,
                               input int erased_flags, input bit ext);
    bit mismatch;
    column_case_t c;
    for (int n = 0; n < count; n++) begin
      c = make_flag_case(next_col, kind < 0 ? draw_flag_kind() : kind, union_size, erased_flags,
                         ext, mismatch);
      if (mismatch)
        fail($sformatf("reference decoder disagrees with the injected pattern, %s", case_text(c)));
      next_col = (next_col + 1) % NUM_COLS;
      send_q.push_back(c);
    end
  endtask

  // flag rule cases, one block each
  task automatic flag_cases();
    int eps;
    int limit;
    job_rate   = 100;
    ready_rate = 70;

    // union below, at and above the limit, with six erased rows
    set_block(BLOCK_COUNT, 6, 1'b1, 20);
    queue_flagged(12, -1, 12, 2, 1'b0);
    queue_flagged(12, -1, 20, 3, 1'b0);
    queue_flagged(12, -1, 21, 3, 1'b0);
    queue_flagged(6, -1, 60, 6, 1'b0);
    drain();
    report("flags below, at and above the limit");

    // flags inside E only
    set_block(BLOCK_COUNT, 12, 1'b1, 20);
    queue_flagged(12, -1, 12, 5, 1'b0);
    queue_flagged(6, -1, 12, 12, 1'b0);
    drain();
    report("flags inside E");

    // row 255 flagged, outside and inside E
    set_block(BLOCK_COUNT, 4, 1'b1, 30);
    queue_flagged(12, -1, 10, 0, 1'b1);
    queue_flagged(6, -1, 31, 1, 1'b1);
    queue_flagged(6, -1, 32, 1, 1'b1);
    drain();
    set_block(BLOCK_COUNT, 0, 1'b1, 30);
    queue_flagged(8, -1, 1, 0, 1'b1);
    drain();
    report("row 255 flagged");

    // limits 0 and 31
    set_block(BLOCK_COUNT, 0, 1'b1, 0);
    queue_flagged(6, -1, 0, 0, 1'b0);
    queue_flagged(6, -1, 1, 0, 1'b0);
    queue_flagged(6, -1, 5, 0, 1'b0);
    drain();
    set_block(BLOCK_COUNT, 3, 1'b1, 0);
    queue_flagged(6, -1, 3, 2, 1'b0);
    queue_flagged(6, -1, 8, 2, 1'b0);
    drain();
    set_block(BLOCK_COUNT, 10, 1'b1, 31);
    queue_flagged(8, -1, 31, 4, 1'b0);
    queue_flagged(8, -1, 32, 4, 1'b0);
    drain();
    report("limits 0 and 31");

    // flags with byte flags disabled
    set_block(BLOCK_COUNT, 8, 1'b0, 30);
    queue_flagged(12, -1, 14, 3, 1'b0);
    queue_flagged(6, -1, 14, 3, 1'b1);
    drain();
    report("byte flags disabled");

    // eps_c = 31, with erasure errors only, at capacity and beyond
    set_block(BLOCK_COUNT, 20, 1'b1, 31);
    queue_flagged(8, COL_ERASED, 31, 5, 1'b0);
    queue_flagged(8, COL_CAPACITY, 31, 5, 1'b0);
    queue_flagged(8, COL_BEYOND, 31, 5, 1'b0);
    queue_flagged(4, COL_FAR, 31, 5, 1'b0);
    drain();
    report("eps_c of 31");

    // four dead tracks, flags never fit
    set_block(BLOCK_TRACKS, 0, 1'b1, 31);
    queue_flagged(10, -1, 34, 3, 1'b0);
    queue_flagged(6, -1, 32, 8, 1'b0);
    drain();
    report("four dead tracks with flags");

    // random maps and rules
    for (int b = 0; b < 24; b++) begin
      eps   = cd_rand(4) == 0 ? cd_rand(33) : cd_rand(16);
      limit = cd_rand(4) == 0 ? 31 : cd_rand(32);
      set_block(BLOCK_COUNT, eps, cd_rand(5) != 0, limit);
      job_rate   = 30 + cd_rand(71);
      ready_rate = 20 + cd_rand(81);
      for (int n = 0; n < 20; n++) begin
        queue_flagged(1, -1, eps + cd_rand(limit + 4 > eps ? limit + 4 - eps : 4), cd_rand(eps + 1),
                      cd_rand(8) == 0);
      end
      drain();
    end
    report("random flag maps");
  endtask

  task automatic drain();
    int start;
    start = int'(cycle);
    while (send_q.size() > 0 || in_flight.size() > 0 || job.valid) begin
      @(posedge clk);
      if (int'(cycle) - start > 20000) begin
        fail("drain timeout");
        send_q.delete();
        in_flight.delete();
        break;
      end
    end
    repeat (2) @(posedge clk);
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      watchdog_expired();
    end
  end

  initial begin
    int blocks;
    unit_start("kes");
    cd_seed(seed);
    next_col = 0;
    job_rate = 100;
    ready_rate = 100;
    measure_latency = 1'b0;
    reset_request = 1'b0;
    reset_hold = 0;
    job.valid = 1'b0;
    key.ready = 1'b0;
    job.flags = '0;
    ctx.active = 1'b0;
    ctx.eps = '0;
    ctx.erase_row = '0;
    ctx.flags_en = 1'b0;
    ctx.flag_limit = '0;
    settled = 1'b0;
    ctx.slot = '0;
    ctx.bank = '0;
    ctx.erase_map = '0;
    ctx.missing_map = '0;
    ctx.four_track = 1'b0;
    void'(cd_new_block(BLOCK_NONE, 0));
    queue_columns(4, COL_DECODABLE);

    // reset, with a job waiting in the first cycle after it
    reset_request = 1'b1;
    wait (rst_n === 1'b1);
    drain();
    report("first job after reset");

    // erasure sweep, eps 0..32 with row 255 in some sets
    for (int eps = 0; eps <= 32; eps++) begin
      set_block(BLOCK_COUNT, eps);
      job_rate = 100;
      ready_rate = (eps % 3 == 0) ? 100 : 60;
      measure_latency = ready_rate == 100;
      queue_columns(24, -1);
      drain();
    end
    measure_latency = 1'b0;
    report("erasure sweep");

    // random blocks with back-pressure on both sides
    blocks = 60;
    for (int b = 0; b < blocks; b++) begin
      set_block(b % 5 == 0 ? BLOCK_TRACKS : BLOCK_RANDOM, 0);
      job_rate   = 30 + cd_rand(71);
      ready_rate = 20 + cd_rand(81);
      queue_columns(40, -1);
      drain();
    end
    report("random blocks");

    // reset in mid-traffic
    for (int r = 0; r < 6; r++) begin
      set_block(BLOCK_RANDOM, 0);
      job_rate   = 100;
      ready_rate = 50;
      queue_columns(30, -1);
      repeat (20 + cd_rand(100)) @(posedge clk);
      reset_request = 1'b1;
      wait (reset_hold > 0);
      wait (rst_n === 1'b1);
      drain();
    end
    report("mid-traffic resets");

    flag_cases();

    // full rate with no back-pressure
    set_block(BLOCK_TRACKS, 0);
    job_rate = 100;
    ready_rate = 100;
    measure_latency = 1'b1;
    queue_columns(175, COL_ERASED);
    drain();
    measure_latency = 1'b0;

    for (int i = 0; i < NumCores; i++) begin
      $display("kes: core %0d: %0d columns, active cycles per column max %0d mean %0.2f", i,
               active_jobs[i], active_max[i],
               active_jobs[i] > 0 ? real'(active_sum[i]) / active_jobs[i] : 0.0);
      if (active_max[i] > BudgetCycles) fail($sformatf("core %0d over the cycle budget", i));
      if (active_jobs[i] == 0) fail($sformatf("core %0d never used", i));
    end
    for (int f = 0; f < 2; f++) begin
      $display("kes: %s, %0d columns, cycles per column max %0d mean %0.2f",
               f ? "flags outside E" : "no flags outside E", class_jobs[f], class_max[f],
               class_jobs[f] > 0 ? real'(class_sum[f]) / class_jobs[f] : 0.0);
      if (class_jobs[f] == 0) fail("a column class never ran");
    end
    $display("kes: %0d columns decoded with their flags, %0d dropped", union_count, dropped_count);
    if (union_count == 0 || dropped_count == 0) fail("flag rule never took both ways");
    $display("kes: acceptance to result valid, max %0d mean %0.2f cycles over %0d columns",
             latency_max, latency_count > 0 ? real'(latency_sum) / latency_count : 0.0,
             latency_count);
    if (latency_max > BudgetCycles) fail("latency over the cycle budget");

    unit_finish();
  end

endmodule
