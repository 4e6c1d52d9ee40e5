// Key equation solver testbench

module tb;
  import sam_pkg::*;
  import sam_coldec_tb_pkg::*;
  import sam_unit_pkg::*;
  import sam_unit_ctx_pkg::*;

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
  int ready_rate;
  bit measure_latency;
  bit reset_request;
  int reset_hold;
  int accept_cycle[int];
  bit seen_valid[int];

  // per-core accounting
  bit core_busy[NumCores];
  int core_col[NumCores];
  int core_cycles[NumCores];
  int core_expect[NumCores];
  bit core_flagged[NumCores];
  int core_ctx[NumCores];
  int active_max[NumCores];
  longint active_sum[NumCores];
  int active_jobs[NumCores];
  bit settled[NUM_CTX];
  bit prio_random;
  int job_gap;
  int gap_left;
  bit key_fresh;
  int contended_count;
  int prio_count[NUM_CTX];
  int class_max[2];
  longint class_sum[2];
  int class_jobs[2];
  int dropped_count;
  int union_count;
  int latency_max;
  longint latency_sum;
  int latency_count;

  // column jobs, with the key sink's ready rate
  class kes_feed extends column_feed;
    function new(virtual sam_blkctx_if ctx, virtual sam_coljob_if job);
      super.new(ctx, job, 20000, 2);
    endfunction

    task tick();
      @(posedge clk);
    endtask

    function void set_sink_rate(input int percent);
      ready_rate = percent;
    endfunction

    function void draw_sink_rates();
      ready_rate = 20 + cd_rand(81);
    endfunction
  endclass

  kes_feed feed;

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
      feed.in_flight.delete();
      accept_cycle.delete();
      seen_valid.delete();
      for (int i = 0; i < NumCores; i++) core_busy[i] = 1'b0;
      settled = '{default: 1'b0};
      key_fresh = 1'b1;
      if (reset_hold == 0) begin
        // release reset with a job waiting in the first cycle
        reset_request = 1'b0;
        rst_n <= 1'b1;
        if (feed.send_q.size() > 0) feed.present(feed.send_q.pop_front());
      end
    end else if (rst_n) begin
      accept_job();
      count_activity();
      sink_key();
      for (int c = 0; c < NUM_CTX; c++) settled[c] = ctx.active[c];
      if (prio_random) ctx.prio <= ctx_t'(cd_rand(2));
      if (!job.valid || job.ready) begin
        if (gap_left > 0) begin
          gap_left--;
          job.valid <= 1'b0;
        end else if (feed.send_q.size() > 0 && cd_rand(100) < feed.job_rate) begin
          feed.present(feed.send_q.pop_front());
          gap_left = job_gap;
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
    flagged = ctx.flags_en[job.ctx] && (job.flags & ~ctx.erase_map[job.ctx]) != '0;
    if (started < 0) begin
      fail($sformatf("job col %0d accepted but no core became active", job.col));
    end else begin
      core_busy[started] = 1'b1;
      core_col[started] = int'(job.col);
      core_cycles[started] = 0;
      core_flagged[started] = flagged;
      core_ctx[started] = int'(job.ctx);
      core_expect[started] = (settled[job.ctx] && !flagged) ? PlainCycles :
          PlainCycles + FrontCycles;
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

  // A result presented afresh while both cores hold results of different contexts must be the
  // one of ctx.prio. Cores that hold a job and are not active hold a result.
  task automatic check_prio();
    bit both;
    both = core_busy[0] && core_busy[1] && !stat.kes_active[0] && !stat.kes_active[1]
        && core_ctx[0] != core_ctx[1];
    if (key.valid && key_fresh && both) begin
      contended_count++;
      prio_count[ctx.prio]++;
      if (key.ctx != ctx.prio) begin
        fail($sformatf("key of ctx %0d went first while ctx %0d had priority", key.ctx, ctx.prio));
      end
    end
    key_fresh = !key.valid || key.ready;
  endtask

  task automatic sink_key();
    check_prio();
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
    if (!feed.in_flight.exists(col)) begin
      fail($sformatf("key for col %0d that is not in flight", col));
      return;
    end
    c = feed.in_flight[col];
    feed.in_flight.delete(col);
    if (int'(key.slot) != c.slot || int'(key.ctx) != c.ctx) begin
      fail($sformatf("key slot %0d ctx %0d, expected %0d and %0d, %s", key.slot, key.ctx, c.slot,
                     c.ctx, case_text(c)));
    end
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
    feed = new(ctx, job);
    feed.job_rate = 100;
    ready_rate = 100;
    measure_latency = 1'b0;
    reset_request = 1'b0;
    reset_hold = 0;
    job.valid = 1'b0;
    key.ready = 1'b0;
    job.flags = '0;
    job.ctx = '0;
    clear_contexts(ctx);
    prio_random = 1'b0;
    job_gap = 0;
    gap_left = 0;
    key_fresh = 1'b1;
    settled = '{default: 1'b0};
    void'(cd_new_block(BLOCK_NONE, 0));
    feed.queue_columns(4, COL_DECODABLE);

    // reset, with a job waiting in the first cycle after it
    reset_request = 1'b1;
    wait (rst_n === 1'b1);
    feed.drain();
    report("first job after reset");

    // erasure sweep, eps 0..32 with row 255 in some sets
    for (int eps = 0; eps <= 32; eps++) begin
      feed.set_block(BLOCK_COUNT, eps);
      feed.job_rate = 100;
      ready_rate = (eps % 3 == 0) ? 100 : 60;
      measure_latency = ready_rate == 100;
      feed.queue_columns(24, -1);
      feed.drain();
    end
    measure_latency = 1'b0;
    report("erasure sweep");

    // random blocks with back-pressure on both sides
    blocks = 60;
    feed.slot_mix = 50;
    for (int b = 0; b < blocks; b++) begin
      feed.set_block(b % 5 == 0 ? BLOCK_TRACKS : BLOCK_RANDOM, 0);
      feed.job_rate   = 30 + cd_rand(71);
      ready_rate = 20 + cd_rand(81);
      feed.queue_columns(40, -1);
      feed.drain();
    end
    feed.slot_mix = 0;
    report("random blocks");

    // reset in mid-traffic
    for (int r = 0; r < 6; r++) begin
      feed.set_block(BLOCK_RANDOM, 0);
      feed.job_rate   = 100;
      ready_rate = 50;
      feed.queue_columns(30, -1);
      repeat (20 + cd_rand(100)) @(posedge clk);
      reset_request = 1'b1;
      wait (reset_hold > 0);
      wait (rst_n === 1'b1);
      feed.drain();
    end
    report("mid-traffic resets");

    feed.flag_cases();

    // two blocks in the two contexts, with their own erasure sets, interleaved
    prio_random = 1'b1;
    for (int b = 0; b < 8; b++) begin
      feed.queue_two_blocks(b % 3 == 0 ? BLOCK_TRACKS : BLOCK_COUNT, cd_rand(33),
                            b % 3 == 1 ? BLOCK_TRACKS : BLOCK_RANDOM, 0, 30);
      feed.slot_mix = 30;
      feed.job_rate = 40 + cd_rand(61);
      ready_rate = 30 + cd_rand(71);
      feed.drain();
    end
    feed.slot_mix = 0;
    prio_random = 1'b0;
    report("two contexts");

    // A column through the three-cycle flag count and, three cycles later, a column of the other
    // context on the fast path finish together, so that the priority decides.
    feed.job_rate = 100;
    ready_rate = 100;
    job_gap = 2;
    for (int n = 0; n < 16; n++) begin
      column_case_t slow_q[$];
      int slow;
      slow = n % NUM_CTX;
      ctx.prio <= ctx_t'((n / 2) % 2);
      feed.ctx_value = slow;
      feed.set_block(BLOCK_COUNT, 4, 1'b1, 30);
      feed.queue_flagged(1, COL_DECODABLE, 10, 1, 1'b0);
      slow_q = feed.send_q;
      feed.send_q.delete();
      feed.ctx_value = 1 - slow;
      feed.set_block(BLOCK_COUNT, 4, 1'b0, 30);
      feed.queue_columns(1, COL_DECODABLE);
      feed.send_q.push_front(slow_q[0]);
      feed.ctx_value = 0;
      feed.drain();
    end
    job_gap = 0;
    ctx.prio <= '0;
    $display("kes: %0d hand-offs between contexts, %0d with ctx 0 first, %0d with ctx 1 first",
             contended_count, prio_count[0], prio_count[1]);
    if (prio_count[0] < 5 || prio_count[1] < 5) fail("too few hand-offs decided by priority");
    report("priority hand-off");

    // full rate with no back-pressure
    feed.set_block(BLOCK_TRACKS, 0);
    feed.job_rate = 100;
    ready_rate = 100;
    measure_latency = 1'b1;
    feed.queue_columns(175, COL_ERASED);
    feed.drain();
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
